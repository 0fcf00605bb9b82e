#!/usr/bin/env bash
# Gate-level checks of the whole design in the four-state simulator
#
# tools/gate_sim.sh [test]   the reset check from X, then one top-level test
# (read_hit_miss unless named). NETLIST takes an existing netlist of rdc_top
# in place of a fresh synthesis.
set -uo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?FLOW_HOME must point to the layout flow, which holds the ASAP7 libraries}"
test_name=${1:-read_hit_miss}
out=build/pnr/gate
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"
status=0

# Synthesize the whole design flat, unless a netlist is given
netlist=${NETLIST:-$out/rdc_top_syn.v}
if [ -z "${NETLIST:-}" ]; then
  echo "gate: synthesis of rdc_top, log $out/synth.log"
  libs=()
  for group in AO INVBUF OA SIMPLE; do
    libs+=(--lib "$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz)")
  done
  libs+=(--lib "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
  for macro in fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64; do
    libs+=(--lib "$lib_dir/$macro.lib")
  done
  if ! TMPDIR=/tmp nice -n 10 gatesyn --top rdc_top "${libs[@]}" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc syn/rdc_top.sdc --reset i_rst_n --same-polarity --ignore-assertions \
    --mem-max-bits 4096 --threads "${NUM_CORES:-2}" --stat "$out/synth_stat.txt" \
    -o "$netlist" -f rtl/rdc_top.f >"$out/synth.log" 2>&1; then
    echo "gate: synthesis FAILED"
    tail -20 "$out/synth.log"
    exit 1
  fi
  grep -E 'FLOW-040' "$out/synth.log" || true
fi

# Give the netlist the parameter that the testbenches set, at its only value
sed '0,/^module rdc_top(/s//module rdc_top #(parameter int AXI_ID_W = 8) (/' "$netlist" \
  >"$out/rdc_top_gate.v"
grep -q 'module rdc_top #(parameter int AXI_ID_W = 8)' "$out/rdc_top_gate.v" || {
  echo "gate: FAIL, no rdc_top module header in $netlist"
  exit 1
}

# Cell models without their timing, then the macros and the netlist
{
  for cell_file in "$cell_dir"/*RVT*.v "$cell_dir"/empty.v; do
    echo "-v $cell_file"
  done
  echo "-f rtl/rdc_macros_sim.f"
  echo "rtl/rdc_pkg.sv"
  echo "$out/rdc_top_gate.v"
} >"$out/gate.f"
sim_opts=(-nospecify --timescale 1ns/1ps)

# Reset from X: every control output known
echo "gate: reset check from X, log $out/gate_reset.log"
start=$(date +%s)
nice -n 10 poppy sim "${sim_opts[@]}" -f "$out/gate.f" dv/gate/rdc_gate_reset_tb.sv \
  --top rdc_gate_reset_tb --seed 1 >"$out/gate_reset.log" 2>&1
reset_status=$?
grep -E '^(ERROR|PASS|FAIL|gate_reset)' "$out/gate_reset.log" | tail -25
if [ $reset_status -eq 0 ] && grep -q '^PASS gate_reset' "$out/gate_reset.log"; then
  echo "gate: reset check PASS after $(($(date +%s) - start)) s"
else
  echo "gate: reset check FAIL (exit $reset_status) after $(($(date +%s) - start)) s"
  status=1
fi

# One top-level test with the netlist in place of the RTL
grep -v -e '^-f rtl/rdc_top.f' -e '^-f rtl/rdc_macros_sim.f' dv/tb.f >"$out/tb_gate.f"
echo "gate: top-level test $test_name, log $out/$test_name.log"
start=$(date +%s)
nice -n 10 poppy sim "${sim_opts[@]}" -f "$out/gate.f" -f "$out/tb_gate.f" --top rdc_tb \
  --seed 1 "+TEST=$test_name" +SEED=1 >"$out/$test_name.log" 2>&1
test_status=$?
grep -E '^(PASS|FAIL) ' "$out/$test_name.log" | tail -1
if [ $test_status -eq 0 ] && [ "$(grep -E '^(PASS|FAIL) ' "$out/$test_name.log" | tail -1)" = "PASS $test_name" ]; then
  echo "gate: $test_name PASS after $(($(date +%s) - start)) s"
else
  echo "gate: $test_name FAIL (exit $test_status) after $(($(date +%s) - start)) s"
  tail -20 "$out/$test_name.log"
  status=1
fi
exit $status
