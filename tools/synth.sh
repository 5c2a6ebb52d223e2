#!/usr/bin/env bash
# Synthesis of one top at the ASAP7 slow corner: synth.sh TOP FILELIST SDC OUTDIR [extra options]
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

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

mkdir -p "$out"
gatesyn --top "$top" "${lib_args[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$sdc" --same-polarity --threads "$(nproc)" \
  -o "$out/$top.v" "$@" -f "$filelist" 2>&1 | tee "$out/$top.log"
