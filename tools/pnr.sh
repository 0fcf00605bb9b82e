#!/usr/bin/env bash
# Layout, routed equivalence and timing of each unit
#
# tools/pnr.sh [--synth] [unit ..]   with no unit, all units; PNR_JOBS units
# are laid out side by side. --synth stops after synthesis and the timing of
# the unit's ports, and there UNIT_UNTIMED_PORTS may name port signals to
# leave untimed
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
: "${FLOW_HOME:?FLOW_HOME must point to the layout flow}"
synth_only=0
if [ "${1:-}" = --synth ]; then
  synth_only=1
  shift
fi
if [ "$synth_only" = 0 ] && [ -n "${UNIT_UNTIMED_PORTS:-}" ]; then
  echo "pnr: UNIT_UNTIMED_PORTS is for --synth alone, since a layout must time every port"
  exit 1
fi

units_all="rdc_regs rdc_own rdc_dispatch rdc_spec rdc_dmem_master rdc_host_req rdc_wbb rdc_snoop
  rdc_data_bank rdc_tag_bank rdc_port rdc_mshr_slice"
units=${*:-}
cores=${NUM_CORES:-2}
pnr_exe=${PNR_EXE:-/usr/local/bin/laypnr}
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

# Synthesize one unit for layout, with the stages that guide the checker and
# the timing of its ports against the unit constraints
synth_unit() {
  local unit=$1 dir=$2
  mkdir -p "$dir/eq/in"
  echo "pnr: $unit: synthesis"
  DESIGN_NAME=$unit TMPDIR=/tmp nice -n 10 gatesyn tools/synth_unit.tcl "$unit" "$dir" "$cores" \
    rtl/rdc_top.f >"$dir/synth.log" 2>&1 || return 1
  # A constraint that did not apply leaves the unit timed against the wrong budget
  if grep -q 'SDC-00[0-9]' "$dir/synth.log"; then
    grep 'SDC-00[0-9]' "$dir/synth.log" | sed 's/^/pnr:   /'
    return 1
  fi
  grep '\[FLOW-040\]' "$dir/synth.log" | tail -1 | sed 's/^/pnr:   /'
  [ "$synth_only" = 1 ] && return 0
  # shellcheck disable=SC2046
  TMPDIR=/tmp nice -n 10 gatesyn ref --top "$unit" $(synth_libs) --ignore-assertions \
    -o "$dir/eq/in/ref.v" -f rtl/rdc_top.f >"$dir/ref.log" 2>&1 || return 1
}

# Size the die by the pins where the edges at the set utilization are too short
die_for_pins() {
  local unit=$1 dir=$2
  # The unit's own ports, and the cells of the whole hierarchy where
  # synthesis kept modules apart
  awk -v unit="$unit" '/^=== / {section = $2}
    section == unit && / port bits$/ {bits = $1}
    (section == unit || section == "design") && / cells$/ {area = $2}
    END {
      pin_side = bits * 0.05 * 1.25 / 4 + 4
      area_side = sqrt(area / 0.45) + 4
      if (pin_side > area_side) {
        printf "%.2f", pin_side
      }
    }' "$dir/synth_stat.txt"
}

