#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
out=$(realpath -m "${BUILD_DIR:-build}")/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"
for tool in sby yosys yosys-abc yosys-smtbmc perl /usr/bin/time; do
  command -v "$tool" >/dev/null && continue
  echo "FAIL      missing tool $tool"
  echo "formal: 0 passed, 1 failed"
  exit 1
done

# ONE SBY RUN
# sby takes [files] relative to the folder it starts in, so it starts in the tree given (the
# product or a fault's copy). The result is "<status> <cpu seconds> <failing frame>".
# The time limit is in CPU seconds of each process, so that a loaded machine does not fail a
# proof, and it also stops solvers that outlive a killed sby. Ten times the limit in wall
# time catches a hang.
run_sby() {
  local tree=$1 sby=$2 task=$3 dir=$4 status=ERROR cpu frame
  rm -rf "$dir"
  (cd "$tree" && ulimit -t "$limit" &&
    /usr/bin/time -f "%U %S" -o "$dir.cpu" timeout $((10 * limit)) sby -f -d "$dir" "$sby" $task) >"$dir.log" 2>&1
  [[ -f "$dir/status" ]] && read -r status _ <"$dir/status"

  # yosys-witness cannot always convert an abc trace of this design, and sby then says ERROR
  # although the engine found the failure. Only in that case the engine's own verdict is taken.
  if [[ $status == ERROR ]] && grep -q 'summary: engine_[0-9]* (.*) returned FAIL' "$dir.log" &&
    grep -q 'asserted in frame' "$dir.log"; then
    status=FAIL
  fi
  cpu=$(awk 'END { if (NF == 2) printf "%.1f", $1 + $2 }' "$dir.cpu" 2>/dev/null)
  frame=$(sed -n 's/.*asserted in frame \([0-9]*\).*/\1/p' "$dir.log" | head -n 1)
  echo "$status ${cpu:-0} ${frame:--}" >"$dir.result"
}

start_run() {
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run_sby "$@" &
}

# Resolved configuration of one task, proof given as folder/file:task
config_of() {
  local file=${1%%:*} task=
  [[ $1 == *:* ]] && task=${1#*:}
  (cd "formal/${file%/*}" && sby --dumpcfg "${file#*/}.sby" $task)
}

# PROOFS
proofs=()
for sby in formal/*/*.sby; do
  name=${sby#formal/}
  name=${name%.sby}
  tasks=$(cd "${sby%/*}" && sby --dumptasks "${sby##*/}")
  if [[ -z $tasks ]]; then proofs+=("$name"); fi
  for task in $tasks; do proofs+=("$name:$task"); done
done
for proof in "${proofs[@]}"; do
  task=
  [[ $proof == *:* ]] && task=${proof#*:}
  start_run "$PWD" "formal/${proof%%:*}.sby" "$task" "$out/proof_${proof//[\/:]/_}"
done

# PLANTED FAULTS
# A row gives its proof, the one property that must fail, the engine and a depth for a bounded
# search, or - for a proof. Only that property is kept, because the induction helpers would fail
# first. The flop mapping and early checks of the CAM proofs serve bitwuzla and are dropped.
faults=()
failed=0
for table in formal/*/faults.tsv; do
  folder=${table#formal/}
  folder=${folder%/*}
  if ! head -n 1 "$table" | grep -qi '^#.*deliberate'; then
    failed=$((failed + 1))
    echo "FAIL      $table does not begin with its deliberate test bug comment"
  fi
  while IFS=$'\t' read -r name file old new proof property engine depth; do
    [[ -z $name || $name == \#* || $name == name ]] && continue
    faults+=("$folder|$name|$proof|$property")
    copy=$out/fault_${folder}_$name
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -r rtl dv formal "$copy/"
    if ! OLD=$old NEW=$new perl -0777 -i -pe '$n = () = /\Q$ENV{OLD}\E/g;
      die "old text found $n times\n" if $n != 1; s/\Q$ENV{OLD}\E/$ENV{NEW}/' "$copy/$file" 2>"$copy/run.log" ||
      ! config_of "$folder/$proof" >"$copy/config.sby" 2>>"$copy/run.log" || ! awk -v property="$property" -v engine="$engine" -v depth="$depth" '
        /^\[/ {
          section = $1
          print
          if (section == "[options]") print (depth == "-" ? "mode prove" : "mode bmc\ndepth " depth)
          if (section == "[engines]") print engine
          next
        }
        section == "[options]" && /^(mode|depth) / { if (/^depth/ && depth == "-") print; next }
        section == "[engines]" || (section == "[script]" && /^(memory_map|opt_clean|chformal)/) { next }
        { print }
        section == "[script]" && /^prep / {
          print "select -assert-min 1 c:*" property
          print "chformal -assert -remove c:* c:*" property " %d"
        }' "$copy/config.sby" >"$copy/formal/$folder/fault.sby"; then
      echo "NOT_APPLIED 0 -" >"$copy/run.result"
      continue
    fi
    start_run "$copy" "formal/$folder/fault.sby" "" "$copy/run"
  done <"$table"
done
wait

# REPORT
proved=0 bounded=0 killed=0 survived=0
for proof in "${proofs[@]}"; do
  dir=$out/proof_${proof//[\/:]/_}
  read -r status cpu _ <"$dir.result" 2>/dev/null || status=ERROR cpu=0
  read -r mode depth < <(config_of "$proof" 2>/dev/null |
    awk '/^mode / { mode = $2 } /^depth / { depth = $2 } END { print mode, (depth == "" ? 20 : depth) }')
  if [[ $status == PASS && $mode == bmc ]]; then
    bounded=$((bounded + 1))
    printf 'BOUNDED   %-30s %8s s CPU  (depth %s, not proved)\n' "$proof" "$cpu" "$depth"
  elif [[ $status == PASS && $mode == prove ]]; then
    proved=$((proved + 1))
    printf 'PASS      %-30s %8s s CPU\n' "$proof" "$cpu"
  else
    failed=$((failed + 1))
    printf 'FAIL      %-30s %8s s CPU  (%s, see %s.log)\n' "$proof" "$cpu" "$status" "$dir"
  fi
done
for fault in "${faults[@]}"; do
  IFS='|' read -r folder name proof property <<<"$fault"
  copy=$out/fault_${folder}_$name
  read -r status cpu frame <"$copy/run.result" 2>/dev/null || status=ERROR cpu=0
  if [[ $status == FAIL ]]; then
    killed=$((killed + 1))
    printf 'KILLED    %-30s %8s s CPU  by %s %s (frame %s)\n' "$folder/$name" "$cpu" "$proof" "$property" "$frame"
  else
    survived=$((survived + 1))
    printf 'SURVIVED  %-30s %8s s CPU  (%s from %s %s, see %s/run.log)\n' "$folder/$name" "$cpu" "$status" "$proof" \
      "$property" "$copy"
  fi
done
echo "proofs: $proved proved, $bounded bounded (not proved), $failed failed; faults: $killed killed, $survived survived"
echo "formal: $((proved + bounded + killed)) passed, $((failed + survived)) failed"
[[ $failed -eq 0 && $survived -eq 0 && $((proved + bounded)) -gt 0 && $killed -gt 0 ]]
