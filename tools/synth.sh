#!/usr/bin/env bash
# Full-size synthesis and timing of rdc_top at the slow corner
set -euo pipefail
cd "$(dirname "$0")/.."
out=build/synth
mkdir -p "$out"
lib_dir="${FLOW_HOME:?FLOW_HOME must point to the layout flow}/platforms/asap7/lib/NLDM"

libs=()
for f in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib; do
  libs+=(--lib "$f")
done
for m in fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64; do
  libs+=(--lib "$lib_dir/$m.lib")
done

echo "synth: gatesyn on rdc_top at 1739 ps"
TMPDIR=/tmp gatesyn --top rdc_top "${libs[@]}" --sdc syn/rdc_top.sdc --threads "$(nproc)" \
  --same-polarity --blackbox fakeram7_256x256 --blackbox fakeram7_64x256 --blackbox fakeregfile_64x64 \
  -o "$out/rdc_top.v" -f rtl/rdc_macros_sim.f -f rtl/rdc_top.f 2>&1 | tee "$out/synth.log"
