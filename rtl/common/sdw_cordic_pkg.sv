// CORDIC angle constants

package sdw_cordic_pkg;

  localparam int unsigned CORDIC_ANGLE_W = 24;
  localparam int unsigned CORDIC_ATAN_N = 20;

  // Angles in units of 2^-24 turn, round(atan(2^-i) / (2 pi) * 2^24)
  localparam logic [CORDIC_ANGLE_W-1:0] CORDIC_ATAN[CORDIC_ATAN_N] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5
  };

  // Reciprocal of the gain in units of 2^-16, round(2^16 / 1.6467602578)
  localparam int unsigned CORDIC_KINV = 39797;
  localparam int unsigned CORDIC_KINV_W = 16;
  localparam int unsigned CORDIC_KINV_FRAC = 16;

endpackage
