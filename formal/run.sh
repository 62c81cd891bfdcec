#!/usr/bin/env bash
# Run every SymbiYosys proof; any result other than PASS fails
set -uo pipefail
cd "$(dirname "$0")"
export TMPDIR=/tmp
build="${FORMAL_BUILD:-../build/formal}"
mkdir -p "$build"
status=0
count=0
for sby_file in */*.sby; do
  name="${sby_file%.sby}"
  name="${name//\//_}"
  dir="$(dirname "$sby_file")"
  echo "formal: $sby_file"
  rm -rf "$build/$name"*
  if (cd "$dir" && sby -f "$(basename "$sby_file")" --prefix "$(realpath -m "../$build/$name")" > "../$build/$name.log" 2>&1); then
    if grep -q "DONE (PASS" "$build/$name.log" && ! grep -Eq "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" "$build/$name.log"; then
      echo "formal: $sby_file PASS"
      count=$((count + 1))
      continue
    fi
  fi
  echo "formal: $sby_file FAILED (log $build/$name.log)"
  tail -5 "$build/$name.log"
  status=1
done
if [ "$count" -eq 0 ] && [ "$status" -eq 0 ]; then
  echo "formal: no proof found"
  status=1
fi
exit $status
