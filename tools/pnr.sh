#!/usr/bin/env bash
# Layout, routed equivalence and timing of each unit
#
# tools/pnr.sh [unit ..]   with no unit, all units in turn
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
: "${FLOW_HOME:?FLOW_HOME must point to the layout flow}"

units_all="rdc_regs rdc_own rdc_dispatch rdc_spec rdc_dmem_master rdc_host_req rdc_wbb rdc_snoop
  rdc_data_bank rdc_tag_bank rdc_port rdc_mshr_slice"
units=${*:-$units_all}
cores=${NUM_CORES:-2}
out_root=$root/build/pnr
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out_root"

# Macros that a unit holds, by the RAM wrappers it instantiates
macros_of() {
  case $1 in
    rdc_data_bank) echo fakeram7_256x256 ;;
    rdc_tag_bank) echo fakeram7_256x256 ;;
    rdc_port) echo fakeregfile_64x64 ;;
    rdc_mshr_slice) echo fakeram7_64x256 ;;
    *) echo "" ;;
  esac
}

# Slow-corner libraries for synthesis, macros last
synth_libs() {
  local group
  for group in AO INVBUF OA SIMPLE; do
    printf -- '--lib %s ' "$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz)"
  done
  printf -- '--lib %s ' "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  for macro in fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64; do
    printf -- '--lib %s ' "$lib_dir/$macro.lib"
  done
}

# Synthesize one unit for layout, with the stages that guide the checker
synth_unit() {
  local unit=$1 dir=$2
  mkdir -p "$dir/eq/in"
  echo "pnr: $unit: synthesis"
  # shellcheck disable=SC2046
  TMPDIR=/tmp nice -n 10 gatesyn --top "$unit" $(synth_libs) \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc syn/pnr/rdc_unit.sdc --reset i_rst_n --same-polarity --ignore-assertions --threads "$cores" \
    --stages "$dir/eq/in/stages" --stat "$dir/synth_stat.txt" -o "$dir/$unit.v" \
    -f rtl/rdc_top.f >"$dir/synth.log" 2>&1 || return 1
  # shellcheck disable=SC2046
  TMPDIR=/tmp nice -n 10 gatesyn ref --top "$unit" $(synth_libs) --ignore-assertions \
    -o "$dir/eq/in/ref.v" -f rtl/rdc_top.f >"$dir/ref.log" 2>&1 || return 1
}

# Place and route through the stock flow
layout_unit() {
  local unit=$1 dir=$2
  echo "pnr: $unit: layout"
  mkdir -p "$dir/flow"
  (cd "$dir/flow" && nice -n 10 make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    UNIT="$unit" UNIT_NETLIST="$dir/$unit.v" UNIT_MACROS="$(macros_of "$unit")" \
    OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES="$cores" \
    WORK_HOME="$dir/flow" FLOW_VARIANT=base finish) >"$dir/flow.log" 2>&1
}

# Timing at both corners, routing and DRC figures of the routed unit
report_unit() {
  local unit=$1 dir=$2
  echo "pnr: $unit: sign-off reports"
  local drc_file=$dir/flow/reports/asap7/$unit/base/5_route_drc.rpt
  (cd "$dir/flow" && REPORT_FILE="$dir/signoff.txt" nice -n 10 make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    UNIT="$unit" UNIT_NETLIST="$dir/$unit.v" UNIT_MACROS="$(macros_of "$unit")" \
    OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES="$cores" \
    WORK_HOME="$dir/flow" FLOW_VARIANT=base \
    RUN_SCRIPT="$root/syn/pnr/report_unit.tcl" run) >"$dir/report.log" 2>&1 || return 1
  [ -f "$dir/signoff.txt" ] || return 1
  # A missing router report counts as a failure, an empty one as no violation
  [ -f "$drc_file" ] || return 1
  echo "drc_violations $(grep -c 'violation type' "$drc_file")" >>"$dir/signoff.txt"
}

# Prove the routed netlist equal to the RTL of the unit
equiv_unit() {
  local unit=$1 dir=$2 routed
  routed=$dir/flow/results/asap7/$unit/base/6_final.v
  echo "pnr: $unit: equivalence of the routed netlist"
  [ -f "$routed" ] || return 1
  cp "$routed" "$dir/eq/in/routed.v"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: ["
    local sep="" lib
    for lib in $(synth_libs | sed 's/--lib //g'); do
      printf "%s'%s'" "$sep" "$lib"
      sep=", "
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['i_clk']"
    echo "ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']"
    echo "hints: ['in/stages']"
    echo "threads: $cores"
    echo "budget_wall_s: ${EQ_BUDGET_S:-1800}"
    echo "report_json: 'report.json'"
    echo "log_file: 'eq.log'"
  } >"$dir/eq/job.yaml"
  (cd "$dir/eq" && nice -n 10 eqcheck --config job.yaml) >"$dir/eq.out" 2>&1
}

summary=$out_root/summary.txt
for unit in $units; do
  dir=$out_root/$unit
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$(date +%s)
  synth=fail layout=fail report=fail equiv=fail
  if synth_unit "$unit" "$dir"; then
    synth=ok
    if layout_unit "$unit" "$dir"; then
      layout=ok
    fi
    if report_unit "$unit" "$dir"; then
      report=ok
    fi
    if equiv_unit "$unit" "$dir"; then
      equiv=pass
    else
      equiv="fail($?)"
    fi
  fi
  seconds=$(($(date +%s) - start))
  echo "pnr: $unit: synthesis $synth, layout $layout, reports $report, equivalence $equiv, ${seconds} s"
  [ -f "$dir/signoff.txt" ] && cat "$dir/signoff.txt"
  echo "$unit synthesis=$synth layout=$layout reports=$report equivalence=$equiv seconds=$seconds" >>"$summary"
done
