#!/bin/sh
# =============================================================================
# unit.sh : ORFS synthesis of one unit instance
# =============================================================================
set -e

UNIT=${1:?usage: syn/unit.sh UNIT OUT [PARAMS] [BLACKBOXES]}
OUT=$(mkdir -p "$2" && cd "$2" && pwd)
RESULTS=$OUT/results/asap7/$UNIT/base

. syn/flow.sh

# A unit that holds black boxes is flattened down to them, because the keep
# decision of a hierarchical run needs a cell cost that a black box lacks
BOXES=
if [ -n "$4" ]; then
  BOXES="SYNTH_HIERARCHICAL=0 SYNTH_CANONICALIZE_TCL=$ROOT/syn/boxes.tcl"
fi

rm -rf "$OUT/results" "$OUT/logs" "$OUT/reports" "$OUT/objects"
orfs syn/config.mk EU_PARAMS="$3" EU_BLACKBOXES="$4" $BOXES "$RESULTS/1_2_yosys.v"
