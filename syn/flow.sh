# =============================================================================
# flow.sh : unit file list and ORFS call shared by the flow scripts
# =============================================================================

ROOT=$(pwd)

# Flattened file list of the large build, without the checkers, unless the
# caller gives its own
expand_list() {
  while read -r entry; do
    case $entry in
      "-f "*) expand_list "${entry#-f }" ;;
      "") ;;
      *) printf '%s ' "$ROOT/$entry" ;;
    esac
  done < "$1"
}
FILES=${EU_FILES:-$(expand_list rtl/eu_large.f)}

# orfs CONFIG TARGET... runs the stock flow on $UNIT into $OUT
orfs() {
  config=$1
  shift
  TMPDIR=/tmp make --no-print-directory -C "$FLOW_HOME" \
    DESIGN_CONFIG="$ROOT/$config" WORK_HOME="$OUT" \
    UNIT="$UNIT" EU_ROOT="$ROOT" EU_FILES="$FILES" "$@"
}
