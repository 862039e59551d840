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
# Full tops
# -----------------------------------------------------------------------------
# A top is synthesized block by block (syn/blocks.txt) and timed linked in
# OpenSTA by syn/hier.py, which reuses every block netlist newer than its
# sources. Layout runs unit by unit.
if [[ -z $unit ]]; then
  [[ $step == synth ]] || fail "a full top is laid out unit by unit (UNIT=<module>)"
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

# -----------------------------------------------------------------------------
# Unit sources
# -----------------------------------------------------------------------------
# A unit is read from every RTL file, and slang elaborates only its own tree.
declare -A sources
[[ -f $root/rtl/$unit.sv ]] || fail "no module file rtl/$unit.sv"
tops=("$unit")
sources[$unit]=$(ls "$root"/rtl/*.sv | tr '\n' ' ')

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
      fail "$top: $cells cells is past $layout_cells_max, so lay it out unit by unit (UNIT=<module>)"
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
