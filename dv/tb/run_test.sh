#!/usr/bin/env bash
# ============================================================================
# run_test.sh : run one simulation and check its verdict
# ============================================================================
#
# Usage: run_test.sh TEST LOG -- COMMAND...
# Passes only when COMMAND exits 0 and its output holds the line "PASS TEST".

set -u

if [ $# -lt 4 ] || [ "$3" != "--" ]; then
  echo "usage: $0 TEST LOG -- COMMAND..." >&2
  exit 2
fi

test_name=$1
log=$2
shift 3

mkdir -p "$(dirname "$log")"
start=$(date +%s.%N)
"$@" > "$log" 2>&1
status=$?
end=$(date +%s.%N)
seconds=$(echo "$end - $start" | bc)

# Processor time of the run, user and system, from this shell's waited-for
# children in /proc (fields 16 and 17, in clock ticks)
read -r -a stat < /proc/$$/stat
cpu=$(echo "scale=1; (${stat[15]} + ${stat[16]}) / $(getconf CLK_TCK)" | bc)

grep -E '^(RESULT|EXPECT|TEST|OTP|STIM):' "$log"
if [ $status -ne 0 ]; then
  grep -E 'ERROR|Error|FAIL|Assertion|WATCHDOG|Fatal|FATAL' "$log" | grep -v '$stop' | head -20
  echo "FAIL $test_name: exit status $status after ${seconds} s, ${cpu} s of CPU, log $log"
  exit 1
fi
if ! grep -qx "PASS $test_name" "$log"; then
  tail -20 "$log"
  echo "FAIL $test_name: no PASS line after ${seconds} s, ${cpu} s of CPU, log $log"
  exit 1
fi
echo "PASS $test_name in ${seconds} s, ${cpu} s of CPU"
