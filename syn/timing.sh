#!/bin/sh
# =============================================================================
# timing.sh : buffered slow-corner timing of a synthesis netlist
# =============================================================================
set -e

UNIT=${1:?usage: syn/timing.sh UNIT [OUT] [NETLIST]}
OUT=$(mkdir -p "${2:-build/timing/$UNIT}" && cd "${2:-build/timing/$UNIT}" && pwd)
NETLIST=${3:-build/syn/$UNIT/results/asap7/$UNIT/base/1_2_yosys.v}
LOG=$OUT/timing.log

. syn/flow.sh

if [ ! -s "$NETLIST" ]; then
  echo "timing: no netlist at $NETLIST, run make synth UNIT=$UNIT first"
  exit 1
fi

# -----------------------------------------------------------------------------
# Platform files as the flow sees them
# -----------------------------------------------------------------------------
flow_var() {
  value=$(orfs syn/config.mk "print-$1" | sed -n "s/^$1: //p")
  if [ -z "$value" ]; then
    echo "timing: the flow gives no $1" >&2
    exit 1
  fi
  printf '%s' "$value"
}

EU_LEFS="$(flow_var TECH_LEF) $(flow_var SC_LEF) $(flow_var ADDITIONAL_LEFS)"
EU_LIBS=$(flow_var LIB_FILES)
EU_SITE=$(flow_var PLACE_SITE)
EU_SET_RC=$(flow_var SET_RC_TCL)
EU_MAKE_TRACKS=$(flow_var MAKE_TRACKS)
EU_DONT_USE=$(flow_var DONT_USE_CELLS)

# -----------------------------------------------------------------------------
# Buffering and timing
# -----------------------------------------------------------------------------
status=0
EU_UNIT=$UNIT EU_NETLIST=$NETLIST EU_SDC=$ROOT/syn/constraint.sdc EU_LEFS=$EU_LEFS \
  EU_LIBS=$EU_LIBS EU_SITE=$EU_SITE EU_SET_RC=$EU_SET_RC EU_MAKE_TRACKS=$EU_MAKE_TRACKS \
  EU_DONT_USE=$EU_DONT_USE EU_UTILIZATION=${EU_UTILIZATION:-40} \
  EU_BUFFER_GAIN=${EU_BUFFER_GAIN:-4} EU_WORST_PATHS=${EU_WORST_PATHS:-20} \
  "${OPENROAD_EXE:-openroad}" -exit -no_init -no_splash syn/timing.tcl > "$LOG" 2>&1 || status=$?
if [ $status -ne 0 ]; then
  tail -n 20 "$LOG"
  echo "timing: OpenROAD exit $status, see $LOG"
  exit 1
fi

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
# Every figure must be found and numeric, or the run fails
number='-?[0-9]+(\.[0-9]+)?'
slack_line=$(grep -E "^buffered register-to-register slack $number ps at period $number ps" "$LOG" || true)
fail_line=$(grep -E "^buffered register-to-register failing endpoints [0-9]+, total negative slack $number ps" \
  "$LOG" || true)
repair_line=$(grep -E "^repair_design: [0-9]+ cells before, [0-9]+ after" "$LOG" || true)
paths=$(grep -E "^path  slack +$number  cells +[0-9]+  " "$LOG" || true)
input_slack_line=$(grep -E "^buffered input-to-register slack $number ps, [0-9]+ cells" "$LOG" || true)
input_fail_line=$(grep -E "^buffered input-to-register failing endpoints [0-9]+, total negative slack $number ps" \
  "$LOG" || true)
input_paths=$(grep -E "^input  slack +$number  cells +[0-9]+  " "$LOG" || true)

missing=""
[ -n "$slack_line" ] || missing="$missing slack"
[ -n "$fail_line" ] || missing="$missing failing-endpoints"
[ -n "$repair_line" ] || missing="$missing repair"
[ -n "$paths" ] || missing="$missing paths"
[ -n "$input_slack_line" ] || missing="$missing input-slack"
[ -n "$input_fail_line" ] || missing="$missing input-failing-endpoints"
[ -n "$input_paths" ] || missing="$missing input-paths"
if [ -n "$missing" ]; then
  echo "timing: figures not found in $LOG:$missing"
  exit 1
fi

echo "$repair_line"
echo "$paths"
echo "$UNIT $slack_line"
echo "$UNIT $fail_line"
echo "$input_paths"
echo "$UNIT $input_slack_line"
echo "$UNIT $input_fail_line"
