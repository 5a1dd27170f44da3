#!/usr/bin/env bash
# Runs each planted fault of faults.tsv on a copy of the sources and expects its property to fail.
# Usage: formal/cam/faults.sh [FAULT]   (BUILD_DIR and LIMIT in seconds may be set)
set -u
cd "$(dirname "$0")/../.."
table=formal/cam/faults.tsv
work=${BUILD_DIR:-build}/formal_faults
limit=${LIMIT:-900}
want=${1:-}
mkdir -p "$work"

# Property label and search depth of each task
label_of() {
  case $1 in
    grant) echo grant_admitted ;;
    drop) echo drop_failed ;;
    order) echo line_order ;;
    held) echo place_held ;;
    bound) echo wait_bound ;;
  esac
}

depth_of() {
  case $1 in
    order | held) echo 8 ;;
    *) echo 10 ;;
  esac
}

caught=0
missed=0
broken=0
while IFS=$'\t' read -r name file old new proof; do
  [[ -z "$name" || "$name" == \#* || "$file" == file ]] && continue
  [[ -n "$want" && "$name" != "$want" ]] && continue
  task=${proof#cam:}
  label=$(label_of "$task")
  if [[ -z "$label" ]]; then
    echo "$name  NOT APPLIED (unknown proof $proof)"
    broken=$((broken + 1))
    continue
  fi
  dir=$work/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl formal dv "$dir/"

  # Apply by exact old text, which must occur once
  if ! python3 - "$dir/$file" "$old" "$new" >"$dir.apply" 2>&1 <<'EOF'; then
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
count = text.count(old)
if count != 1:
    sys.exit(f"{path}: old text found {count} times")
open(path, "w").write(text.replace(old, new))
EOF
    echo "$name  NOT APPLIED ($(cat "$dir.apply"))"
    broken=$((broken + 1))
    continue
  fi

  # The induction helpers would fail first and a depth-1 base case is too short, so the fault
  # runs as a bounded search with only its property kept.
  (cd formal/cam && sby --dumpcfg cam.sby "$task") |
    awk -v depth="$(depth_of "$task")" -v label="$label" '
      /^\[/ { section = $1; print; next }
      section == "[options]" && /^mode / { print "mode bmc"; next }
      section == "[options]" && /^depth / { print "depth " depth; next }
      section == "[engines]" && NF { print "abc bmc3"; next }
      section == "[script]" && /^(memory_map|opt_clean|chformal)/ { next }
      { print }
      section == "[script]" && /^prep / { print "chformal -assert -remove c:* c:*" label " %d" }
    ' >"$dir/formal/cam/fault.sby"
  start=$SECONDS
  (cd "$dir" && timeout "$limit" sby -f -d run formal/cam/fault.sby) >"$dir/sby.log" 2>&1
  status=$?
  took=$((SECONDS - start))
  frame=$(sed -n 's/.*asserted in frame \([0-9]*\).*/\1/p' "$dir/sby.log" | head -n 1)
  if grep -q 'summary: engine_0 (abc bmc3) returned FAIL' "$dir/sby.log"; then
    echo "$name  CAUGHT by $label at frame ${frame:-?} in ${took} s"
    caught=$((caught + 1))
  elif grep -q "DONE (PASS" "$dir/sby.log"; then
    echo "$name  MISSED: $label holds to depth $(depth_of "$task")"
    missed=$((missed + 1))
  else
    echo "$name  NOT SHOWN (status $status after ${took} s, see $dir/sby.log)"
    broken=$((broken + 1))
  fi
done <"$table"
echo "$caught caught, $missed missed, $broken not shown or not applied"
[[ $missed -eq 0 && $broken -eq 0 && $caught -gt 0 ]]
