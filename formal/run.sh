#!/usr/bin/env bash
# faults.tsv has one row per fault and five tab-separated fields:
#   name     fault name, unique in its folder
#   file     RTL file, relative to the repository root (rtl/...)
#   old      text replaced, a whole line or a substring found exactly once in the file
#   new      replacement text
#   proof    proof that must fail, as name:task of a .sby file in the same folder (cam:order), or
#            the name alone when that file has no tasks
# Lines starting with # are comments, and the first line must be one saying that the rows are
# deliberate test bugs. Tabs and line breaks cannot occur inside a field. A fault is applied to a
# copy of rtl/, dv/ and formal/ under the build folder and never to the product. A header row
# (file, old and new as its second to fourth fields) is skipped.
#
# A proof passes only when sby reports PASS. FAIL, UNKNOWN, TIMEOUT, ERROR or a missing status is
# a failure. A task in bmc mode is a bounded check of a property whose proof did not close. It is
# reported as BOUNDED with its depth and counted as not proved. A fault is killed only when its
# proof reports FAIL, that is an assertion failure within the depth.
# A folder with an executable faults.sh runs its own faults through it, and its CAUGHT, MISSED and
# NOT SHOWN lines are counted here.
# Variables: BUILD_DIR, FORMAL_JOBS (parallel sby runs, default 2), FORMAL_TIMEOUT (seconds of
# wall time per run, default 900), FORMAL_ONLY (a folder name, to run one folder).
set -u
cd "$(dirname "$0")/.."
root=$PWD
build=${BUILD_DIR:-build}
[[ "$build" = /* ]] || build="$root/$build"
out="$build/formal"
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}
only=${FORMAL_ONLY:-}
mkdir -p "$out"

for tool in sby yosys yosys-abc yosys-smtbmc python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL  missing tool $tool"
    echo "formal: 0 proved, 0 bounded (not proved), 1 failed, 0 faults killed, 0 survived"
    exit 1
  fi
done

# ONE SBY RUN
# Runs in the tree given (the product or a fault's copy), since sby takes [files] relative to the
# folder it runs in. Writes "<status> <cpu seconds> <failing frame>" to the result file.
run_sby() {
  local tree=$1 sby=$2 task=$3 dir=$4 result=$5
  local cpu_file="$dir.cpu"
  rm -rf "$dir" "$result"
  (cd "$tree" &&
    /usr/bin/time -f "%U %S" -o "$cpu_file" timeout "$limit" \
      sby -f -d "$dir" "$sby" $task >"$dir.log" 2>&1)
  local status=ERROR
  if [[ -f "$dir/status" ]]; then
    status=$(awk 'NR == 1 { print $1 }' "$dir/status")
  fi
  # yosys-witness cannot always convert an abc trace of this design (an assertion in its signal
  # map), so sby then says ERROR although the engine found the failure. The engine's own verdict
  # is taken in that case only.
  if [[ "$status" == ERROR ]] && grep -q 'summary: engine_[0-9]* (.*) returned FAIL' "$dir.log" &&
    grep -q 'engine_[0-9]*: Output .* asserted in frame' "$dir.log"; then
    status=FAIL
  fi
  local cpu
  cpu=$(awk 'END { if (NF >= 2) printf "%.1f", $1 + $2; else print "0" }' "$cpu_file" 2>/dev/null)
  local frame
  frame=$(sed -n 's/.*asserted in frame \([0-9]*\).*/\1/p' "$dir.log" | head -n 1)
  echo "${status:-ERROR} ${cpu:-0} ${frame:--}" >"$result"
}

# Throttle background runs to FORMAL_JOBS
wait_slot() {
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
}

# Mode and depth of a task, as "prove" or "bmc <depth>"
mode_of() {
  (cd "$(dirname "$1")" && sby --dumpcfg "$(basename "$1")" ${2/#-/} 2>/dev/null) |
    awk '/^mode / { mode = $2 } /^depth / { depth = $2 }
         END { if (mode == "bmc") print "bmc", (depth == "" ? 20 : depth); else print mode }'
}

tasks_of() {
  local tasks
  tasks=$(cd "$(dirname "$1")" && sby --dumptasks "$(basename "$1")" 2>/dev/null)
  if [[ -z "$tasks" ]]; then echo "-"; else echo "$tasks"; fi
}

# PROOFS
proofs=()
for sby in formal/*/*.sby; do
  [[ -f "$sby" ]] || continue
  folder=$(basename "$(dirname "$sby")")
  [[ -n "$only" && "$folder" != "$only" ]] && continue
  for task in $(tasks_of "$sby"); do
    name="$folder/$(basename "$sby" .sby)"
    [[ "$task" != "-" ]] && name="$name:$task"
    proofs+=("$name|$sby|$task")
  done
done

for proof in "${proofs[@]}"; do
  IFS='|' read -r name sby task <<<"$proof"
  tag=${name//[\/:]/_}
  wait_slot
  run_sby "$root" "$sby" "${task/#-/}" "$out/proof_$tag" "$out/proof_$tag.result" &
done
wait

passed=0
bounded=0
failed=0
for proof in "${proofs[@]}"; do
  IFS='|' read -r name sby task <<<"$proof"
  tag=${name//[\/:]/_}
  read -r status cpu frame <"$out/proof_$tag.result" 2>/dev/null || status=ERROR
  read -r mode depth <<<"$(mode_of "$sby" "$task")"
  if [[ "$status" == PASS && "$mode" == bmc ]]; then
    bounded=$((bounded + 1))
    printf 'BOUNDED   %-28s %8s s CPU  (depth %s, not proved)\n' "$name" "$cpu" "$depth"
  elif [[ "$status" == PASS && "$mode" == prove ]]; then
    passed=$((passed + 1))
    printf 'PASS      %-28s %8s s CPU\n' "$name" "$cpu"
  else
    failed=$((failed + 1))
    printf 'FAIL      %-28s %8s s CPU  (%s, see %s.log)\n' "$name" "${cpu:-0}" "$status" \
      "$out/proof_$tag"
  fi
done

# PLANTED FAULTS
faults=()
for table in formal/*/faults.tsv; do
  [[ -f "$table" ]] || continue
  folder=$(basename "$(dirname "$table")")
  [[ -n "$only" && "$folder" != "$only" ]] && continue
  # A folder with its own faults.sh runs its faults itself, further down
  [[ -x "formal/$folder/faults.sh" ]] && continue
  if ! head -n 1 "$table" | grep -qi '^#.*deliberate'; then
    failed=$((failed + 1))
    echo "FAIL      $table does not begin with its deliberate test bug comment"
    continue
  fi
  while IFS= read -r row; do
    [[ -z "$row" || "$row" == \#* || "$row" == *$'\t'file$'\t'old$'\t'* ]] && continue
    faults+=("$folder"$'\t'"$row")
  done <"$table"
done

# Each fault gets its own copy of rtl/, dv/ and formal/, so the runs are independent
for fault in "${faults[@]}"; do
  IFS=$'\t' read -r folder name file old new proof extra <<<"$fault"
  copy="$out/fault_${folder}_$name"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl formal dv "$copy/"
  if [[ -z "$proof" || -n "${extra:-}" ]] ||
    ! python3 - "$copy/$file" "$old" "$new" >"$copy.apply" 2>&1 <<'EOF'
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
count = text.count(old)
if count != 1:
    sys.exit(f"{path}: old text found {count} times")
open(path, "w").write(text.replace(old, new))
EOF
  then
    echo "ERROR 0" >"$copy.result"
    continue
  fi
  sby_file="formal/$folder/${proof%%:*}.sby"
  task=""
  [[ "$proof" == *:* ]] && task=${proof#*:}
  if [[ ! -f "$copy/$sby_file" ]]; then
    echo "no $sby_file for proof $proof" >>"$copy.apply"
    echo "ERROR 0" >"$copy.result"
    continue
  fi
  wait_slot
  run_sby "$copy" "$sby_file" "$task" "$copy/run" "$copy.result" &
done
wait

killed=0
survived=0
for fault in "${faults[@]}"; do
  IFS=$'\t' read -r folder name file old new proof extra <<<"$fault"
  copy="$out/fault_${folder}_$name"
  read -r status cpu frame <"$copy.result" 2>/dev/null || status=ERROR
  if [[ "$status" == FAIL ]]; then
    killed=$((killed + 1))
    printf 'KILLED    %-28s %8s s CPU  by %s (frame %s)\n' "$folder/$name" "$cpu" "$proof" "$frame"
  else
    survived=$((survived + 1))
    printf 'SURVIVED  %-28s %8s s CPU  (%s from %s, see %s)\n' "$folder/$name" "${cpu:-0}" \
      "$status" "$proof" "$copy"
  fi
done

# Folders whose faults keep one property each and need their own engine settings
for script in formal/*/faults.sh; do
  [[ -x "$script" ]] || continue
  folder=$(basename "$(dirname "$script")")
  [[ -n "$only" && "$folder" != "$only" ]] && continue
  BUILD_DIR=$build/formal/$folder LIMIT=$limit "$script" >"$out/faults_$folder.log" 2>&1
  while read -r name verdict rest; do
    case $verdict in
      CAUGHT)
        killed=$((killed + 1))
        printf 'KILLED    %-28s %s\n' "$folder/$name" "$rest" ;;
      MISSED | NOT)
        survived=$((survived + 1))
        printf 'SURVIVED  %-28s %s %s\n' "$folder/$name" "$verdict" "$rest" ;;
    esac
  done < <(grep -E '^[A-Za-z0-9_]+  (CAUGHT|MISSED|NOT) ' "$out/faults_$folder.log")
  if ! grep -qE '^[0-9]+ caught, 0 missed, 0 not shown or not applied$' "$out/faults_$folder.log"; then
    failed=$((failed + 1))
    echo "FAIL      $script (see $out/faults_$folder.log)"
  fi
done

echo "formal: $passed proved, $bounded bounded (not proved), $failed failed," \
  "$killed faults killed, $survived survived"
[[ $failed -eq 0 && $survived -eq 0 && $((passed + bounded)) -gt 0 ]]
