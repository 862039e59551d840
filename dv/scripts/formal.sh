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
parallel=${FORMAL_JOBS:-1}
only=${FORMAL_ONLY:-}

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
  "inline_seq prog_cover"
  "inline_seq cover"
  "out_packet prove"
  "out_packet progress"
  "out_packet prog_cover"
  "out_packet cover"
  "sorter     prove"
  "sorter     cover"
  "sorter     saturate"
  "sorter     sat_cover"
  "enc_start  prove"
  "enc_start  cover"
  "page_alloc prove"
  "page_alloc cover"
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

# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------
# A listed check whose sby run ends FAIL, with every failed assertion and
# unreached cover it reports matched by the expression, is reported as KNOWN
# and does not fail the run. Any other outcome of a listed check (time-out,
# error, undecided induction, one more failed property) fails as usual.
known_file=dv/formal/known_failures.txt
declare -A known_pattern=()
declare -A known_reason=()
known_line='^([a-z0-9_]+)[[:space:]]+([a-z0-9_]+)[[:space:]]+/(.+)/[[:space:]]+([^[:space:]].*)$'
if [[ -f $known_file ]]; then
  number=0
  while IFS= read -r raw || [[ -n $raw ]]; do
    number=$(( number + 1 ))
    [[ -z ${raw//[[:space:]]/} || $raw == \#* ]] && continue
    if [[ $raw =~ $known_line ]]; then
      known_pattern["${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"]=${BASH_REMATCH[3]}
      known_reason["${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"]=${BASH_REMATCH[4]}
    else
      echo "formal: $known_file:$number: expected '<sby> <task>  /<message>/  <reason>'"
      status=1
    fi
  done <"$known_file"
fi
for key in "${!known_pattern[@]}"; do
  listed=0
  for check in "${checks[@]}"; do
    read -r name task <<<"$check"
    [[ "$name $task" == "$key" ]] && listed=1
  done
  if [[ $listed -eq 0 ]]; then
    echo "formal: $key is listed as a known failure but is not a check"
    status=1
  fi
done

# Option of the task from the configuration sby wrote for it
task_option() {
  awk -v key="$2" '/^\[/ { section = $0; next }
                   section == "[options]" && $1 == key { print $2; exit }' "$1"
}

# Failed assertions and unreached covers, one a line, from the full summary
# that sby writes into the status file. The log's own summary stops at five
# properties, so it cannot show that every failure is the listed one.
failed_properties() {
  [[ -f $1 ]] || return 0
  awk '/^unreached cover statements:/ { unreached = 1; next }
       unreached && /^  / { sub(/^ +/, ""); print "unreached cover " $0; next }
       { unreached = 0 }
       /^ *failed assertion / { sub(/^ +/, ""); print }' "$1" | sort -u
}

# -----------------------------------------------------------------------------
# One check, its verdict line written next to its log
# -----------------------------------------------------------------------------
run_check() {
  local name=$1 task=$2
  local dir=$work/${name}_${task}
  local log=$work/${name}_${task}.log
  local start rc seconds verdict detail result mode depth engine failed unmatched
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
  failed=$(failed_properties "$dir/$result")

  if [[ $rc -eq 124 ]]; then
    detail="timed out after ${limit} s"
  elif [[ $rc -ne 0 || $result != PASS ]]; then
    detail="sby ${result:-gave no status} (rc $rc), log $log"
    [[ -n $failed ]] && detail="$detail; $(echo "$failed" | head -3 | paste -sd';' -)"
    if [[ -n ${known_pattern["$name $task"]+set} && $result == FAIL && -n $failed ]]; then
      unmatched=$(grep -Ev -- "${known_pattern["$name $task"]}" <<<"$failed")
      if [[ -z $unmatched ]]; then
        verdict=KNOWN
        detail="$detail; known failure: ${known_reason["$name $task"]}"
      else
        detail="$detail; not the listed failure: $(echo "$unmatched" | head -1)"
      fi
    fi
  else
    case $mode in
      prove) verdict=PASS; detail="proved by k-induction, depth $depth" ;;
      bmc)   verdict=PASS; detail="bounded to depth $depth" ;;
      cover) verdict=PASS; detail="every cover reached within $depth steps" ;;
      *)     detail="unknown mode '$mode'" ;;
    esac
    if [[ $verdict == PASS && -n ${known_pattern["$name $task"]+set} ]]; then
      detail="$detail; listed as a known failure, remove its line"
    fi
  fi

  printf '%-5s  %-22s  %-20s  %5d s  %s\n' "$verdict" "$name $task" "$engine" "$seconds" "$detail" \
    >"$work/${name}_${task}.verdict"
}

# -----------------------------------------------------------------------------
# Checks, FORMAL_JOBS at a time
# -----------------------------------------------------------------------------
# FORMAL_ONLY, an extended regular expression on "<sby> <task>", runs part of
# the list while a proof is worked on.
selected=()
for check in "${checks[@]}"; do
  read -r name task <<<"$check"
  if [[ -z $only ]] || grep -Eq -- "$only" <<<"$name $task"; then
    selected+=("$name $task")
  fi
done

for check in "${selected[@]}"; do
  read -r name task <<<"$check"
  rm -f "$work/${name}_${task}.verdict"
  while [[ $(jobs -rp | wc -l) -ge $parallel ]]; do
    wait -n
  done
  if [[ $parallel -gt 1 ]]; then
    run_check "$name" "$task" &
  else
    run_check "$name" "$task"
    echo "formal: $(cat "$work/${name}_${task}.verdict")"
  fi
done
wait

summary=()
known=0
for check in "${selected[@]}"; do
  read -r name task <<<"$check"
  if [[ -f $work/${name}_${task}.verdict ]]; then
    line=$(cat "$work/${name}_${task}.verdict")
  else
    line=$(printf '%-5s  %-22s  gave no verdict' FAIL "$name $task")
  fi
  [[ $parallel -gt 1 ]] && echo "formal: $line"
  case $line in
    PASS*)  ;;
    KNOWN*) known=$(( known + 1 )) ;;
    *)      status=1 ;;
  esac
  summary+=("$line")
done

echo
echo "formal summary (logs and traces in $work)"
for line in "${summary[@]}"; do
  echo "  $line"
done
if [[ $status -eq 0 ]]; then
  echo "formal: all ${#selected[@]} checks passed or known ($known known failures)"
else
  echo "formal: FAILED"
fi
exit $status
