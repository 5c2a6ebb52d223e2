#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL: eqcheck.sh TOP OUTDIR NETLIST STAGES [EXTRA_FILE..]
#
# eqcheck refuses inputs in its working folder, so OUTDIR is the working
# folder and the reference, netlist and stages go into OUTDIR/in. Only
# exit 0 of eqcheck passes.
set -euo pipefail
top=$1
out=$2
netlist=$3
stages=$4
shift 4

: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}"
command -v eqcheck >/dev/null || { echo "eqcheck.sh: eqcheck is not installed" >&2; exit 1; }
command -v gatesyn >/dev/null || { echo "eqcheck.sh: gatesyn is not installed" >&2; exit 1; }
[[ -f $netlist ]] || { echo "eqcheck.sh: no routed netlist $netlist" >&2; exit 1; }
[[ -d $stages ]] || { echo "eqcheck.sh: no synthesis stages in $stages" >&2; exit 1; }

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for lib in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
           asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
           asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
           fakeram7_2048x39.lib fakeram7_256x256.lib fakeram7_64x256.lib \
           fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib; do
  libs+=("$lib_dir/$lib")
done
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

rm -rf "$out"
mkdir -p "$out/in"
root=$(pwd)

# reference from the RTL, macros kept as boxes
gatesyn ref --top "$top" "${lib_args[@]}" --findings "$out/in/ref.findings" \
  -o "$out/in/ref.v" -f rtl/bb_mimo_top.f "$@" 2>&1 | tee "$out/ref.log"
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# The flow's tap cells have no logic and are dropped from the netlist.
lib_list=$(printf "'%s', " "${libs[@]}")
cat >"$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
ignored_cells: ['TAPCELL*']
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQCHECK_WALL:-1800}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$out"
set +e
eqcheck --config job.yaml 2>&1 | tee result.log
status=${PIPESTATUS[0]}
set -e
echo "eqcheck exit $status" | tee -a result.log
echo "$status" >exit_status
cd "$root"
exit "$status"
