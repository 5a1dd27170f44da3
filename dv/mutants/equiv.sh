#!/usr/bin/env bash
# Proves a mutant row equivalent to the design with Yosys equivalence passes.
# Usage: dv/mutants/equiv.sh ID TOP [BOXED_MODULE...]   (BUILD_DIR and EQUIV_PARAMS, such as
# "-G NUM_ENTRIES=8", may be set)
set -u
cd "$(dirname "$0")/../.."
id=$1 top=$2
shift 2
dir=${BUILD_DIR:-build}/mutants/equiv_$id
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
export TMPDIR=/tmp

# GOLD AND GATE SOURCES
IFS=$'\t' read -r _ file _ _ _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[[ -n "${file:-}" ]] || { echo "no row $id"; exit 1; }
cp -r rtl "$dir/gold/"
cp -r rtl "$dir/gate/"
OLD=$old NEW=$new perl -0pi -e 's/^\Q$ENV{OLD}\E$/$ENV{NEW}/m or die "line gone\n"' "$dir/gate/$file" || exit 1

# Boxed modules are the same in gold and gate, so they are read as black boxes.
boxes=""
for box in "$@"; do boxes="$boxes --blackboxed-module $box"; done
{
  for side in gold gate; do
    echo "read_slang -DSYNTHESIS --top $top ${EQUIV_PARAMS:-} $boxes $(sed "s|^|$dir/$side/|" rtl/ime.f | tr '\n' ' ')"
    echo "prep -top $top"
    echo "flatten"
    echo "rename $top $side"
    echo "design -stash $side"
  done
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "equiv_make gold gate equiv"
  echo "hierarchy -top equiv"
  echo "equiv_simple -seq 2"
  echo "equiv_induct -seq 2"
  echo "equiv_status -assert"
} >"$dir/equiv.ys"
if yosys -q -l "$dir/equiv.log" "$dir/equiv.ys" >/dev/null 2>&1; then
  echo "$id EQUIVALENT"
else
  echo "$id NOT PROVEN (see $dir/equiv.log)"
  exit 1
fi
