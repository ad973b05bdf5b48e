#!/usr/bin/env bash
# ============================================================================
# run_sva.sh : runs one assertion testbench for one seed
# ============================================================================
#
# Usage: run_sva.sh NAME SEED OUT SIMULATOR...
# The testbench passes when the simulator exits 0 and the log holds a line
# that reads PASS.

set -u
name=$1
seed=$2
out=$3
shift 3
here=$(cd "$(dirname "$0")" && pwd)

mkdir -p "$out/results" "$out/sva/$name"
log="$out/sva/$name/seed_$seed.log"
start=$(date +%s)
(cd "$out/sva/$name" && "$@" -F "$here/tb_${name}_sva.f" --top "tb_${name}_sva" --seed "$seed") \
  > "$log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

if [ "$rc" -eq 0 ] && grep -qx 'PASS' "$log"; then
  result=PASS
  verdict=ok
else
  result="FAIL(rc=$rc)"
  verdict=bad
fi

printf '%-24s %-32s %6s s  %s\n' "sva $name seed $seed" "$result" "$seconds" "$verdict" \
  | tee "$out/results/sva_${name}_$seed.txt"
[ "$verdict" = "ok" ]
