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
for file in "${formatted[@]}"; do
  if ! verible-verilog-syntax "$file" >/dev/null 2>&1; then
    echo "lint: $file: Verible cannot parse it"
    status=1
  elif ! verible-verilog-format --flagfile=dv/scripts/verible_format.flags --verify "$file" >/dev/null 2>&1; then
    echo "lint: $file: not in the Verible layout (make format)"
    status=1
  fi
done

builds=("$@")
if [[ ${#builds[@]} -eq 0 ]]; then
  builds=(offload inline)
fi

for build in "${builds[@]}"; do
  filelist=rtl/spb_${build}.f
  top=spb_${build}
  if [[ ! -f $filelist ]]; then
    echo "lint $build: $filelist missing"
    status=1
    continue
  fi

  echo "lint $build: verilator"
  if ! verilator --lint-only --quiet-stats -Wall "$waivers" -f "$filelist" --top-module "$top"; then
    echo "lint $build: verilator failed"
    status=1
  fi

  echo "lint $build: slang"
  if ! slang "${slang_flags[@]}" -f "$filelist" --top "$top"; then
    echo "lint $build: slang failed"
    status=1
  fi
done

exit $status