# Every stage of the flow that loads a design, by the hook that it sources
# right after loading
stage_hooks() {
  local stage
  for stage in $(grep -ho 'source_step_tcl PRE [A-Z_]*' "$FLOW_HOME"/scripts/*.tcl | awk '{print $3}' | sort -u); do
    printf 'PRE_%s_TCL=%s\n' "$stage" "$root/tools/pnr_port_clock.tcl"
  done
}

# Place and route through the stock flow
layout_unit() {
  local unit=$1 dir=$2 side die_area="" core_area="" hooks
  mapfile -t hooks < <(stage_hooks)
  if [ "${#hooks[@]}" -lt 10 ]; then
    echo "pnr: $unit: found ${#hooks[@]} stage hooks in the flow's scripts, too few to time each corner on its own"
    return 1
  fi
  side=$(die_for_pins "$unit" "$dir")
  if [ -n "$side" ]; then
    die_area="0 0 $side $side"
    core_area="2 2 $(awk -v side="$side" 'BEGIN {printf "%.2f %.2f", side - 2, side - 2}')"
    echo "pnr: $unit: layout, die of $side um a side for its pins"
  else
    echo "pnr: $unit: layout"
  fi
  mkdir -p "$dir/flow"
  (cd "$dir/flow" && nice -n 10 make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    UNIT="$unit" UNIT_NETLIST="$dir/$unit.v" UNIT_MACROS="$(macros_of "$unit")" \
    UNIT_DIE_AREA="$die_area" UNIT_CORE_AREA="$core_area" \
    "${hooks[@]}" \
    OPENROAD_EXE="$pnr_exe" NUM_CORES="$cores" \
    WORK_HOME="$dir/flow" FLOW_VARIANT=base finish) >"$dir/flow.log" 2>&1 || return 1
  # A stage that timed both corners in one mode, or whose port clock follows
  # no tree, has ports timed against the wrong neighbours
  local logs
  logs=$(grep -l 'LPN-010[12]' "$dir"/flow/logs/asap7/"$unit"/base/*.log 2>/dev/null)
  if [ -n "$logs" ]; then
    echo "pnr: $unit: a port clock spans both corners (LPN-0102) or follows no tree (LPN-0101) in" \
      $(basename -a $logs)
    return 1
  fi
}

# Timing at both corners, routing and DRC figures of the routed unit
report_unit() {
  local unit=$1 dir=$2
  echo "pnr: $unit: sign-off reports"
  local drc_file=$dir/flow/reports/asap7/$unit/base/5_route_drc.rpt
  (cd "$dir/flow" && REPORT_FILE="$dir/signoff.txt" PORT_CLOCK_TCL="$root/tools/pnr_port_clock.tcl" \
    nice -n 10 make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    UNIT="$unit" UNIT_NETLIST="$dir/$unit.v" UNIT_MACROS="$(macros_of "$unit")" \
    OPENROAD_EXE="$pnr_exe" NUM_CORES="$cores" \
    WORK_HOME="$dir/flow" FLOW_VARIANT=base \
    RUN_SCRIPT="$root/syn/pnr/report_unit.tcl" run) >"$dir/report.log" 2>&1 || return 1
  [ -f "$dir/signoff.txt" ] || return 1
  # The port clock must follow the tree of each corner on its own
  ! grep -q 'LPN-010[12]' "$dir/report.log" || return 1
  # A missing router report counts as a failure, an empty one as no violation
  [ -f "$drc_file" ] || return 1
  echo "drc_violations $(grep -c 'violation type' "$drc_file")" >>"$dir/signoff.txt"
  # The router's own count after its last pass, which must agree
  local route_log=$dir/flow/logs/asap7/$unit/base/5_2_route.log last
  last=$(grep 'DRT-0199' "$route_log" 2>/dev/null | tail -1 | sed 's/.*= *\([0-9]*\).*/\1/')
  echo "router_violations ${last:--}" >>"$dir/signoff.txt"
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

# Read one figure of a unit's sign-off file, or "-" where it is missing
figure() {
  local value
  value=$(awk -v key="$2" '$1 == key {print $2}' "$1/signoff.txt" 2>/dev/null)
  echo "${value:--}"
}

# Judge a unit: routed, reported, no DRC violation, no negative slack, proved
# equal
judge_unit() {
  local dir=$1 key value
  [ "$(cat "$dir/layout.txt" 2>/dev/null)" = ok ] || return 1
  [ "$(cat "$dir/report.txt" 2>/dev/null)" = ok ] || return 1
  [ "$(figure "$dir" open_nets)" = 0 ] || return 1
  [ "$(figure "$dir" drc_violations)" = 0 ] || return 1
  [ "$(figure "$dir" router_violations)" = 0 ] || return 1
  for key in setup_WC_wns_ps hold_WC_wns_ps setup_BC_wns_ps hold_BC_wns_ps; do
    value=$(figure "$dir" "$key")
    [ "$value" != - ] || return 1
    awk -v slack="$value" 'BEGIN {exit !(slack >= 0)}' || return 1
  done
  [ "$(cat "$dir/equivalence.txt" 2>/dev/null)" = pass ] || return 1
}

# Print the port signals of a unit that miss their budgets, worst first
port_misses() {
  local dir=$1
  awk 'NR > 1 && $7 != "none" && $7 < 0 {printf "pnr:   %s %s, %d bits, slack %s ps, %s %s %s\n", $1, $2, $3, $7, $8, $9, $10}' \
    "$dir/ports.txt"
}

# All units by default, those with macros first: they take longest, and side
# by side the run then ends sooner
if [ -z "$units" ]; then
  for unit in $units_all; do
    [ -n "$(macros_of "$unit")" ] && units+=" $unit"
  done
  for unit in $units_all; do
    [ -z "$(macros_of "$unit")" ] && units+=" $unit"
  done
fi

# Synthesis and port timing alone, for the interface budgets
if [ "$synth_only" = 1 ]; then
  status=0
  for unit in $units; do
    dir=$out_root/$unit
    rm -rf "$dir"
    mkdir -p "$dir"
    start=$(date +%s)
    if synth_unit "$unit" "$dir"; then
      misses=$(port_misses "$dir")
      echo "pnr: $unit: synthesis ok, $(($(date +%s) - start)) s," \
        "$(printf '%s' "$misses" | grep -c .) port signals miss their budgets"
      [ -n "$misses" ] && echo "$misses"
      [ -z "$misses" ] || status=1
    else
      echo "pnr: $unit: synthesis FAILED, log $dir/synth.log"
      status=1
    fi
  done
  exit $status
fi

# Lay out, report and prove one unit, and judge it in verdict.txt
run_unit() {
  local unit=$1 dir=$out_root/$1 start synth=fail layout=fail report=fail equiv=fail
  start=$(date +%s)
  if synth_unit "$unit" "$dir"; then
    synth=ok
    port_misses "$dir"
    if layout_unit "$unit" "$dir"; then
      layout=ok
    fi
    if report_unit "$unit" "$dir"; then
      report=ok
    fi
    if equiv_unit "$unit" "$dir"; then
      equiv=pass
    else
      equiv="fail(exit $?)"
    fi
  fi
  echo "$layout" >"$dir/layout.txt"
  echo "$report" >"$dir/report.txt"
  echo "$equiv" >"$dir/equivalence.txt"
  echo "$(($(date +%s) - start))" >"$dir/seconds.txt"
  echo "pnr: $unit: synthesis $synth, layout $layout, reports $report, equivalence $equiv," \
    "$(cat "$dir/seconds.txt") s"
  [ -f "$dir/signoff.txt" ] && sed 's/^/pnr:   /' "$dir/signoff.txt"
  if judge_unit "$dir"; then
    echo PASS >"$dir/verdict.txt"
  else
    echo FAIL >"$dir/verdict.txt"
  fi
  echo "pnr: $unit $(cat "$dir/verdict.txt")"
}

# Units side by side: PNR_JOBS, or as many as the cores allow at NUM_CORES
# each and the available memory at PNR_JOB_MEMORY_MB each
unit_count=$(echo $units | wc -w)
job_memory_mb=${PNR_JOB_MEMORY_MB:-3072}
if [ -n "${PNR_JOBS:-}" ]; then
  parallel=$PNR_JOBS
else
  by_cores=$(($(nproc) / cores))
  by_memory=$(($(awk '/^MemAvailable:/ {print $2}' /proc/meminfo) / 1024 / job_memory_mb))
  parallel=$((by_cores < by_memory ? by_cores : by_memory))
fi
[ "$parallel" -gt "$unit_count" ] && parallel=$unit_count
[ "$parallel" -ge 1 ] || parallel=1

# Print a finished unit's progress in one piece
declare -A unit_of_job=()
show_finished() {
  local pid
  wait -n -p pid
  cat "$out_root/${unit_of_job[$pid]}/console.txt"
  unset "unit_of_job[$pid]"
}

# Stop every unit still running, with all that it started, when the run is stopped
stop_jobs() {
  local pid
  for pid in "${!unit_of_job[@]}"; do
    kill -TERM -- "-$pid" 2>/dev/null
  done
  exit 130
}

if [ "$parallel" = 1 ]; then
  for unit in $units; do
    rm -rf "${out_root:?}/$unit"
    mkdir -p "$out_root/$unit"
    run_unit "$unit"
  done
else
  echo "pnr: $unit_count units, $parallel at a time with NUM_CORES=$cores each;" \
    "each unit's progress follows when it is done"
  trap stop_jobs INT TERM
  # A unit runs in a process group of its own, so that stop_jobs reaches its tools
  set -m
  for unit in $units; do
    while [ "${#unit_of_job[@]}" -ge "$parallel" ]; do
      show_finished
    done
    rm -rf "${out_root:?}/$unit"
    mkdir -p "$out_root/$unit"
    run_unit "$unit" >"$out_root/$unit/console.txt" 2>&1 &
    unit_of_job[$!]=$unit
    echo "pnr: $unit: started"
  done
  while [ "${#unit_of_job[@]}" -gt 0 ]; do
    show_finished
  done
  set +m
  trap - INT TERM
fi

# A unit without a verdict failed too
status=0
for unit in $units; do
  [ "$(cat "$out_root/$unit/verdict.txt" 2>/dev/null)" = PASS ] || status=1
done

# Table of every unit that has results, WNS/TNS in ps
echo "pnr: unit, cells, macros, area (um2), open nets, DRC, setup WC, hold WC, setup BC, hold BC," \
  "equivalence, seconds"
for unit in $units_all; do
  dir=$out_root/$unit
  [ -f "$dir/seconds.txt" ] || continue
  line="| $unit"
  for key in cells macros area_um2 open_nets drc_violations; do
    line+=" | $(figure "$dir" $key)"
  done
  for key in setup_WC hold_WC setup_BC hold_BC; do
    line+=" | $(figure "$dir" ${key}_wns_ps) / $(figure "$dir" ${key}_tns_ps)"
  done
  line+=" | $(cat "$dir/equivalence.txt") | $(cat "$dir/seconds.txt") |"
  echo "$line"
done
exit $status
