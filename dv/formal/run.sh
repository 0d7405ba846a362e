#!/bin/sh
# Run every SymbiYosys proof

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-${OUT:-$here/../../build}/formal}
limit=${FORMAL_TIMEOUT:-1800}
passed=0
failed=0

mkdir -p "$out"
out=$(cd "$out" && pwd)

# Run each proof in its own folder, one at a time
for sby_file in "$here"/*.sby; do
  name=$(basename "$sby_file" .sby)
  case " ${FORMAL_SKIP:-} " in
    *" $name "*) echo "formal: $name skipped (FORMAL_SKIP)"; continue ;;
  esac
  echo "formal: $name"
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$out/$name" "$sby_file" > "$out/$name.log" 2>&1)
  rc=$?
  seconds=$(($(date +%s) - start))

  # Count a pass only when sby reports PASS and exits cleanly, so an
  # undecided or timed-out proof fails
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$out/$name.log" && ! grep -q "DONE (\(UNKNOWN\|FAIL\|ERROR\|TIMEOUT\)" "$out/$name.log"; then
    echo "formal: $name passed in ${seconds}s"
    passed=$((passed + 1))
  else
    echo "formal: $name FAILED (exit $rc, ${seconds}s, log $out/$name.log)"
    tail -5 "$out/$name.log"
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
