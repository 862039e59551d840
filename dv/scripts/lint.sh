#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of the shipped builds
# =============================================================================
set -uo pipefail

cd "$(dirname "$0")/../.."

waivers=rtl/lint/verilator.vlt

# slang waivers
# The package serves both builds, the register map and the software header, so
# every build leaves some of its constants and types unused.
# A size cast of an int loop index, such as 4'(i), is signed by definition and
# slang reports it as a sign conversion. Verilator -Wall checks every width.
# Observation signals are set in the RTL for the bound checkers only, and the
# APB byte strobes and PPROT are never read. Verilator -Wall still checks every
# unused signal and port, with a waiver and reason for each in its own file.
slang_flags=(
  -q
  -Weverything
  -Werror
  -Wno-unused-package-parameter
  -Wno-unused-package-typedef
  -Wno-sign-conversion
  -Wno-unused-but-set-variable
  -Wno-unused-port
)

status=0

builds=("$@")
if [[ ${#builds[@]} -eq 0 ]]; then
  builds=(offload inline)
fi

# Both builds are linted side by side, each into its own log
lint_build() {
  local build=$1
  local filelist=rtl/spb_${build}.f
  local top=spb_${build}
  local result=0
  if [[ ! -f $filelist ]]; then
    echo "lint $build: $filelist missing"
    return 1
  fi

  echo "lint $build: verilator"
  if ! verilator --lint-only --quiet-stats -Wall "$waivers" -f "$filelist" --top-module "$top"; then
    echo "lint $build: verilator failed"
    result=1
  fi

  echo "lint $build: slang"
  if ! slang "${slang_flags[@]}" -f "$filelist" --top "$top"; then
    echo "lint $build: slang failed"
    result=1
  fi
  return $result
}

logs=$(mktemp -d)
pids=()
for build in "${builds[@]}"; do
  lint_build "$build" >"$logs/$build.log" 2>&1 &
  pids+=($!)
done

# Generated tables
if ! python3 rtl/spb_fb_sched_rom.py --check; then
  echo "lint: rtl/spb_fb_sched_rom.sv differs from its generator"
  status=1
fi

# Register header
if ! python3 dv/scripts/check_regs_header.py; then
  echo "lint: sw/spb_regs.h differs from the Interface Specification"
  status=1
fi

# Waiver reasons
# Every lint_off needs a comment on the line itself or in the comment block
# directly above it.
if [[ ! -f $waivers ]]; then
  echo "lint: $waivers missing"
  status=1
elif ! awk '
    /^[ \t]*\/\// { reason = 1; next }
    /^[ \t]*$/    { reason = 0; next }
    /^[ \t]*lint_off/ {
      if (!reason && !/\/\//) { print FILENAME ":" FNR ": waiver without a reason"; bad = 1 }
      next
    }
    { reason = 0 }
    END { exit bad }' "$waivers"; then
  status=1
fi

# Layout
# verible-verilog-format leaves a file it cannot parse unchanged and still
# reports success, so every file is parsed on its own first.
read -r -a formatted <<<"${FORMATTED:-}"
if [[ ${#formatted[@]} -eq 0 ]]; then
  echo "lint: no files to check the layout of (FORMATTED is empty)"
  status=1
fi
check_layout() {
  if ! verible-verilog-syntax "$1" >/dev/null 2>&1; then
    echo "lint: $1: Verible cannot parse it"
    return 1
  elif ! verible-verilog-format --flagfile=dv/scripts/verible_format.flags --verify "$1" >/dev/null 2>&1; then
    echo "lint: $1: not in the Verible layout (make format)"
    return 1
  fi
}
export -f check_layout
if ! printf '%s\n' "${formatted[@]}" | xargs -P "$(nproc)" -I{} bash -c 'check_layout "$1"' _ {}; then
  status=1
fi

for index in "${!builds[@]}"; do
  wait "${pids[$index]}" || status=1
  cat "$logs/${builds[$index]}.log"
done
rm -rf "$logs"

exit $status
