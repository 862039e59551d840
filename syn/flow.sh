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

# Every flow call is stopped after SYN_TIMEOUT seconds. A design past 40,000
# cells is not laid out whole, but unit by unit.
root=$(cd "$(dirname "$0")/.." && pwd -P)
work_root=${SYN_WORK:-/tmp/spb_syn}
cores=${NUM_CORES:-3}
run_limit=${SYN_TIMEOUT:-2400}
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
# syn/units.txt names how every module of both builds is laid out. make pnr
# without a unit lays out each whole and reduced unit in list order, going on
# past a failure, and fails if any of them failed.
unit_list=$root/syn/units.txt
declare -A unit_mode unit_args
unit_order=()
if [[ $step == pnr ]]; then
  [[ -f $unit_list ]] || fail "layout list syn/units.txt missing"
  while read -r name mode args; do
    [[ -z $name || $name == \#* ]] && continue
    [[ -f $root/rtl/$name.sv ]] || fail "syn/units.txt: no module file rtl/$name.sv"
    [[ -z ${unit_mode[$name]:-} ]] || fail "syn/units.txt: $name listed twice"
    case $mode in
      whole) [[ -z $args ]] || fail "syn/units.txt: $name is whole but has '$args'" ;;
      reduced | split | within) [[ -n $args ]] || fail "syn/units.txt: $name is $mode with nothing after it" ;;
      *) fail "syn/units.txt: $name has unknown layout '$mode'" ;;
    esac
    unit_mode[$name]=$mode
    unit_args[$name]=$args
    unit_order+=("$name")
  done <"$unit_list"
fi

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

  failed=()
  for name in "${unit_order[@]}"; do
    [[ ${unit_mode[$name]} == whole || ${unit_mode[$name]} == reduced ]] || continue
    "$root/syn/flow.sh" pnr "$name" || failed+=("$name")
  done
  if ((${#failed[@]})); then
    echo "pnr: ${#failed[@]} units failed: ${failed[*]}"
    exit 1
  fi
  echo "pnr: every listed unit passed"
  exit 0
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
if [[ $step == pnr && ${unit_mode[$unit]:-} == reduced ]]; then
  for setting in ${unit_args[$unit]}; do
    [[ $setting == ?*=?* ]] || fail "syn/units.txt: $unit has parameter '$setting', not NAME=value"
    top_params+="${setting%%=*} ${setting#*=} "
  done
  # A reduced unit keeps its own results, apart from a full-size synthesis.
  variant=reduced
  echo "$step $unit: reduced size, $top_params"
fi

# -----------------------------------------------------------------------------
# Flow steps
# -----------------------------------------------------------------------------
flow() {
  local top=$1
  shift
  (cd "$work_root/$top" && timeout "$run_limit" make -f "$FLOW_HOME/Makefile" \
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
  flow "$top" run RUN_SCRIPT="$root/syn/report.tcl" SPB_STAGE="$stage" SPB_SUMMARY="$summary" \
    || fail "$top: timing report failed (see $log)"
  local keys=(cells cell_area_um2 macros setup_wc_slack_ps setup_wc_start setup_wc_end timing_ok)
  if [[ $stage == final ]]; then
    keys+=(setup_bc_slack_ps hold_wc_slack_ps hold_bc_slack_ps unrouted_nets route_drc)
  fi
  for key in "${keys[@]}"; do
    grep -q "^$key " "$summary" 2>/dev/null || fail "$top: '$key' missing from $summary"
  done
  cat "$summary"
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

  flow "$top" synth || fail "$top: synthesis failed or ran past $run_limit s (see $log)"
  summarize "$top" synth

  if [[ $step == pnr ]]; then
    cells=$(value "$top" cells synth)
    if ((cells > layout_cells_max)); then
      fail "$top: $cells cells is past $layout_cells_max, so lay it out at a reduced size or through its sub-units (syn/units.txt)"
    fi
    flow "$top" finish || fail "$top: layout failed or ran past $run_limit s (see $log)"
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
