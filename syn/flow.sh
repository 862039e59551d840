#!/usr/bin/env bash
# =============================================================================
# flow.sh : ASAP7 synthesis and layout through the OpenROAD flow
# =============================================================================
set -uo pipefail

usage="usage: syn/flow.sh synth|pnr [module]"
step=${1:-}
unit=${2:-}
if [[ $step != synth && $step != pnr ]]; then
  echo "$usage" >&2
  exit 2
fi

# Synthesis and every report are stopped after SYN_TIMEOUT seconds, the
# layout of a unit after PNR_TIMEOUT seconds. A design past 40,000 cells is not
# laid out whole, but unit by unit.
root=$(cd "$(dirname "$0")/.." && pwd -P)
work_root=${SYN_WORK:-/tmp/spb_syn}
cores=${NUM_CORES:-3}
run_limit=${SYN_TIMEOUT:-2400}
layout_limit=${PNR_TIMEOUT:-10800}
layout_cells_max=40000

fail() {
  echo "$step: $*" >&2
  exit 1
}

# -----------------------------------------------------------------------------
# Tools
# -----------------------------------------------------------------------------
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set, so the OpenROAD flow is not available"
[[ -f $FLOW_HOME/Makefile ]] || fail "no OpenROAD flow Makefile in FLOW_HOME ($FLOW_HOME)"
[[ -d $FLOW_HOME/platforms/asap7 ]] || fail "the ASAP7 platform is missing from FLOW_HOME ($FLOW_HOME)"
for tool in yosys openroad make timeout; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done

