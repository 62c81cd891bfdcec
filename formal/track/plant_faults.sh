#!/usr/bin/env bash
# Plant deliberate test bugs in copies of the track RTL and check that the proof fails on each
set -uo pipefail
cd "$(dirname "$0")"
export TMPDIR=/tmp
root="$(realpath ../..)"
build="$(realpath -m "${FORMAL_BUILD:-../../build/formal}")/track_faults"

# name, file under rtl/units, text replaced, replacement
faults=(
  "abort_keeps_input|sdw_track.sv|    end else if (sched_all_abort) begin\n      in_valid_q <= 1'b0;|    end else if (1'b0) begin\n      in_valid_q <= 1'b0;"
  "output_repeats|sdw_track.sv|    end else if (wr_track_ready) begin\n      out_valid_q <= 1'b0;|    end else if (wr_track_ready \&\& !work_valid_q) begin\n      out_valid_q <= 1'b0;"
  "write_on_abort|sdw_track_filter.sv|assign finish = (state_q == T_DONE) \&\& finish_ready \&\& !clr;|assign finish = (state_q == T_DONE) \&\& finish_ready;"
  "index_of_work|sdw_track.sv|assign in_job = sched_track_job[in_result_q.tag.slot];|assign in_job = sched_track_job[work_result_q.tag.slot];"
  "elevation_twice|sdw_track_filter.sv|T_VEC_EL_WAIT: if (cordic_done) state_q <= T_DONE;|T_VEC_EL_WAIT: if (cordic_done) state_q <= (peak_q == '0) ? T_VEC_AZ : T_DONE;"
)

# Run every fault, or only those named on the command line
missed=0
for fault in "${faults[@]}"; do
  IFS='|' read -r name file old new <<< "$fault"
  if [ "$#" -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  dir="$build/$name"
  rm -rf "$dir"
  mkdir -p "$dir/rtl/common" "$dir/rtl/units" "$dir/formal"
  cp "$root"/rtl/common/sdw_pkg.sv "$root"/rtl/common/sdw_ram_sp.sv "$dir/rtl/common/"
  cp "$root"/rtl/units/sdw_track*.sv "$dir/rtl/units/"
  cp -r "$root/formal/track" "$dir/formal/"

  # Replace the line in the copy, and stop if the text is gone
  if ! OLD="$old" NEW="$new" python3 - "$dir/rtl/units/$file" << 'EOF'; then
import os, sys
path = sys.argv[1]
old = os.environ["OLD"].replace("\\n", "\n").replace("\\&", "&")
new = os.environ["NEW"].replace("\\n", "\n").replace("\\&", "&")
text = open(path).read()
if text.count(old) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(old, new))
EOF
    echo "faults: $name ERROR, text not found in $file"
    missed=$((missed + 1))
    continue
  fi

  echo "faults: $name planted in $file, running the prove task"
  (cd "$dir/formal/track" && timeout 600 sby -f track.sby --prefix "$dir/run" prove > "$dir/prove.log" 2>&1)
  if grep -q "DONE (PASS" "$dir/prove.log"; then
    echo "faults: $name MISSED (log $dir/prove.log)"
    missed=$((missed + 1))
    continue
  fi
  failed=$(grep -o "failed assertion [^ ]*" "$dir/prove.log" | head -1 | sed 's/.*\.//')
  echo "faults: $name fails the prove task on ${failed:-no named assertion}, running the bmc task"

  # Look for a trace from reset as well
  (cd "$dir/formal/track" && timeout 600 sby -f track.sby --prefix "$dir/run" bmc > "$dir/bmc.log" 2>&1)
  if grep -q "DONE (FAIL" "$dir/bmc.log"; then
    failed=$(grep -o "failed assertion [^ ]* at [^ ]* step [0-9]*" "$dir/bmc.log" | head -1 |
      sed 's/failed assertion [^ ]*\.\(.*\) at .* step \(.*\)/\1 at step \2/')
    echo "faults: $name caught, trace from reset: $failed"
  else
    echo "faults: $name caught by the induction only, no trace from reset within the bmc depth"
  fi
done

if [ "$missed" -ne 0 ]; then
  echo "faults: $missed fault(s) not caught"
  exit 1
fi
echo "faults: every planted fault caught"
