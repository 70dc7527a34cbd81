#!/bin/sh
# =============================================================================
# pnr.sh : ORFS layout and sign-off summary of one unit
# =============================================================================
set -e

UNIT=${1:?usage: syn/pnr.sh UNIT [OUT]}
OUT=$(mkdir -p "${2:-build/pnr/$UNIT}" && cd "${2:-build/pnr/$UNIT}" && pwd)

. syn/flow.sh

# The machine is shared, so the router and the resizer get half of it
export NUM_CORES=${NUM_CORES:-4}

# -----------------------------------------------------------------------------
# Synthesis to final report
# -----------------------------------------------------------------------------
# Every run starts clean, because the flow does not track the hook scripts.
# EU_PNR_RESUME=1 keeps the finished steps of a run that was stopped.
rm -f "$OUT/figures.txt" "$OUT/summary.txt"
if [ -z "$EU_PNR_RESUME" ]; then
  rm -rf "$OUT/results" "$OUT/logs" "$OUT/reports" "$OUT/objects"
fi
# EU_PNR_UNTIL=<flow target> stops after that step (place, cts, grt). With
# grt a queue can prepare the next unit while one routes and take it up
# later with EU_PNR_RESUME=1.
if [ -n "$EU_PNR_UNTIL" ]; then
  EU_RESET_TIMED=1 orfs syn/pnr.mk "$EU_PNR_UNTIL"
  exit 0
fi
# EU_ROUTE_LOCK names a lock file held through detailed routing alone, the
# step that takes most memory, so that a shared machine runs no other large
# job beside it. EU_ROUTE_FLAG names a file that exists while it is held.
if [ -n "$EU_ROUTE_LOCK" ]; then
  EU_RESET_TIMED=1 orfs syn/pnr.mk grt
  exec 9>"$EU_ROUTE_LOCK"
  flock 9
  trap '[ -z "$EU_ROUTE_FLAG" ] || rm -f "$EU_ROUTE_FLAG"' EXIT
  [ -z "$EU_ROUTE_FLAG" ] || touch "$EU_ROUTE_FLAG"
  EU_RESET_TIMED=1 orfs syn/pnr.mk route
  [ -z "$EU_ROUTE_FLAG" ] || rm -f "$EU_ROUTE_FLAG"
  trap - EXIT
  flock -u 9
  exec 9>&-
fi
EU_RESET_TIMED=1 orfs syn/pnr.mk finish

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
EU_RESET_TIMED=1 EU_FIGURES="$OUT/figures.txt" \
  orfs syn/pnr.mk run RUN_SCRIPT="$ROOT/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=7_summary
status=0
python3 syn/pnr_summary.py "$OUT" > "$OUT/summary.txt" || status=$?
cat "$OUT/summary.txt"
exit $status
