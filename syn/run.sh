#!/bin/sh
# =============================================================================
# run.sh : ORFS synthesis and OpenSTA timing of one unit
# =============================================================================
set -e

UNIT=${1:?usage: syn/run.sh UNIT [OUT]}
ROOT=$(pwd)
OUT=$(mkdir -p "${2:-build/syn/$UNIT}" && cd "${2:-build/syn/$UNIT}" && pwd)
RESULTS=$OUT/results/asap7/$UNIT/base
REPORTS=$OUT/reports/asap7/$UNIT/base

# Flattened file list of the large build, without the checkers
expand_list() {
  while read -r entry; do
    case $entry in
      "-f "*) expand_list "${entry#-f }" ;;
      "") ;;
      *) printf '%s ' "$ROOT/$entry" ;;
    esac
  done < "$1"
}
FILES=$(expand_list rtl/eu_large.f)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Every run starts clean, because the flow does not track the hook scripts
rm -rf "$OUT/results" "$OUT/logs" "$OUT/reports" "$OUT/objects"
TMPDIR=/tmp make --no-print-directory -C "$FLOW_HOME" \
  DESIGN_CONFIG="$ROOT/syn/config.mk" WORK_HOME="$OUT" \
  UNIT="$UNIT" EU_ROOT="$ROOT" EU_FILES="$FILES" \
  "$RESULTS/1_2_yosys.v"

# -----------------------------------------------------------------------------
# Timing at the slow corner
# -----------------------------------------------------------------------------
LIBS=$(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$ROOT/syn/config.mk" \
  WORK_HOME="$OUT" UNIT="$UNIT" EU_ROOT="$ROOT" EU_FILES="$FILES" print-LIB_FILES \
  | sed -n 's/^LIB_FILES: //p')

EU_UNIT=$UNIT EU_NETLIST=$RESULTS/1_2_yosys.v EU_LIBS=$LIBS EU_SDC=$ROOT/syn/constraint.sdc \
  "${OPENSTA_EXE:-$FLOW_HOME/../tools/install/OpenROAD/bin/sta}" -exit syn/sta.tcl \
  | tee "$OUT/sta.log"

grep -A 3 "Chip area" "$REPORTS/synth_stat.txt" || true
