#!/usr/bin/env bash
# Proves a mutant row equivalent to the design with eqy.
# Usage: dv/mutants/equiv.sh ID TOP [BOXED_MODULE...]   (BUILD_DIR, EQUIV_PARAMS such as
# "-G NUM_ENTRIES=8", EQUIV_DEPTH, EQUIV_JOBS, EQUIV_FLATTEN=1 and EQUIV_ENGINE such as
# "abc pdr" and EQUIV_SAME=1 may be set)
set -u
cd "$(dirname "$0")/../.."
id=$1 top=$2
shift 2
dir=$(realpath -m "${BUILD_DIR:-build}/mutants/equiv_$id")
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
export TMPDIR=/tmp

# GOLD AND GATE SOURCES
IFS=$'\t' read -r _ file _ _ _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[[ -n "${file:-}" ]] || { echo "no row $id"; exit 1; }
cp -r rtl "$dir/gold/"
cp -r rtl "$dir/gate/"
OLD=$old NEW=$new perl -0pi -e 's/^\Q$ENV{OLD}\E$/$ENV{NEW}/m or die "line gone\n"' "$dir/gate/$file" || exit 1

# Boxed modules are the same on both sides, so they are read as black boxes.
boxes=""
for box in "$@"; do boxes="$boxes --blackboxed-module $box"; done
{
  for side in gold gate; do
    echo "[$side]"
    echo "read_slang -DSYNTHESIS --top $top ${EQUIV_PARAMS:-} $boxes $(sed "s|^|$dir/$side/|" rtl/ime.f | tr '\n' ' ')"
    echo "prep -top $top"
    # Flops and latches are cut into single bits, so that opt_clean can drop the dead bits of
    # a wide register. The purge drops the names of dead nets, which eqy would match and check.
    if [[ "${EQUIV_FLATTEN:-0}" == 1 ]]; then
      echo "flatten"
      echo 'simplemap t:$*dff* t:$*dlatch* t:$ff'
      echo "opt_clean -purge"
    fi
    echo
  done
  # The sat strategy of this eqy never fails a partition that holds a flop, because its undefined
  # initial values contradict its defined formal values. An SBY engine has no such gap.
  if [[ -n "${EQUIV_ENGINE:-}" ]]; then
    echo "[strategy sby]"
    echo "use sby"
    echo "engine $EQUIV_ENGINE"
  else
    echo "[strategy sat]"
    echo "use sat"
  fi
  echo "depth ${EQUIV_DEPTH:-5}"
} >"$dir/equiv.eqy"

# IDENTICAL NETLISTS
# With EQUIV_SAME=1 both sides are flattened and cleaned as above and written out, and the row is
# equivalent when the two netlists are the same text but for source attributes. Each side is read
# from inside its own folder, so that the names Yosys derives from source paths agree.
if [[ "${EQUIV_SAME:-0}" == 1 ]]; then
  for side in gold gate; do
    (cd "$dir/$side" && yosys -q -p "read_slang -DSYNTHESIS --top $top ${EQUIV_PARAMS:-} $boxes $(tr '\n' ' ' <rtl/ime.f)
      prep -top $top; flatten; simplemap t:\$*dff* t:\$*dlatch* t:\$ff; opt_clean -purge
      write_rtlil netlist.il" >yosys.log 2>&1) || { echo "$id NOT PROVEN (yosys failed on $side, see $dir/$side/yosys.log)"; exit 1; }
    grep -v 'attribute .src ' "$dir/$side/netlist.il" >"$dir/$side.il"
  done
  if [[ $(grep -c '^ *cell ' "$dir/gold.il") -gt 0 ]] && cmp -s "$dir/gold.il" "$dir/gate.il"; then
    echo "$id EQUIVALENT (identical netlists of $top, $(grep -c '^ *cell ' "$dir/gold.il") cells)"
    exit 0
  fi
  echo "$id NOT PROVEN (the netlists differ, see diff $dir/gold.il $dir/gate.il)"
  exit 1
fi

# Every partition must be proved. A failed, unknown or unfinished partition is no pass.
start=$SECONDS
(cd "$dir" && eqy -f -j "${EQUIV_JOBS:-2}" -d run equiv.eqy >eqy.log 2>&1)
status=$?
took=$((SECONDS - start))
total=$(wc -l <"$dir/run/summary_targets.list" 2>/dev/null || echo 0)
passed=$(cd "$dir/run" 2>/dev/null && cat $(cat summary_targets.list) 2>/dev/null | grep -c '^PASS')
if [[ $status -eq 0 && $total -gt 0 && $passed -eq $total ]] &&
  grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
  echo "$id EQUIVALENT ($passed of $total partitions, ${took} s)"
else
  echo "$id NOT PROVEN ($passed of $total partitions, status $status after ${took} s, see $dir/eqy.log)"
  exit 1
fi
