#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
build=$(realpath -m "${BUILD_DIR:-build}")
out=$build/gls
jobs=${JOBS:-2}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
export TMPDIR=/tmp
mkdir -p "$out"
status=0

# The routed netlist of make pnr, or else the netlist of make synth
netlist() {
  local file
  for file in "$build/pnr/results/asap7/$1/base/6_final.v" "$build/synth/$1/netlist.v"; do
    if [[ -f $file ]]; then
      echo "$1: gates from ${file#"$build"/}" >&2
      echo "$file"
      return 0
    fi
  done
  echo "GLS FAILED: no netlist of $1 (run make pnr or make synth first)" >&2
  return 1
}

# Plain Verilog of one RTL unit for Icarus, the reference run beside the gates
rtl_model() {
  yosys -q -l "$out/$1_rtl.log" -p "read_slang --top $1 $(tr '\n' ' ' <rtl/ime.f); \
    hierarchy -top $1; proc; flatten; chformal -remove; bwmuxmap; opt_clean; \
    write_verilog -noattr $out/$1_rtl.v"
}

# Tests and seeds of one bench from the test lists, or only the first seed of each
list_runs() {
  awk -v bench="$1" -v prefix="$2" -v first="$3" '$2 == bench && index($1, prefix) == 1 {
    n = split($3, seeds, ","); if (first) n = 1; for (i = 1; i <= n; i++) print $1, seeds[i] }' \
    dv/tests/*.list
}

result() {
  if grep -q '^TEST PASSED' "$1" && ! grep -q 'TEST FAILED\|MISMATCH' "$1"; then
    echo PASS
  else
    echo FAIL
  fi
}

declare -a rows

# REGULATOR
# The unit bench runs closed-loop on the gates, with the known-value check beside it. The RTL
# run on the same seed must print the same lines. Only the first seed of each test is run,
# because a gate-level run takes minutes.
if gates=$(netlist ime_regulator) && rtl_model ime_regulator; then
  for model in rtl gates; do
    if [[ $model == rtl ]]; then design=$out/ime_regulator_rtl.v; else design="$gates"; fi
    iverilog -g2012 -DIME_GLS -o "$out/regulator_$model.vvp" -s tb_regulator -s gls_regulator \
      rtl/ime_pkg.sv "$design" dv/bench/regulator/tb_regulator.sv \
      dv/bench/regulator/gls_regulator.sv "$cells"/*RVT*.v "$cells/empty.v" \
      >"$out/regulator_$model.build.log" 2>&1 || {
      echo "GLS FAILED: regulator $model did not build (see $out/regulator_$model.build.log)"
      status=1
    }
  done
  while read -r name seed; do
    for model in rtl gates; do
      log=$out/${name}_${seed}_$model.log
      while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
      timeout 3600 vvp -n "$out/regulator_$model.vvp" +TEST="$name" +SEED="$seed" \
        >"$log" 2>&1 &
    done
  done < <(list_runs regulator reg_ 1)
  wait
  while read -r name seed; do
    rtl=$(result "$out/${name}_${seed}_rtl.log")
    gate=$(result "$out/${name}_${seed}_gates.log")
    same=same
    if ! diff -q <(grep -v '\$finish' "$out/${name}_${seed}_rtl.log") \
      <(grep -v '\$finish' "$out/${name}_${seed}_gates.log") >/dev/null; then
      same=DIFFERENT
    fi
    rows+=("ime_regulator $name $seed $rtl $gate $same")
  done < <(list_runs regulator reg_ 1)
else
  status=1
fi

# KEY UNIT
# The key store bench runs on the RTL in Verilator and records the key unit ports every cycle.
# The gates replay the inputs and must give the recorded outputs.
if gates=$(netlist ime_key_unit) && rtl_model ime_key_unit; then
  capture=$out/ku_capture
  if ! {
    verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" -LDFLAGS -lcrypto -Idv/model \
      -f rtl/ime.f -f dv/bench/key_store/key_store.f dv/bench/key_store/gls_ku_capture.sv \
      dv/model/*.c --top gls_ku_capture -Mdir "$capture" -o Vgls_ku_capture &&
      make -s -j "$jobs" -C "$capture" -f Vgls_ku_capture.mk OPT_SLOW=-O0 OPT_FAST=-O1 \
        OPT_GLOBAL=-O1 Vgls_ku_capture
  } >"$out/ku_capture.build.log" 2>&1; then
    echo "GLS FAILED: key unit capture did not build (see $out/ku_capture.build.log)"
    status=1
  fi
  for model in rtl gates; do
    if [[ $model == rtl ]]; then design=$out/ime_key_unit_rtl.v; else design="$gates"; fi
    iverilog -g2012 -o "$out/key_unit_$model.vvp" -s gls_ku_replay \
      dv/bench/key_store/gls_ku_replay.sv "$design" "$cells"/*RVT*.v "$cells/empty.v" \
      >"$out/key_unit_$model.build.log" 2>&1 || {
      echo "GLS FAILED: key unit $model did not build (see $out/key_unit_$model.build.log)"
      status=1
    }
  done
  while read -r name seed; do
    trace=$out/${name}_${seed}.trace
    "$capture/Vgls_ku_capture" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +TRACE="$trace" >"$out/${name}_${seed}_capture.log" 2>&1
    bench=$(result "$out/${name}_${seed}_capture.log")
    for model in rtl gates; do
      vvp -n "$out/key_unit_$model.vvp" +TRACE="$trace" >"$out/${name}_${seed}_$model.log" 2>&1
    done
    rtl=$(result "$out/${name}_${seed}_rtl.log")
    gate=$(result "$out/${name}_${seed}_gates.log")
    [[ $bench == PASS ]] || rtl="FAIL(bench)"
    rows+=("ime_key_unit $name $seed $rtl $gate $(grep -o 'mismatches: [0-9]*' \
      "$out/${name}_${seed}_gates.log" || echo 'no summary')")
  done < <(list_runs key_store ku_ 0)
else
  status=1
fi

# SUMMARY
printf '%-14s %-20s %4s %-12s %-6s %s\n' unit test seed rtl gates "against rtl"
for row in "${rows[@]}"; do
  read -r unit name seed rtl gate rest <<<"$row"
  printf '%-14s %-20s %4s %-12s %-6s %s\n' "$unit" "$name" "$seed" "$rtl" "$gate" "$rest"
  [[ $rtl == PASS && $gate == PASS && $rest != DIFFERENT && $rest != "no summary" ]] || status=1
done
if [[ ${#rows[@]} -eq 0 || $status -ne 0 ]]; then
  echo "GLS FAILED"
  exit 1
fi
echo "GLS PASSED"
