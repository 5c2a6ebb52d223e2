#!/usr/bin/env bash
# Synthesizes one bb_kbest_level alone with gatesyn against the ASAP7 slow-corner RVT cells.
# Usage: tools/synth_kbest_level.sh SDC OUTDIR [extra gatesyn flags]
set -euo pipefail
sdc=$1
out=$2
shift 2
lib=${FLOW_HOME:?FLOW_HOME must point at the flow}/platforms/asap7/lib/NLDM
mkdir -p "$out"
libs=()
for kind in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
            SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  libs+=(--lib "$lib/asap7sc7p5t_$kind")
done
gatesyn --top bb_kbest_level "${libs[@]}" --sdc "$sdc" --stat "$out/cells.txt" -o "$out/bb_kbest_level.v" \
  "$@" rtl/bb_pkg.sv rtl/bb_kbest_pkg.sv rtl/bb_kbest_expand.sv rtl/bb_kbest_rank.sv rtl/bb_kbest_merge.sv \
  rtl/bb_kbest_update.sv rtl/bb_kbest_level.sv
