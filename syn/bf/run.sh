#!/bin/sh
# =============================================================================
# run.sh : ASAP7 synthesis and timing of one eu_bf
# =============================================================================
# Run from the repository root. Results go to build/bf/syn.
set -e

OUT=${BF_SYN_OUT:-build/bf/syn}
LIBS=$FLOW_HOME/platforms/asap7/lib/NLDM
export BF_SYN_OUT=$OUT

# Slow-corner RVT cells, unpacked once
mkdir -p "$OUT/lib"
for lib in AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120 \
           INVBUF_RVT_SS_nldm_220122; do
  gunzip -c "$LIBS/asap7sc7p5t_$lib.lib.gz" > "$OUT/lib/asap7sc7p5t_$lib.lib"
done
cp "$LIBS/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$OUT/lib/"

TMPDIR=/tmp yosys -q -l "$OUT/synth.log" -c syn/bf/synth.tcl
sta -exit syn/bf/sta.tcl | tee "$OUT/sta.log"
