#!/bin/sh
# ============================================================================
# fixture_gatesim.sh : four-state gate simulation of the fixture with Poppy
# ============================================================================
#
# Usage: tools/fixture_gatesim.sh FILELIST WORK_DIR [+plusargs..]
set -e
flist=$1
work=$2
shift 2
cd "$work"
exec poppy sim -f "$flist" --top tb --seed 1 "$@"
