#!/usr/bin/env bash
# Run the SymbiYosys tasks of proofs.list; any result other than PASS fails
set -uo pipefail
cd "$(dirname "$0")"
export TMPDIR=/tmp
build="$(realpath -m "${FORMAL_BUILD:-../build/formal}")"
mkdir -p "$build"
status=0
count=0
while read -r sby_file tasks; do
  case "$sby_file" in ''|'#'*) continue ;; esac
  name="${sby_file%.sby}"
  name="${name//\//_}"
  dir="$(dirname "$sby_file")"
  log="$build/$name.log"
  echo "formal: $sby_file ($tasks)"
  rm -rf "$build/$name"*
  start=$SECONDS
  # shellcheck disable=SC2086
  # A proof that runs past ten minutes is a failure, not a pass
  (cd "$dir" && timeout 600 sby -f "$(basename "$sby_file")" --prefix "$build/$name" $tasks > "$log" 2>&1)
  rc=$?
  passes=$(grep -c "DONE (PASS" "$log")
  wanted=$(echo $tasks | wc -w)
  if [ "$rc" -eq 0 ] && [ "$passes" -eq "$wanted" ] && ! grep -Eq "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" "$log"; then
    echo "formal: $sby_file PASS ($((SECONDS - start)) s)"
    count=$((count + 1))
  else
    echo "formal: $sby_file FAILED (log $log)"
    tail -5 "$log"
    status=1
  fi
done < proofs.list
if [ "$count" -eq 0 ] && [ "$status" -eq 0 ]; then
  echo "formal: no proof ran"
  status=1
fi
exit $status
