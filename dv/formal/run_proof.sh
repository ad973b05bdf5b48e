#!/usr/bin/env bash
# ============================================================================
# run_proof.sh : runs one proof and records its result
# ============================================================================
#
# Usage: run_proof.sh NAME OUT EXPECT
# EXPECT is pass, or fail for a proof on the known-issues list. The result
# line goes to OUT/results/NAME.txt and the exit status is 0 when the
# result is the expected one. FORMAL_TIMEOUT sets the wall-clock limit in
# seconds.

set -u
name=$1
out=$2
expect=$3
here=$(cd "$(dirname "$0")" && pwd)
limit=${FORMAL_TIMEOUT:-3600}

mkdir -p "$out/results"
rm -rf "${out:?}/$name"
start=$(date +%s)
(cd "$here" && env -u TMPDIR timeout -k 30 "$limit" sby -f -d "$out/$name" "$name.sby") \
  > "$out/$name.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

# sby exits 0 on PASS and 2 on FAIL; the status file must agree. A proof
# stopped at the limit leaves no status and counts as undecided.
status=$(head -n 1 "$out/$name/status" 2> /dev/null | cut -d ' ' -f 1)
if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
  result="TIMEOUT(${limit}s)"
elif [ "$rc" -eq 0 ] && [ "$status" = "PASS" ]; then
  result=PASS
elif [ "$rc" -eq 2 ] && [ "$status" = "FAIL" ]; then
  result=FAIL
else
  result="ERROR(rc=$rc,status=${status:-none})"
fi

if [ "$result" = "PASS" ] && [ "$expect" = "pass" ]; then
  verdict=ok
elif [ "$result" = "FAIL" ] && [ "$expect" = "fail" ]; then
  verdict=known-failing
elif [ "$result" = "PASS" ]; then
  verdict="bad(passes, remove from the known-issues list)"
else
  verdict=bad
fi

printf '%-24s %-32s %6s s  %s\n' "proof $name" "$result" "$seconds" "$verdict" \
  | tee "$out/results/proof_$name.txt"
case "$verdict" in
  ok | known-failing) exit 0 ;;
  *) exit 1 ;;
esac
