#!/usr/bin/env bash
# Run the SymbiYosys tasks of proofs.list; any result other than PASS fails, an unreached cover
# included
set -uo pipefail
cd "$(dirname "$0")"
export TMPDIR=/tmp
build="$(realpath -m "${FORMAL_BUILD:-../build/formal}")"
jobs="${FORMAL_JOBS:-3}"
mkdir -p "$build"

# Run one line of proofs.list and leave its verdict in a file
run_one() {
  local sby_file="$1" tasks="$2" name dir log start rc passes wanted reached covers_ok
  name="${sby_file%.sby}_${tasks// /_}"
  name="${name//\//_}"
  dir="$(dirname "$sby_file")"
  log="$build/$name.log"
  rm -rf "$build/$name" "$build/$name"_* "$build/$name.verdict"
  start=$SECONDS
  echo "formal: $sby_file ($tasks) started"
  # A proof that runs past ten minutes is a failure, not a pass
  # shellcheck disable=SC2086
  (cd "$dir" && timeout 600 sby -f "$(basename "$sby_file")" --prefix "$build/$name" $tasks > "$log" 2>&1)
  rc=$?
  passes=$(grep -c "DONE (PASS" "$log")
  wanted=$(echo $tasks | wc -w)
  # Report the step at which each cover was reached, and every cover left unreached
  awk -v line="formal: $sby_file ($tasks)" '
    / summary: +reached cover statement / {
      split($0, part, "reached cover statement ")
      split(part[2], field, " ")
      name = field[1]
      sub(/.*\./, "", name)
      print line " " name " reached at step " field[5]
    }
    / summary: unreached cover statements:/ { unreached = 1; next }
    unreached && / summary:   [^ ]+ at / {
      split($0, part, "summary:   ")
      split(part[2], field, " ")
      name = field[1]
      sub(/.*\./, "", name)
      print line " " name " NOT reached"
      next
    }
    { unreached = 0 }
  ' "$log"
  # A cover task that reached nothing has lost its covers, which is a failure too
  reached=$(grep -Ec " summary: +reached cover statement " "$log")
  covers_ok=1
  case "$tasks" in
    cover*) [ "$reached" -gt 0 ] || covers_ok=0 ;;
  esac
  if [ "$rc" -eq 0 ] && [ "$passes" -eq "$wanted" ] && [ "$covers_ok" -eq 1 ] &&
    ! grep -Eq "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" "$log"; then
    echo "formal: $sby_file ($tasks) PASS ($((SECONDS - start)) s)" | tee "$build/$name.verdict"
  else
    echo "formal: $sby_file ($tasks) FAILED (rc $rc, log $log)" | tee "$build/$name.verdict"
    tail -5 "$log"
  fi
}

# Start the lines in parallel, at most $jobs at a time
lines=0
verdicts=()
while read -r sby_file tasks; do
  case "$sby_file" in ''|'#'*) continue ;; esac
  name="${sby_file%.sby}_${tasks// /_}"
  verdicts+=("$build/${name//\//_}.verdict")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$sby_file" "$tasks" < /dev/null &
  lines=$((lines + 1))
done < proofs.list
wait

# Count the verdicts, so that a line that left none also fails
passed=0
for verdict in "${verdicts[@]}"; do
  if grep -q " PASS (" "$verdict" 2>/dev/null; then
    passed=$((passed + 1))
  fi
done
echo "formal: $passed of $lines proof lines passed"
if [ "$lines" -eq 0 ] || [ "$passed" -ne "$lines" ]; then
  echo "formal: FAILED"
  exit 1
fi
