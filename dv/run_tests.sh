#!/usr/bin/env bash
# Builds the benches that the test lists name and runs their tests.
# Usage: dv/run_tests.sh [TEST [SEED]]   (BUILD_DIR, JOBS and XFAIL_LIST may be set)
set -u
cd "$(dirname "$0")/.."
build=${BUILD_DIR:-build}
jobs=${JOBS:-$(nproc)}
xfail_list=${XFAIL_LIST:-dv/tests/known_failures.txt}
want_test=${1:-}
want_seed=${2:-}
mkdir -p "$build/logs"

# TEST SELECTION
runs=()
while read -r name bench seeds args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$want_test" && "$name" != "$want_test" ]] && continue
  if [[ -n "$want_seed" ]]; then seeds=$want_seed; fi
  for seed in ${seeds//,/ }; do runs+=("$name|$bench|$seed|$args"); done
done < <(cat dv/tests/*.list 2>/dev/null)
if [[ ${#runs[@]} -eq 0 ]]; then
  echo "no test matches '${want_test}'"
  echo "0 passed, 1 failed"
  exit 1
fi

# BENCH BUILDS (in parallel, the top bench dominates)
benches=$(printf '%s\n' "${runs[@]}" | cut -d'|' -f2 | sort -u)
csrc=$(ls dv/model/*.c 2>/dev/null || true)
build_bench() {
  local bench=$1 log="$build/logs/build_$1.log"
  if [[ "$bench" == cmodel ]]; then
    mkdir -p "$build/cmodel"
    cc -O2 -Idv/model -o "$build/cmodel/Vtb_cmodel" dv/model/test/*.c dv/model/*.c -lcrypto >"$log" 2>&1
    return
  fi
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique -j "$jobs" \
    -CFLAGS "-O1" -LDFLAGS "-lcrypto" -Idv/model \
    -f rtl/ime.f -f "dv/bench/$bench/$bench.f" $csrc \
    --top "tb_$bench" -Mdir "$build/$bench" -o "Vtb_$bench" >"$log" 2>&1
}
declare -A build_pid
for bench in $benches; do
  build_bench "$bench" &
  build_pid[$bench]=$!
done
failed_builds=""
for bench in $benches; do
  if ! wait "${build_pid[$bench]}"; then
    echo "BUILD FAILED: $bench (see $build/logs/build_$bench.log)"
    failed_builds="$failed_builds $bench"
  fi
done

# RUNS (in parallel, reported in list order)
run_one() {
  local name=$1 bench=$2 seed=$3 args=$4 log="$build/logs/${1}_$3.log" status
  if [[ " $failed_builds " == *" $bench "* ]]; then
    echo "bench $bench did not build" >"$log"
    echo FAILED >"$log.result"
    return
  fi
  if [[ "$bench" == cmodel ]]; then
    # shellcheck disable=SC2086
    timeout 1800 "$build/cmodel/Vtb_cmodel" $args >"$log" 2>&1
  else
    # shellcheck disable=SC2086
    timeout 1800 "$build/$bench/Vtb_$bench" +TEST="$name" +SEED="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 $args >"$log" 2>&1
  fi
  status=$?
  if [[ $status -eq 0 ]] && grep -q '^TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    echo PASSED >"$log.result"
  elif [[ "$bench" == cmodel && $status -eq 0 ]] && ! grep -q 'FAIL' "$log"; then
    echo PASSED >"$log.result"
  else
    echo FAILED >"$log.result"
  fi
}
running=0
for run in "${runs[@]}"; do
  IFS='|' read -r name bench seed args <<<"$run"
  rm -f "$build/logs/${name}_$seed.log.result"
  run_one "$name" "$bench" "$seed" "$args" &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then wait -n; running=$((running - 1)); fi
done
wait

pass=0; fail=0; known=0
for run in "${runs[@]}"; do
  IFS='|' read -r name bench seed args <<<"$run"
  log="$build/logs/${name}_$seed.log"
  if [[ "$(cat "$log.result" 2>/dev/null)" == PASSED ]]; then
    pass=$((pass + 1)); echo "PASS  $name seed=$seed"
    grep -h '^FIGURE' "$log" | sed 's/^/      /'
  elif grep -qx "$name" <(cut -d' ' -f1 "$xfail_list" 2>/dev/null); then
    known=$((known + 1)); echo "KNOWN $name seed=$seed (listed in $xfail_list)"
  else
    fail=$((fail + 1)); echo "FAIL  $name seed=$seed ($log)"; tail -n 5 "$log" | sed 's/^/      /'
  fi
done
echo "known failures: $known"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
