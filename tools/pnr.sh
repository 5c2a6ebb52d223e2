#!/usr/bin/env bash
# Layout of one unit: pnr.sh UNIT TOP OUTDIR CONFIG SDC [EXTRA_FILE..]
#
# Synthesizes TOP from rtl/bb_mimo_top.f and the extra files with gatesyn
# (keeping its stages for eqcheck), then runs the stock OpenROAD flow scripts
# on laypnr from CONFIG, and times the routed design at every corner with
# pnr/signoff.tcl. Floorplan settings come from the environment.
set -euo pipefail
unit=$1
top=$2
out=$3
config=$4
sdc=$5
shift 5

: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
laypnr=$(command -v laypnr) || { echo "pnr.sh: laypnr is not installed" >&2; exit 1; }
command -v gatesyn >/dev/null || { echo "pnr.sh: gatesyn is not installed" >&2; exit 1; }

root=$(pwd)
out=$(mkdir -p "$out" && cd "$out" && pwd)
synth=$out/synth
mkdir -p "$synth"

# synthesis at the slow corner, as tools/synth.sh
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_args=()
for lib in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
           asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
           asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
           fakeram7_2048x39.lib fakeram7_256x256.lib fakeram7_64x256.lib \
           fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib; do
  lib_args+=(--lib "$lib_dir/$lib")
done

rm -rf "$synth/stages"
gatesyn --top "$top" "${lib_args[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$sdc" --same-polarity --threads "${NUM_CORES:-4}" --stages "$synth/stages" \
  -o "$synth/$top.v" -f rtl/bb_mimo_top.f "$@" 2>&1 | tee "$synth/$top.log"
cp "$sdc" "$synth/$top.sdc"

# layout; the flow's own synthesis is skipped by taking the netlist as made
flow_args=(-f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/$config" DESIGN_NAME="$top"
  PNR_UNIT_DIR="$synth" WORK_HOME="$out" FLOW_VARIANT=base
  OPENROAD_EXE="$laypnr" NUM_CORES="${NUM_CORES:-4}"
  POST_FLOORPLAN_TCL="$root/tools/align_ports.tcl" PNR_PORT_CLOCKS_TCL="$root/tools/align_ports.tcl")
# Under -o make takes the netlist as old, so an earlier layout would stand
# if it were left in place. An earlier equivalence result goes too.
results=$out/results/asap7/$top/base
rm -rf "$out/results" "$out/logs" "$out/reports" "$out/objects" "$out/signoff.rpt" "$out/equivalence"
mkdir -p "$results"
cp "$synth/$top.v" "$results/1_2_yosys.v"
cp "$sdc" "$results/1_2_yosys.sdc"
make "${flow_args[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  -o "$results/1_1_yosys_canonicalize.rtlil" finish 2>&1 | tee "$out/flow.log"

# timing of the routed design at each corner
make "${flow_args[@]}" print-ADDITIONAL_LEFS print-WC_LIB_FILES print-BC_LIB_FILES \
  print-TECH_LEF print-SC_LEF print-SET_RC_TCL print-RCX_RULES >"$out/flow_vars.txt"
PNR_RESULTS=$results PNR_REPORT=$out/signoff.rpt PNR_VARS=$out/flow_vars.txt \
  PNR_PORT_CLOCKS_TCL=$root/tools/align_ports.tcl \
  "$laypnr" -exit "$root/pnr/signoff.tcl" 2>&1 | tee "$out/signoff.log"
