#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
build=${BUILD_DIR:-build}/mutants
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-1}
cpu_limit=${CPU_LIMIT:-1800}
want_id=${1:-}
mkdir -p "$build"
model_csrc=$(ls dv/model/*.c 2>/dev/null || true)

# A bench links the reference model's C when its file list names a file of dv/model/
links_model() { grep -q '^dv/model/' "dv/bench/$1/$1.f"; }

verilate() {
  local bench=$1 dir=$2 csrc=""
  links_model "$bench" && csrc=$model_csrc
  # The optimization levels are those of dv/run_tests.sh. With -O1 on every file and -Os on the
  # slow code, the write lanes twin bench compiled for over half an hour on a loaded machine.
  # shellcheck disable=SC2086
  (cd "$dir" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique -j "$build_jobs" \
    -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" -LDFLAGS "-lcrypto" -Idv/model \
    -f rtl/ime.f -f "dv/bench/$bench/$bench.f" $csrc \
    --top "tb_$bench" -Mdir obj -o "Vtb_$bench")
}

# Copy rtl/ and the benches so that a file edited mid-run cannot mix into a build
snapshot() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir/dv"
  cp -r rtl "$dir/"
  cp -r dv/bench dv/model "$dir/dv/"
  cp -r formal "$dir/"
}

# A mutant that fails to build is only dropped when the same bench builds
# without it. The unmutated build is made once per bench, when first needed.
base_builds() {
  local bench=$1 dir="$build/base_$1"
  (
    flock 9
    if [[ ! -f "$dir/result" ]]; then
      snapshot "$dir"
      if verilate "$bench" "$dir" >"$dir/build.log" 2>&1; then echo ok >"$dir/result"; else echo failed >"$dir/result"; fi
      rm -rf "$dir/obj"
    fi
  ) 9>"$build/base_$bench.lock"
  [[ "$(cat "$dir/result")" == ok ]]
}

# ONE ROW
# The row's build is deleted once it has run, so that the rows together need little disk.
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 bench=$6 test=$7 seed=$8 waiver=$9
  local dir="$build/$id" where status args
  snapshot "$dir"

  # Apply by exact old text, at its line or once elsewhere in the file
  where=$(OLD=$old awk -v at="$line" '$0 == ENVIRON["OLD"] { n++; last = NR; if (NR == at) hit = NR }
    END { if (hit) print hit; else if (n == 1) print last; else print 0 }' "$dir/$file")
  if [[ "$where" == 0 ]]; then
    echo "LINE GONE" >"$dir/result"
    return
  fi
  NEW=$new WHERE=$where perl -i -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{WHERE}' "$dir/$file"
  [[ "$where" != "$line" ]] && echo "moved to line $where" >"$dir/note"

  if ! verilate "$bench" "$dir" >"$dir/build.log" 2>&1; then
    rm -rf "$dir/obj"
    if base_builds "$bench"; then
      echo "NO BUILD" >"$dir/result"
    else
      echo "NOT RUN (bench does not build: $(grep -m 1 -iE 'error|space|killed' "$build/base_$bench/build.log"))" >"$dir/result"
    fi
    return
  fi

  # Plusargs of the test come from its list line
  if ! grep -q "^$test[[:space:]]\+$bench[[:space:]]" dv/tests/*.list; then
    echo "NOT RUN ($test is not a $bench test)" >"$dir/result"
    rm -rf "$dir/obj"
    return
  fi
  args=$(awk -v t="$test" '$1 == t { $1 = $2 = $3 = ""; print; exit }' dv/tests/*.list)
  # The limit is in CPU seconds, so that a loaded machine does not time a run out, with ten
  # times that in wall time. Either one is a time-out (SIGXCPU, SIGKILL or timeout's 124), never
  # a kill.
  # shellcheck disable=SC2086
  (cd "$dir" && ulimit -t "$cpu_limit" && timeout $((10 * cpu_limit)) obj/"Vtb_$bench" +TEST="$test" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 $args) >"$dir/run.log" 2>&1
  status=$?
  rm -rf "$dir/obj"
  if [[ $status -eq 124 || $status -eq 137 || $status -eq 152 ]]; then
    echo TIMEOUT >"$dir/result"
  elif [[ $status -eq 0 ]] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q 'TEST FAILED' "$dir/run.log"; then
    if [[ "$waiver" == proved:* ]]; then
      echo EQUIVALENT >"$dir/result"
    elif [[ "$waiver" != - ]]; then
      echo WAIVED >"$dir/result"
    else
      echo SURVIVED >"$dir/result"
    fi
  else
    echo KILLED >"$dir/result"
  fi
}

# CHANGED ROWS
# With MUTANTS=changed only the rows that may differ from the last full run are run: those whose
# RTL file, bench inputs or table row or test list line changed since the commit that the table's
# header gives. A bench's inputs are rtl/ime.f and rtl/ime_pkg.sv, which every bench builds, its
# file list and the files and include folders it names, and the model's C where it links the
# model. Without a usable commit every row runs. MUTANTS_DRY=1 only prints the selection.
since=""
if [[ "${MUTANTS:-all}" == changed ]]; then
  since=$(sed -n 's/^# Last full run: commit \([0-9a-f]\{7,40\}\).*/\1/p' "$table" | head -n 1)
  if [[ -z "$since" ]] || ! git cat-file -e "$since^{commit}" 2>/dev/null; then
    echo "no commit of a full run in $table that git knows, so every row runs"
    since=""
  fi
  [[ -n "$since" ]] && since_table=$(git show "$since:$table")
fi
bench_inputs() {
  local bench=$1 list="dv/bench/$1/$1.f"
  echo rtl/ime.f rtl/ime_pkg.sv "$list"
  sed -e 's/^+incdir+//' "$list"
  links_model "$bench" && echo dv/model/*.c dv/model/*.h
}
row_changed() {
  local id=$1 file=$2 bench=$3 test=$4
  [[ -z "$since" ]] && return 0
  # shellcheck disable=SC2046
  git diff --quiet "$since" -- "$file" $(bench_inputs "$bench") || return 0
  [[ "$(awk -F'\t' -v id="$id" '$1 == id' <<<"$since_table")" == \
    "$(awk -F'\t' -v id="$id" '$1 == id' "$table")" ]] || return 0
  [[ "$(git grep -h -e "^$test[[:space:]]" "$since" -- 'dv/tests/*.list')" == \
    "$(grep -h -e "^$test[[:space:]]" dv/tests/*.list)" ]] || return 0
  return 1
}

# ROWS
# Rows on the lane and top benches start first, because their builds take longest.
rm -f "$build"/base_*/result
rows=()
skipped=()
while IFS=$'\t' read -r id file line class operator old new bench test seed waiver; do
  [[ "$id" =~ ^m[0-9]+$ ]] || continue
  [[ -n "$want_id" && "$id" != "$want_id" ]] && continue
  if ! row_changed "$id" "$file" "$bench" "$test"; then
    skipped+=("$id")
    continue
  fi
  if [[ -n "${MUTANTS_DRY:-}" ]]; then
    echo "$id  SELECTED ($file, $bench)"
    rows+=("$id")
    continue
  fi
  rows+=("$id")
  rm -f "$build/$id/result" "$build/$id/note"
  (
    run_row "$id" "$file" "$line" "$old" "$new" "$bench" "$test" "$seed" "${waiver:--}"
    times >"$build/$id/times"
  ) &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do wait -n; done
done < <(awk -F'\t' '{ print ($8 ~ /^(write_lanes|read_lanes|top)$/ ? 0 : 1) "\t" $0 }' "$table" |
  sort -s -t$'\t' -k1,1n | cut -f2-)
wait
if [[ ${#rows[@]} -eq 0 && ${#skipped[@]} -eq 0 ]]; then
  echo "no row matches '$want_id'"
  echo "mutants: 0 passed, 1 failed"
  exit 1
fi
if [[ -n "${MUTANTS_DRY:-}" ]]; then
  echo "${#rows[@]} selected, ${#skipped[@]} skipped since ${since:-no full run}"
  exit 0
fi
[[ ${#rows[@]} -gt 0 ]] && mapfile -t rows < <(printf '%s\n' "${rows[@]}" | sort)

# REPORT
killed=0; equivalent=0; survived=0; waived=0; not_run=0; total_cpu=0
for id in "${skipped[@]}"; do echo "$id  SKIPPED, unchanged since the full run of $since"; done
for id in "${rows[@]}"; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "NOT RUN (no result)")
  cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); total += t[1] * 60 + t[2] } printf "%d", total }' \
    "$build/$id/times" 2>/dev/null)
  total_cpu=$((total_cpu + ${cpu:-0}))
  line="$id  $result (${cpu:-?} CPU s)"
  [[ -f "$build/$id/note" ]] && line="$line, $(cat "$build/$id/note")"
  case $result in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED) survived=$((survived + 1)) ;;
    EQUIVALENT | WAIVED)
      if [[ $result == WAIVED ]]; then waived=$((waived + 1)); else equivalent=$((equivalent + 1)); fi
      line="$line: $(awk -F'\t' -v id="$id" '$1 == id { print $11 }' "$table")" ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  echo "$line"
done
echo "cost: mutants $total_cpu CPU s"
echo "$killed killed, $equivalent equivalent, $survived survived, $waived waived, $not_run not run, ${#skipped[@]} skipped"
over=$((waived > 2))
((over)) && echo "more than two waivers"
echo "mutants: $((killed + equivalent + waived)) passed, $((survived + not_run + over)) failed"
[[ $survived -eq 0 && $not_run -eq 0 && $over -eq 0 ]]
