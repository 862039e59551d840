#!/usr/bin/env bash
# =============================================================================
# equiv.sh : RTL against an earlier revision, Yosys equivalence
# =============================================================================
#
# equiv.sh <revision> <top> <file>... [-- <signal pair>...]
#
# The files are read as they are and as they were at the revision, with every
# module of the listed files renamed <name>_old in the earlier copy. Both tops
# are flattened, matched by signal name and proved by induction. Extra pairs
# "<old signal> <new signal>" tie registers whose name or encoding changed.
# A file given as <file>=<copy> takes the new side from the copy, which is
# how a planted difference is checked to fail. A file given as +<file> is
# read on the new side only (a bound module that states such a signal).
set -uo pipefail

cd "$(dirname "$0")/../.."
root=$(pwd)

if [[ $# -lt 3 ]]; then
  echo "usage: equiv.sh <revision> <top> <file>... [-- <old signal> <new signal>...]"
  exit 2
fi
rev=$1
top=$2
shift 2

files=()
new_files=()
extra_files=()
while [[ $# -gt 0 && $1 != -- ]]; do
  if [[ $1 == +* ]]; then
    extra_files+=("${1#+}")
  else
    files+=("${1%%=*}")
    new_files+=("${1#*=}")
  fi
  shift
done
[[ ${1:-} == -- ]] && shift
pairs=("$@")

work=${EQUIV_DIR:-$root/build/equiv}/$top
rm -rf "$work"
mkdir -p "$work/old"

# -----------------------------------------------------------------------------
# Earlier copy, modules renamed
# -----------------------------------------------------------------------------
changed=()
for file in "${files[@]}"; do
  if ! git show "$rev:$file" >"$work/old/$(basename "$file")" 2>/dev/null; then
    echo "equiv: FAIL, $file not found at $rev"
    exit 1
  fi
  while read -r name; do
    changed+=("$name")
  done < <(sed -n 's/^[[:space:]]*module[[:space:]]\+\([a-z0-9_]\+\).*/\1/p' "$file")
done

old_files=()
for file in "${files[@]}"; do
  old=$work/old/$(basename "$file")
  for name in "${changed[@]}"; do
    sed -i "s/\\b${name}\\b/${name}_old/g" "$old"
  done
  old_files+=("$old")
done

common=(rtl/spb_pkg.sv rtl/spb_core_pkg.sv rtl/spb_core_fifo.sv rtl/spb_ram.sv rtl/spb_ram_1r1w.sv)
keep=()
for file in "${common[@]}"; do
  listed=0
  for other in "${files[@]}"; do
    [[ $other == "$file" ]] && listed=1
  done
  [[ $listed -eq 0 ]] && keep+=("$file")
done

# -----------------------------------------------------------------------------
# Yosys script
# -----------------------------------------------------------------------------
script=$work/equiv.ys
{
  echo "read_slang --top ${top}_old ${keep[*]} ${old_files[*]}"
  echo "prep -flatten -top ${top}_old"
  echo "memory -nomap"
  echo "memory_map"
  echo "rename ${top}_old gold"
  echo "design -stash gold"
  echo "read_slang --top ${top} ${keep[*]} ${new_files[*]} ${extra_files[*]}"
  echo "prep -flatten -top ${top}"
  echo "memory -nomap"
  echo "memory_map"
  echo "rename ${top} gate"
  echo "design -stash gate"
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "async2sync"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  echo "cd equiv"
  i=0
  while [[ $i -lt ${#pairs[@]} ]]; do
    echo "equiv_add ${pairs[$i]}_gold ${pairs[$((i + 1))]}_gate"
    i=$(( i + 2 ))
  done
  echo "cd .."
  echo "equiv_simple -seq 5"
  echo "equiv_induct -seq 5"
  echo "equiv_status -assert"
} >"$script"

if yosys -q -l "$work/equiv.log" -s "$script" >/dev/null 2>&1; then
  echo "equiv: PASS, $top equal to its version at $rev ($(grep -m1 -o 'Found [0-9]* \$equiv cells' "$work/equiv.log"))"
  grep -E "Of those cells [0-9]+ are proven" "$work/equiv.log" | tail -1 | sed 's/^ */equiv: /'
  exit 0
fi
echo "equiv: FAIL, $top differs from its version at $rev or the check did not run, log $work/equiv.log"
grep -E "ERROR|unproven|Unproven" "$work/equiv.log" | head -5
exit 1
