#!/usr/bin/env bash
# Runs each planted fault of faults.tsv on a copy of the sources and expects its property to fail.
# Usage: formal/regulator/faults.sh [FAULT]   (BUILD_DIR, LIMIT in seconds and DEPTH may be set)
set -u
cd "$(dirname "$0")/../.."
table=formal/regulator/faults.tsv
work=${BUILD_DIR:-build}/formal_faults
limit=${LIMIT:-900}
depth=${DEPTH:-24}
want=${1:-}
mkdir -p "$work"

# The sby task that holds each property
task_of() {
  case $1 in
    p_grant_token | p_bucket_depth | p_window_cap) echo bucket ;;
    p_credit_range | p_read_wait | p_write_wait) echo arbiter ;;
    *) echo quota ;;
  esac
}

caught=0
missed=0
broken=0
while IFS=$'\t' read -r name file old new property; do
  [[ -z "$name" || "$name" == \#* || "$name" == fault ]] && continue
  [[ -n "$want" && "$name" != "$want" ]] && continue
  dir=$work/$name
  rm -rf "$dir"
  mkdir -p "$dir/dv/bench" "$dir/formal/regulator"
  cp -r rtl "$dir/"
  cp -r dv/bench/regulator "$dir/dv/bench/"
  cp formal/regulator/harness.sv formal/regulator/regulator.sby "$dir/formal/regulator/"

  # Apply by exact old text, which must occur once
  count=$(grep -cxF -- "$old" "$dir/$file")
  if [[ "$count" != 1 ]]; then
    echo "$name  NOT APPLIED ($count lines match)"
    broken=$((broken + 1))
    continue
  fi
  OLD=$old NEW=$new perl -i -pe '$_ = "$ENV{NEW}\n" if $_ eq "$ENV{OLD}\n"' "$dir/$file"

  # Only the row's property stays, since the induction helpers would fail
  # first. The bucket and arbiter faults go to abc pdr, which finds a
  # counterexample of any length. The quota faults go to a bounded search of
  # DEPTH cycles, because abc pdr is slow on the quota products.
  task=$(task_of "$property")
  if [[ $task == quota ]]; then
    sed -i -e "s/^mode prove\$/mode bmc/" -e "s/^quota: depth 4\$/quota: depth $depth/" \
      "$dir/formal/regulator/regulator.sby"
  else
    sed -i "s/^bucket: smtbmc yices\$/bucket: abc pdr/" "$dir/formal/regulator/regulator.sby"
  fi
  sed -i "s/^prep -top regulator_formal\$/&\nchformal -assert -remove t:\$check c:*.$property %d/" \
    "$dir/formal/regulator/regulator.sby"
  start=$SECONDS
  (cd "$dir" && timeout "$limit" sby -f formal/regulator/regulator.sby "$task") >"$dir/sby.log" 2>&1
  status=$?
  took=$((SECONDS - start))
  failed=$(grep -o "failed assertion [^ ]*" "$dir/sby.log" | sed 's/.*[.]//' | sort -u | tr '\n' ' ')
  if grep -q "DONE (FAIL" "$dir/sby.log" && [[ " $failed" == *" $property "* ]]; then
    echo "$name  CAUGHT by $property in ${took} s"
    caught=$((caught + 1))
  elif grep -q "DONE (PASS" "$dir/sby.log"; then
    echo "$name  MISSED: the $task task still passes"
    missed=$((missed + 1))
  else
    echo "$name  NOT SHOWN (status $status after ${took} s, failed: ${failed:-none}, see $dir/sby.log)"
    broken=$((broken + 1))
  fi
done <"$table"
echo "$caught caught, $missed missed, $broken not shown or not applied"
[[ $missed -eq 0 && $broken -eq 0 && $caught -gt 0 ]]
