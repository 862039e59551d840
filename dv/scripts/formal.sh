#!/usr/bin/env bash
# =============================================================================
# formal.sh : SymbiYosys proofs, covers and their summary
# =============================================================================
set -uo pipefail

cd "$(dirname "$0")/../.."
root=$(pwd)

# Yosys's abc can hang on a long TMPDIR
export TMPDIR=/tmp

work=${FORMAL_DIR:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-600}

# -----------------------------------------------------------------------------
# Checks, one per line: sby file and task
# -----------------------------------------------------------------------------
# A prove task passes only as a complete k-induction proof. A bmc task passes
# as bounded to its depth, and a cover task when every cover is reached.
checks=(
  "refcount   prove"
  "refcount   cover"
  "validate   prove"
  "validate   cover"
  "ring_cq    prove"
  "ring_cq    cover"
  "ring_cq    progress"
  "ring_cq    prog_cover"
  "inline_seq prove"
  "inline_seq progress"
  "inline_seq cover"
  "out_packet prove"
  "out_packet progress"
  "out_packet cover"
  "sorter     prove"
  "sorter     cover"
  "sorter     saturate"
  "sorter     sat_cover"
  "enc_start  prove"
  "enc_start  cover"
)

status=0
missing=0
for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: $tool not found"
    missing=1
  fi
done
if [[ $missing -ne 0 ]]; then
  echo "formal: FAILED, tools missing"
  exit 1
fi

mkdir -p "$work"

# Option of the task from the configuration sby wrote for it
task_option() {
  awk -v key="$2" '/^\[/ { section = $0; next }
                   section == "[options]" && $1 == key { print $2; exit }' "$1"
}

summary=()
for check in "${checks[@]}"; do
  read -r name task <<<"$check"
  dir=$work/${name}_${task}
  log=$work/${name}_${task}.log
  start=$(date +%s)

  ( cd dv/formal && timeout "$limit" sby -f -d "$dir" "$name.sby" "$task" ) >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))

  verdict=FAIL
  detail=""
  result=$(awk '{ print $1 }' "$dir/status" 2>/dev/null)
  mode=$(task_option "$dir/config.sby" mode 2>/dev/null)
  depth=$(task_option "$dir/config.sby" depth 2>/dev/null)
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$dir/config.sby" 2>/dev/null)

  if [[ $rc -eq 124 ]]; then
    detail="timed out after ${limit} s"
  elif [[ $rc -ne 0 || $result != PASS ]]; then
    detail="sby ${result:-gave no status} (rc $rc), log $log"
    failed=$(grep -h "failed assertion\|unreached cover" "$log" | sed 's/.*summary: *//' | head -3)
    [[ -n $failed ]] && detail="$detail; $(echo "$failed" | paste -sd';' -)"
  else
    case $mode in
      prove) verdict=PASS; detail="proved by k-induction, depth $depth" ;;
      bmc)   verdict=PASS; detail="bounded to depth $depth" ;;
      cover) verdict=PASS; detail="every cover reached within $depth steps" ;;
      *)     detail="unknown mode '$mode'" ;;
    esac
  fi

  [[ $verdict == PASS ]] || status=1
  line=$(printf '%-4s  %-20s  %-20s  %5d s  %s' "$verdict" "$name $task" "$engine" "$seconds" "$detail")
  echo "formal: $line"
  summary+=("$line")
done

echo
echo "formal summary (logs and traces in $work)"
for line in "${summary[@]}"; do
  echo "  $line"
done
if [[ $status -eq 0 ]]; then
  echo "formal: all ${#checks[@]} checks passed"
else
  echo "formal: FAILED"
fi
exit $status
