#!/bin/sh
# =============================================================================
# run.sh : ORFS synthesis and OpenSTA timing of one unit
# =============================================================================
set -e

UNIT=${1:?usage: syn/run.sh UNIT [OUT]}
OUT=$(mkdir -p "${2:-build/syn/$UNIT}" && cd "${2:-build/syn/$UNIT}" && pwd)
RESULTS=$OUT/results/asap7/$UNIT/base
REPORTS=$OUT/reports/asap7/$UNIT/base

. syn/flow.sh

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Every run starts clean, because the flow does not track the hook scripts
rm -rf "$OUT/results" "$OUT/logs" "$OUT/reports" "$OUT/objects"
orfs syn/config.mk "$RESULTS/1_2_yosys.v"

# -----------------------------------------------------------------------------
# Timing at the slow corner
# -----------------------------------------------------------------------------
LIBS=$(orfs syn/config.mk print-LIB_FILES | sed -n 's/^LIB_FILES: //p')

EU_UNIT=$UNIT EU_NETLIST=$RESULTS/1_2_yosys.v EU_LIBS=$LIBS EU_SDC=$ROOT/syn/constraint.sdc \
  "${OPENSTA_EXE:-$FLOW_HOME/../tools/install/OpenROAD/bin/sta}" -exit syn/sta.tcl \
  | tee "$OUT/sta.log"

grep -A 3 "Chip area" "$REPORTS/synth_stat.txt" || true
