#!/bin/sh
# =============================================================================
# glue.sh : ORFS synthesis of an assembled top around unit stubs
# =============================================================================
set -e

UNIT=${1:?usage: syn/glue.sh TOP OUT FILES MAP}
OUT=$(mkdir -p "$2" && cd "$2" && pwd)
RESULTS=$OUT/results/asap7/$UNIT/base

EU_FILES=$(cat "$3")
EU_GLUE_MAP=$(cd "$(dirname "$4")" && pwd)/$(basename "$4")
export EU_GLUE_MAP

. syn/flow.sh

rm -rf "$OUT/results" "$OUT/logs" "$OUT/reports" "$OUT/objects"
orfs syn/glue.mk "$RESULTS/1_2_yosys.v"