work_root=$(realpath -m "$work_root")
case $work_root/ in
  "$root"/*) fail "the build folder $work_root must lie outside the repository" ;;
esac
mkdir -p "$work_root" || fail "cannot create $work_root"

# Yosys's abc can hang where TERM is unset or TMPDIR is long.
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# -----------------------------------------------------------------------------
# Layout list
# -----------------------------------------------------------------------------
# syn/units.txt names how every module of both builds is laid out. A whole or
# reduced unit carries its expected cell count, which orders make pnr and
# sets its memory share.
unit_list=$root/syn/units.txt
declare -A unit_mode unit_args unit_cells
unit_order=()
[[ -f $unit_list ]] || fail "layout list syn/units.txt missing"
while read -r name mode args; do
  [[ -z $name || $name == \#* ]] && continue
  [[ -f $root/rtl/$name.sv ]] || fail "syn/units.txt: no module file rtl/$name.sv"
  [[ -z ${unit_mode[$name]:-} ]] || fail "syn/units.txt: $name listed twice"
  case $mode in
    whole | reduced)
      read -r count args <<<"$args"
      [[ $count =~ ^[0-9]+$ ]] || fail "syn/units.txt: $name is $mode without a cell count"
      unit_cells[$name]=$count
      if [[ $mode == whole && -n $args ]]; then
        fail "syn/units.txt: $name is whole but has '$args'"
      fi
      if [[ $mode == reduced && -z $args ]]; then
        fail "syn/units.txt: $name is reduced with no parameters"
      fi
      ;;
    split | within) [[ -n $args ]] || fail "syn/units.txt: $name is $mode with nothing after it" ;;
    *) fail "syn/units.txt: $name has unknown layout '$mode'" ;;
  esac
  unit_mode[$name]=$mode
  unit_args[$name]=$args
  unit_order+=("$name")
done <"$unit_list"

# -----------------------------------------------------------------------------
# Layout of the whole list
# -----------------------------------------------------------------------------
# PNR_JOBS units (3) are laid out at a time, largest first, so the units most
# likely to run long or fail start early. Each runs on NUM_CORES cores (2
# unless set). A unit is started only while the memory shares of the running
# units stay within PNR_MEMORY_GB (24), and a smaller unit may start ahead of
# one that does not fit. The share is scaled from 22 GB at 60,000 cells, at
# least 2 GB, because detailed routing peaked at 6.9 GB for 18,527 cells and
# 10.5 GB for 32,334. A unit whose share alone is past the limit runs by
# itself.
memory_share() {
  local share=$((($1 * 22 + 59999) / 60000))
  echo $((share < 2 ? 2 : share))
}

batch_units() {
  local jobs=${PNR_JOBS:-3}
  local memory_limit=${PNR_MEMORY_GB:-24}
  export NUM_CORES=${NUM_CORES:-2}
  [[ $jobs =~ ^[1-9][0-9]*$ ]] || fail "PNR_JOBS must be a positive number, not '$jobs'"
  [[ $memory_limit =~ ^[1-9][0-9]*$ ]] || fail "PNR_MEMORY_GB must be a positive number, not '$memory_limit'"

  local pending=() name
  while read -r _ name; do
    pending+=("$name")
  done < <(for name in "${unit_order[@]}"; do
    [[ ${unit_mode[$name]} == whole || ${unit_mode[$name]} == reduced ]] || continue
    echo "${unit_cells[$name]} $name"
  done | sort -k1,1nr -k2,2)

  declare -A running_name=() running_share=()
  local failed=() used=0 pid share index started code
  echo "pnr: ${#pending[@]} units, $jobs at a time within $memory_limit GB, $NUM_CORES cores each"
  while ((${#pending[@]} || ${#running_name[@]})); do
    started=0
    if ((${#running_name[@]} < jobs)); then
      for index in "${!pending[@]}"; do
        name=${pending[$index]}
        share=$(memory_share "${unit_cells[$name]}")
        if ((used + share <= memory_limit || ${#running_name[@]} == 0)); then
          mkdir -p "$work_root/$name"
          "$root/syn/flow.sh" pnr "$name" >"$work_root/$name/pnr.out" 2>&1 &
          pid=$!
          running_name[$pid]=$name
          running_share[$pid]=$share
          used=$((used + share))
          unset "pending[$index]"
          pending=("${pending[@]}")
          echo "pnr $name: started, ${unit_cells[$name]} cells, $share GB, output $work_root/$name/pnr.out"
          started=1
          break
        fi
      done
    fi
    ((started)) && continue

    code=0
    wait -n -p pid "${!running_name[@]}" || code=$?
    name=${running_name[$pid]}
    used=$((used - running_share[$pid]))
    unset "running_name[$pid]" "running_share[$pid]"
    if ((code)); then
      failed+=("$name")
      echo "pnr $name: failed ($(tail -n 1 "$work_root/$name/pnr.out"))"
    else
      echo "pnr $name: passed"
    fi
  done

  if ((${#failed[@]})); then
    echo "pnr: ${#failed[@]} units failed: ${failed[*]}"
    exit 1
  fi
  echo "pnr: every listed unit passed"
  exit 0
}

# -----------------------------------------------------------------------------
# Full tops
# -----------------------------------------------------------------------------
# A top is synthesized block by block (syn/blocks.txt) and timed linked in
# OpenSTA by syn/hier.py, which reuses every block netlist newer than its
# sources. Layout runs unit by unit.
if [[ $step == synth && -z $unit ]]; then
  command -v sta >/dev/null || fail "sta is not on PATH"
  SYN_WORK=$work_root NUM_CORES=$cores SYN_TIMEOUT=$run_limit python3 "$root/syn/hier.py" \
    || fail "block synthesis or linked timing failed"
  status=0
  for top in spb_offload spb_inline; do
    summary=$work_root/$top/synth_summary.txt
    for key in cells cell_area_um2 macros setup_wc_slack_ps setup_wc_start setup_wc_end \
      setup_wc_blocks failing_endpoints cross_1_slack_ps timing_ok; do
      grep -q "^$key " "$summary" 2>/dev/null || fail "$top: '$key' missing from $summary"
    done
    cat "$summary"
    if [[ $(awk '$1 == "timing_ok" { print $2 }' "$summary") != yes ]]; then
      echo "synth $top: negative slack"
      status=1
    fi
  done
  exit $status
fi

if [[ $step == pnr && -z $unit ]]; then
  # Every module of both file lists has a line, and every name after split or
  # within has one too.
  for top in spb_offload spb_inline; do
    [[ -f $root/rtl/$top.f ]] || fail "file list rtl/$top.f missing"
    while read -r line; do
      line=${line%%//*}
      line=${line%%#*}
      name=$(basename "${line// /}" .sv)
      [[ -z $name || $name == *_pkg ]] && continue
      [[ -n ${unit_mode[$name]:-} ]] || fail "syn/units.txt: $name of rtl/$top.f has no line"
    done <"$root/rtl/$top.f"
  done
  for name in "${unit_order[@]}"; do
    case ${unit_mode[$name]} in
      split)
        for part in ${unit_args[$name]}; do
          [[ -n ${unit_mode[$part]:-} ]] || fail "syn/units.txt: $part of $name has no line"
        done
        ;;
      within)
        part=${unit_args[$name]}
        [[ ${unit_mode[$part]:-} == whole || ${unit_mode[$part]:-} == reduced ]] \
          || fail "syn/units.txt: $name is within $part, which is not laid out"
        ;;
    esac
  done

  batch_units
fi

# -----------------------------------------------------------------------------
# Designs and sources
# -----------------------------------------------------------------------------
# A unit is read from every RTL file, and slang elaborates only its own tree.
declare -A sources
top_params=""
variant=base
[[ -f $root/rtl/$unit.sv ]] || fail "no module file rtl/$unit.sv"
tops=("$unit")
sources[$unit]=$(ls "$root"/rtl/*.sv | tr '\n' ' ')
# make synth takes the reduced parameters only when SYN_REDUCED=1.
if [[ ${unit_mode[$unit]:-} == reduced && ($step == pnr || ${SYN_REDUCED:-0} == 1) ]]; then
  for setting in ${unit_args[$unit]}; do
    [[ $setting == ?*=?* ]] || fail "syn/units.txt: $unit has parameter '$setting', not NAME=value"
    top_params+="${setting%%=*} ${setting#*=} "
  done
  # A reduced unit keeps its own results, apart from a full-size synthesis.
  variant=reduced
  echo "$step $unit: reduced size, $top_params"
elif [[ ${SYN_REDUCED:-0} == 1 ]]; then
  fail "$unit has no reduced line in syn/units.txt"
fi

# -----------------------------------------------------------------------------
# Flow steps
# -----------------------------------------------------------------------------
flow() {
  local top=$1 limit=$2
  shift 2
  (cd "$work_root/$top" && timeout "$limit" make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$top" \
    SPB_FILES="${sources[$top]}" \
    WORK_HOME="$work_root/$top" \
    NUM_CORES="$cores" \
    VERILOG_TOP_PARAMS="$top_params" \
    FLOW_VARIANT="$variant" \
    "$@") >>"$log" 2>&1
}

summarize() {
  local top=$1 stage=$2
  local summary=$work_root/$top/${stage}_summary.txt
  rm -f "$summary"
  flow "$top" "$run_limit" run RUN_SCRIPT="$root/syn/report.tcl" SPB_STAGE="$stage" SPB_SUMMARY="$summary" \
    || fail "$top: timing report failed (see $log)"
  local keys=(cells pins cell_area_um2 macro_area_um2 macros setup_wc_slack_ps setup_wc_start setup_wc_end timing_ok)
  if [[ $stage == final ]]; then
    keys+=(setup_bc_slack_ps hold_wc_slack_ps hold_bc_slack_ps unrouted_nets route_drc)
  fi
  for key in "${keys[@]}"; do
    grep -q "^$key " "$summary" 2>/dev/null || fail "$top: '$key' missing from $summary"
  done
  cat "$summary"
}

# Digest of the configuration, the constraint, the parameters and the RTL
# file names. make redoes synthesis when a source file is newer than the
# netlist, but it does not see these.
settings_stamp() {
  { cat "$root/syn/config.mk" "$root/syn/constraint.sdc"; echo "$top_params"; echo "${sources[$1]}"; } \
    | sha256sum | cut -d' ' -f1
}

# Digest of a netlist, without its source line attributes that move with any
# edit, and of the settings
layout_inputs() {
  { grep -v '^ *(\* src = .* \*)$' "$1"; echo "$2"; } | sha256sum | cut -d' ' -f1
}

value() {
  awk -v key="$2" '$1 == key { print $2 }' "$work_root/$1/$3_summary.txt"
}

status=0
for top in "${tops[@]}"; do
  mkdir -p "$work_root/$top"
  log=$work_root/$top/$step.log
  : >"$log"
  start=$(date +%s)
  echo "$step $top: build folder $work_root/$top, log $log"

  # Stale results
  # The flow would otherwise reuse every step whose inputs are older than its
  # result, and a layout made under other settings would be reported as new.
  settings=$(settings_stamp "$top")
  stamp_file=$work_root/$top/settings_$variant.txt
  if [[ $(cat "$stamp_file" 2>/dev/null) != "$settings" ]]; then
    for kind in results logs objects reports; do
      rm -rf "$work_root/$top/$kind/asap7/$top/$variant"
    done
    rm -f "$work_root/$top/layout_$variant.txt"
    echo "$step $top: new settings, earlier results of the $variant variant deleted"
  fi
  echo "$settings" >"$stamp_file"

  flow "$top" "$run_limit" synth || fail "$top: synthesis failed or ran past $run_limit s (see $log)"
  summarize "$top" synth

  if [[ $step == pnr ]]; then
    cells=$(value "$top" cells synth)
    if ((cells > layout_cells_max)); then
      fail "$top: $cells cells is past $layout_cells_max, so lay it out at a reduced size or through its sub-units (syn/units.txt)"
    fi
    # A layout is reused under PNR_REUSE=1 when its netlist and settings are
    # those of the finished layout in the build folder. Otherwise every
    # layout step is deleted and run again.
    results=$work_root/$top/results/asap7/$top/$variant
    layout_file=$work_root/$top/layout_$variant.txt
    inputs=$(layout_inputs "$results/1_2_yosys.v" "$settings")
    if [[ ${PNR_REUSE:-0} == 1 && -f $results/6_final.odb \
      && $(cat "$layout_file" 2>/dev/null) == "$inputs" ]]; then
      echo "$step $top: netlist and settings unchanged, layout reused"
    else
      rm -f "$layout_file"
      for kind in results logs reports; do
        rm -rf "$work_root/$top/$kind/asap7/$top/$variant"/[2-6]_*
      done
      rm -f "$results"/{route.guide,output_guide.mod,updated_clks.sdc}
      # The floorplan takes the pin count and the cell and macro area, so that
      # a pin-bound unit gets its die from syn/config.mk.
      area=$(awk '$1 == "cell_area_um2" || $1 == "macro_area_um2" { sum += $2 } END { print sum }' \
        "$work_root/$top/synth_summary.txt")
      flow "$top" "$layout_limit" finish \
        SPB_PINS="$(value "$top" pins synth)" \
        SPB_AREA="$area" \
        || fail "$top: layout failed or ran past $layout_limit s (see $log)"
      echo "$inputs" >"$layout_file"
    fi
    summarize "$top" final
    [[ $(value "$top" unrouted_nets final) == 0 ]] || { echo "$step $top: unrouted nets"; status=1; }
    [[ $(value "$top" route_drc final) == 0 ]] || { echo "$step $top: router DRC violations"; status=1; }
    stage=final
  else
    stage=synth
  fi

  if [[ $(value "$top" timing_ok $stage) != yes ]]; then
    echo "$step $top: negative slack"
    status=1
  fi
  echo "$step $top: done in $(($(date +%s) - start)) s"
done

exit $status
