// Testbench vector-file readers

package sdw_tb_pkg;

  // Widest line of any vector file (a bank table is 1,583 bits)
  localparam int unsigned TB_HEX_W = 2048;

  typedef logic [TB_HEX_W-1:0] tb_hex_t;

  // Read one hex value a line, skipping blank lines.
  // Returns an empty string, or why the file could not be read. A missing file that is not
  // required gives no rows.
  function automatic string read_hex(input string path, input int unsigned width,
                                     output tb_hex_t rows[$], input bit required = 1'b1);
    int      fd;
    string   line;
    tb_hex_t value;
    rows = {};

    fd   = $fopen(path, "r");
    if (fd == 0) return required ? {"cannot open ", path} : "";

    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h", value) != 1) begin
        $fclose(fd);
        return {"unparsed line in ", path, ": ", line};
      end
      if ((width < TB_HEX_W) && ((value >> width) != '0)) begin
        $fclose(fd);
        return $sformatf("value wider than %0d bits in %s", width, path);
      end
      rows.push_back(value);
    end

    $fclose(fd);
    return "";
  endfunction

endpackage
