#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
build=${BUILD_DIR:-build}
jobs=${JOBS:-$(nproc)}
xfail_list=dv/tests/known_failures.txt

# CPU seconds that /usr/bin/time wrote for one run, as "user system"
cpu_of() { awk 'END { if (NF == 2) printf "%d", $1 + $2 }' "$1" 2>/dev/null; }

# COVERAGE=1 builds the benches with line and covergroup coverage and gives every run its own file.
# Line coverage is left off in the testbench code and the RTL packages (dv/coverage.vlt), because
# the gate counts RTL module lines only and a counter inside a package function keeps Verilator
# from folding the function at each call.
coverage_flags=""
[[ -n "${COVERAGE:-}" ]] && coverage_flags="--coverage-line --coverage-user dv/coverage.vlt " &&
  mkdir -p "$build/coverage"

# ONE RUN
# Called back from the generated makefile, so every run shares the build's job slots. A run may
# take 1,800 s of CPU time, and ten times that in wall time, so that a loaded machine does not
# fail it.
if [[ "${1:-}" == --run ]]; then
  name=$2 bench=$3 seed=$4 args=${5:-}
  log="$build/logs/${name}_$seed.log"
  command=("$build/cmodel/Vtb_cmodel")
  if [[ "$bench" != cmodel ]]; then
    command=("$build/$bench/Vtb_$bench" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2)
    [[ -n "$coverage_flags" ]] && command+=("+verilator+coverage+file+$build/coverage/${name}_$seed.dat")
  fi
  rm -f "$build/coverage/${name}_$seed.dat"
  start=$SECONDS
  ulimit -t 1800
  # shellcheck disable=SC2086
  /usr/bin/time -f "%U %S" -o "$log.cpu" timeout 18000 "${command[@]}" $args >"$log" 2>&1
  status=$?
  cpu=$(cpu_of "$log.cpu")
  echo "$name $seed $((SECONDS - start)) ${cpu:-0} $bench" >>"$build/logs/run_times.txt"
  result=FAILED
  if [[ $status -eq 0 ]] && { { grep -q '^TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; } ||
    { [[ "$bench" == cmodel ]] && ! grep -q 'FAIL' "$log"; }; }; then
    result=PASSED
  fi
  echo $result >"$log.result"
  exit 0
fi

want_test=${1:-}
want_seed=${2:-}
mkdir -p "$build/logs"

# TEST SELECTION
runs=()
declare -A list_of
while read -r list name bench seeds args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$want_test" && "$name" != "$want_test" ]] && continue
  list_of[$name]=${list##*/}
  seeds=${want_seed:-$seeds}
  for seed in ${seeds//,/ }; do runs+=("$name|$bench|$seed|$args"); done
done < <(awk '{ print FILENAME " " $0 }' dv/tests/*.list 2>/dev/null)
if [[ ${#runs[@]} -eq 0 ]]; then
  echo "no test matches '${want_test}'"
  echo "0 passed, 1 failed"
  exit 1
fi

# RUN ORDER
# Longest first by the times of an earlier run in this folder, if there was one. The top bench
# always leads because its build and its runs are the longest.
declare -A last_time
if [[ -f "$build/logs/run_times.txt" ]]; then
  while read -r name seed seconds _; do last_time["$name|$seed"]=$seconds; done <"$build/logs/run_times.txt"
fi
order=()
for run in "${runs[@]}"; do
  IFS='|' read -r name bench seed args <<<"$run"
  weight=${last_time["$name|$seed"]:--1}
  [[ "$bench" == top ]] && weight=$((weight + 100000))
  order+=("$weight|$run")
done
mapfile -t order < <(printf '%s\n' "${order[@]}" | sort -t'|' -k1,1nr -s | cut -d'|' -f2-)

# GENERATED MAKEFILE
# Builds and runs go through one make so that they share one pool of job slots. Verilation and
# the C++ compile are separate steps, which frees the memory of the verilator process before the
# compile starts. Slow-path code (initial settle, constructors) is compiled without optimisation
# because it runs once.
benches=$(printf '%s\n' "${runs[@]}" | cut -d'|' -f2 | sort -u)
# Only the benches whose file list names a file of dv/model/ link the reference model's C
model_csrc=$(ls dv/model/*.c 2>/dev/null | tr '\n' ' ')
{
  echo "all:"
  for run in "${order[@]}"; do
    IFS='|' read -r name bench seed args <<<"$run"
    target="$build/logs/${name}_$seed.log.result"
    rm -f "$target"
    printf 'all: %s\n%s: %s\n' "$target" "$target" "$build/$bench/Vtb_$bench"
    printf '\t@BUILD_DIR=%s dv/run_tests.sh --run %s %s %s '\''%s'\''\n' "$build" "$name" "$bench" "$seed" \
      "${args//\$/\$\$}"
  done
  for bench in $benches; do
    log="$build/logs/build_$bench.log"
    printf '.PHONY: %s\n%s:\n\t@rm -f $@\n' "$build/$bench/Vtb_$bench" "$build/$bench/Vtb_$bench"
    if [[ "$bench" == cmodel ]]; then
      printf '\t@mkdir -p %s/cmodel\n' "$build"
      printf '\t@cc -O2 -Idv/model -Isw -o $@ dv/model/test/*.c dv/model/*.c -lcrypto >%s 2>&1\n' "$log"
      continue
    fi
    # Wall and CPU seconds of each step go to build_times.txt
    timed="/usr/bin/time -a -o $build/logs/build_times.txt -f '$bench %e %U %S'"
    printf '\t@%s verilator --cc --exe --main --timing --assert %s-Wno-fatal -Wno-lint -Wno-style \\\n' "$timed" "$coverage_flags"
    printf '\t  --x-initial unique --x-assign unique -j %s -LDFLAGS -lcrypto -Idv/model \\\n' "$jobs"
    csrc=""
    grep -q '^dv/model/' "dv/bench/$bench/$bench.f" && csrc=$model_csrc
    printf '\t  -f rtl/ime.f -f dv/bench/%s/%s.f %s \\\n' "$bench" "$bench" "$csrc"
    printf '\t  --top tb_%s -Mdir %s/%s -o Vtb_%s >%s 2>&1\n' "$bench" "$build" "$bench" "$bench" "$log"
    printf '\t@%s $(MAKE) -s -C %s/%s -f Vtb_%s.mk OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1 Vtb_%s >>%s 2>&1\n' \
      "$timed" "$build" "$bench" "$bench" "$bench" "$log"
  done
} >"$build/logs/tests.mk"

# BUILDS AND RUNS
rm -f "$build/logs/build_times.txt"
make -k -j "$jobs" -f "$build/logs/tests.mk" all >"$build/logs/make.log" 2>&1
for bench in $benches; do
  [[ -x "$build/$bench/Vtb_$bench" ]] || echo "BUILD FAILED: $bench (see $build/logs/build_$bench.log)"
done

# SUMMARY (in list order)
pass=0; fail=0; known=0
for run in "${runs[@]}"; do
  IFS='|' read -r name bench seed args <<<"$run"
  log="$build/logs/${name}_$seed.log"
  [[ ! -f "$log.result" && ! -x "$build/$bench/Vtb_$bench" ]] && echo "bench $bench did not build" >"$log"
  if [[ "$(cat "$log.result" 2>/dev/null)" == PASSED ]]; then
    pass=$((pass + 1)); echo "PASS  $name seed=$seed"
    grep -h '^FIGURE' "$log" | sed 's/^/      /'
  elif grep -qx "$name" <(cut -d' ' -f1 "$xfail_list" 2>/dev/null); then
    known=$((known + 1)); echo "KNOWN $name seed=$seed (listed in $xfail_list)"
  else
    fail=$((fail + 1)); echo "FAIL  $name seed=$seed ($log)"; tail -n 5 "$log" 2>/dev/null | sed 's/^/      /'
  fi
done

# COST
# CPU seconds of each bench build and of the runs of each test list
awk '{ cpu[$1] += $3 + $4 } END { for (b in cpu) printf "cost: build %-13s %6d CPU s\n", b, cpu[b] }' \
  "$build/logs/build_times.txt" 2>/dev/null | sort
declare -A list_cpu
for run in "${runs[@]}"; do
  IFS='|' read -r name bench seed args <<<"$run"
  cpu=$(cpu_of "$build/logs/${name}_$seed.log.cpu")
  list_cpu[${list_of[$name]}]=$((${list_cpu[${list_of[$name]}]:-0} + ${cpu:-0}))
done
for list in "${!list_cpu[@]}"; do printf 'cost: runs %-14s %6d CPU s\n' "$list" "${list_cpu[$list]}"; done | sort
echo "known failures: $known"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
