#!/usr/bin/env bash
# Synthesis of one top at the ASAP7 slow corner: synth.sh TOP FILELIST SDC OUTDIR [BLACKBOX..]
#
# Writes OUTDIR/TOP.v, TOP.log, TOP.port_paths and TOP.summary. The summary
# holds the figures of the run as "name value" lines; a figure that the log
# lacks fails the run. BOX_MODELS names Liberty models of black boxes,
# BOX_SDC constraints that are read after the SDC, and KEEP_MODULES modules
# that are built once, apart from the rest. PATHS_FROM and PATHS_TO name
# ports whose worst paths are reported, with the worst slack of each set in
# the summary. PATHS_EACH names ports whose worst path from the PATHS_FROM
# ports is reported one by one, and a port without one fails the run.
set -euo pipefail
top=$1
filelist=$2
sdc=$3
out=$4
shift 4

lib_dir=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for macro in fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64; do
  libs+=("$lib_dir/$macro.lib")
done

box_models=(${BOX_MODELS:-})
for model in "${box_models[@]}"; do
  [[ -f $model ]] || { echo "synth.sh: no box model $model" >&2; exit 1; }
done

mkdir -p "$out"
rm -f "$out/$top.summary" "$out/$top.port_paths"
log=$out/$top.log

SYNTH_TOP=$top SYNTH_FILES=$filelist SYNTH_SDC=$sdc SYNTH_OUT=$out \
  SYNTH_LIBS="${libs[*]}" SYNTH_BOX_LIBS="${box_models[*]}" SYNTH_BOX_SDC="${BOX_SDC:-}" \
  SYNTH_KEEP="${KEEP_MODULES:-}" SYNTH_PATHS_FROM="${PATHS_FROM:-}" SYNTH_PATHS_TO="${PATHS_TO:-}" \
  SYNTH_PATHS_EACH="${PATHS_EACH:-}" \
  SYNTH_BLACKBOX="$*" SYNTH_THREADS=${SYNTH_THREADS:-$(nproc)} \
  gatesyn "$(dirname "$0")/synth.tcl" 2>&1 | tee "$log"

# figures of report_results and of the layout estimate (FLOW-040)
figure() {
  local value
  value=$(sed -n "s/^$1 \([-0-9.]*\)\$/\1/p" "$log" | tail -n 1)
  [[ -n $value ]] || { echo "synth.sh: no '$1' in $log" >&2; exit 1; }
  echo "$value"
}

estimate=$(grep '\[FLOW-040\]' "$log" | tail -n 1)
[[ -n $estimate ]] || { echo "synth.sh: no layout estimate in $log" >&2; exit 1; }
if [[ $estimate =~ met\ with\ ([0-9.]+)\ ps ]]; then
  estimate_slack=${BASH_REMATCH[1]}
elif [[ $estimate =~ (missed|late|short)\ by\ ([0-9.]+)\ ps ]]; then
  estimate_slack=-${BASH_REMATCH[2]}
else
  echo "synth.sh: layout estimate not understood: $estimate" >&2
  exit 1
fi

# worst slack of the paths from or to the named ports, the first endpoint of
# their report
named_slack() {
  local value
  value=$(sed -n "/^named paths $1 begin\$/,/^named paths $1 end\$/p" "$log" \
    | sed -n 's/^Endpoint .*, slack \([-0-9.]*\)\(, from .*\)\?$/\1/p' | head -n 1)
  [[ -n $value ]] || { echo "synth.sh: no timed path $1 the named ports in $log" >&2; exit 1; }
  echo "$value"
}
named=()
[[ -z ${PATHS_FROM:-} ]] || named+=("slack_from_named $(named_slack from)")
[[ -z ${PATHS_TO:-} ]] || named+=("slack_to_named $(named_slack to)")

# worst slack from the PATHS_FROM ports to each port of PATHS_EACH
for port in ${PATHS_EACH:-}; do
  value=$(awk -v want="path to $port" '$0 == want { inside = 1; next }
    /^path to |^paths to each end$/ { inside = 0 }
    inside && /^Endpoint .*, slack / { sub(/.*, slack /, ""); sub(/,.*/, ""); print; exit }' "$log")
  [[ -n $value ]] || { echo "synth.sh: no timed path from ${PATHS_FROM:-} to $port in $log" >&2; exit 1; }
  named+=("slack_to $port $value")
done

paths=$(sed -n 's/^paths \([0-9]*\)$/\1/p' "$out/$top.port_paths")
[[ -n $paths ]] || { echo "synth.sh: $out/$top.port_paths is cut short" >&2; exit 1; }

{
  echo "unit $top"
  echo "cells $(figure cells)"
  echo "registers $(figure registers)"
  echo "area $(figure area)"
  echo "slack $estimate_slack"
  echo "slack_ideal $(figure 'worst slack')"
  echo "port_paths $paths"
  echo "blackbox ${*:-none}"
  echo "box_models ${box_models[*]:-none}"
  echo "kept ${KEEP_MODULES:-none}"
  for line in "${named[@]}"; do
    echo "$line"
  done
} >"$out/$top.summary"
cat "$out/$top.summary"
