#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
build=$(realpath -m "${BUILD_DIR:-build}")
out=$build/power
jobs=${JOBS:-2}
test=${POWER_TEST:-ku_program}
seed=${POWER_SEED:-1}
idle_cycles=${POWER_IDLE_CYCLES:-200}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
results=$build/pnr/results/asap7/ime_key_unit/base
export TMPDIR=/tmp
mkdir -p "$out"

fail() {
  echo "POWER FAILED: $1"
  exit 1
}

# The routed layout with its extracted parasitics, or with POWER_STAGE=grt the layout after clock
# tree and global route, whose parasitics are estimated from the placement
stage=${POWER_STAGE:-final}
case $stage in
  final) base=6_final ;;
  grt) base=5_1_grt ;;
  *) fail "POWER_STAGE is final or grt" ;;
esac
odb=$results/$base.odb
sdc=$results/$base.sdc
spef=
[[ $stage == final ]] && spef=$results/6_final.spef
for file in "$odb" "$sdc" $spef; do
  [[ -f $file ]] || fail "no $file (run make pnr PNR_UNITS=ime_key_unit first)"
done
netlist=$out/$base.v
echo "read_db $odb; write_verilog $netlist" >"$out/netlist.tcl"
openroad -no_splash -exit "$out/netlist.tcl" >"$out/netlist.log" 2>&1 ||
  fail "no netlist written from $odb (see $out/netlist.log)"
period=$(awk '$1 == "create_clock" { for (i = 1; i < NF; i++) if ($i == "-period") print $(i + 1) }' \
  "$sdc" | head -1)
period=${period%%.*}
[[ -n $period ]] || fail "no clock period in $sdc"

# PORTS OF THE NETLIST
awk '$1 == "module" { inside = ($2 == "ime_key_unit" || index($2, "ime_key_unit(") == 1) }
  inside && /^ *(input|output) / {
    gsub(/;/, ""); width = 1
    if ($2 ~ /^\[/) { split($2, range, /[\[:\]]/); width = range[2] - range[3] + 1; name = $3 }
    else name = $2
    print $1, width, name }
  inside && /^ *endmodule/ { exit }' "$netlist" | sort -k3 >"$out/ports.txt"
grep -q ' i_test_en$' "$out/ports.txt" || fail "no i_test_en port in $netlist"

# CAPTURE
# The key store bench holds a gated key unit and an open twin, and the bound module is placed
# in both. Only the gated instance writes, so that the trace carries its own enables.
awk '{ dir[NR] = $1; width[NR] = $2; name[NR] = $3 }
  END {
    print "module power_capture ("
    for (i = 1; i <= NR; i++)
      printf "    input logic [%d:0] %s%s\n", width[i] - 1, name[i], i < NR ? "," : ""
    print ");"
    print "  integer trace = 0;"
    print "  initial begin"
    print "    string path;"
    print "    string here;"
    print "    bit mine = 1'"'"'b0;"
    print "    here = $sformatf(\"%m\");"
    print "    for (int i = 0; i + 28 <= here.len(); i++)"
    print "      if (here.substr(i, i + 27) == \".u_key_unit.u_power_capture.\") mine = 1'"'"'b1;"
    print "    if (mine && $value$plusargs(\"CAPTURE=%s\", path)) trace = $fopen(path, \"w\");"
    print "  end"
    print "  always @(posedge i_clk) if (trace != 0) $fwrite(trace, \"%h %h\\n\", {"
    sep = "      "
    for (i = 1; i <= NR; i++) if (dir[i] == "input" && name[i] != "i_clk") { printf "%s%s", sep, name[i]; sep = ", " }
    print "}, {"
    sep = "      "
    for (i = 1; i <= NR; i++) if (dir[i] == "output") { printf "%s%s", sep, name[i]; sep = ", " }
    print "});"
    print "  final if (trace != 0) $fclose(trace);"
    print "endmodule"
    print "bind ime_key_unit power_capture u_power_capture (.*);"
  }' "$out/ports.txt" >"$out/capture.sv"

capture=$out/capture
trace=$out/${test}_${seed}.trace
# The bench is built again only when the bound module changes
if cmp -s "$out/capture.sv" "$capture/built.sv"; then
  :
elif ! {
  rm -rf "$capture" &&
    verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" -LDFLAGS -lcrypto -Idv/model \
      -f rtl/ime.f -f dv/bench/key_store/key_store.f "$out/capture.sv" \
      dv/model/*.c --top tb_key_store -Mdir "$capture" -o Vtb_key_store &&
    make -s -j "$jobs" -C "$capture" -f Vtb_key_store.mk OPT_SLOW=-O0 OPT_FAST=-O1 \
      OPT_GLOBAL=-O1 Vtb_key_store &&
    cp "$out/capture.sv" "$capture/built.sv"
} >"$out/capture.build.log" 2>&1; then
  fail "capture bench did not build (see $out/capture.build.log)"
fi
rm -f "$trace"
"$capture/Vtb_key_store" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
  +verilator+rand+reset+2 +CAPTURE="$trace" >"$out/capture.log" 2>&1
grep -q '^TEST PASSED' "$out/capture.log" || fail "$test did not pass on the RTL (see $out/capture.log)"
[[ -s $trace ]] || fail "the gated key unit wrote no trace"
lines=$(wc -l <"$trace")

# REPLAY BENCH
# The recorded inputs are driven one clock period apart at the clock of the SDC, so that the
# activity read from the dump is per second at the unit's own frequency. +TEST_EN holds the
# gates open, and the outputs are still compared, because an open gate must not change them.
awk -v period="$period" '{ dir[NR] = $1; width[NR] = $2; name[NR] = $3 }
  END {
    for (i = 1; i <= NR; i++) {
      if (dir[i] == "input" && name[i] != "i_clk") in_w += width[i]
      if (dir[i] == "output") out_w += width[i]
    }
    print "`timescale 1ps / 1ps"
    print "module power_replay;"
    print "  reg clk = 1'"'"'b0;"
    printf "  reg [%d:0] stimulus;\n", in_w - 1
    printf "  reg [%d:0] expected;\n", out_w - 1
    printf "  wire [%d:0] seen;\n", out_w - 1
    print "  reg test_en_forced = 1'"'"'b0;"
    in_hi = in_w - 1; out_hi = out_w - 1
    for (i = 1; i <= NR; i++) {
      if (name[i] == "i_clk") continue
      if (dir[i] == "input") {
        printf "  wire [%d:0] %s_trace = stimulus[%d:%d];\n", width[i] - 1, name[i], in_hi, in_hi - width[i] + 1
        in_hi -= width[i]
      } else {
        printf "  wire [%d:0] %s = seen[%d:%d];\n", width[i] - 1, name[i], out_hi, out_hi - width[i] + 1
        printf "  wire [%d:0] %s_rtl = expected[%d:%d];\n", width[i] - 1, name[i], out_hi, out_hi - width[i] + 1
        lo[i] = out_hi - width[i] + 1; hi[i] = out_hi
        out_hi -= width[i]
      }
    }
    print "  wire i_test_en = i_test_en_trace | test_en_forced;"
    print "  integer cycle = 0, mismatches = 0, dump_from = -1, dump_to = -1;"
    print "  reg reset_seen = 1'"'"'b0;"
    print ""
    print "  ime_key_unit dut ("
    printf "      .i_clk(clk)"
    for (i = 1; i <= NR; i++) {
      if (name[i] == "i_clk") continue
      if (dir[i] == "input" && name[i] == "i_test_en") printf ",\n      .i_test_en(i_test_en)"
      else if (dir[i] == "input") printf ",\n      .%s(%s_trace)", name[i], name[i]
      else printf ",\n      .%s(seen[%d:%d])", name[i], hi[i], lo[i]
    }
    print "\n  );"
    print ""
    print "  initial begin : replay"
    print "    reg [8*256-1:0] path;"
    print "    reg [8*256-1:0] marks_path;"
    print "    reg [8*256-1:0] dump_path;"
    print "    integer trace, marks;"
    print "    test_en_forced = $test$plusargs(\"TEST_EN\");"
    print "    marks = 0;"
    print "    if ($value$plusargs(\"MARKS=%s\", marks_path)) marks = $fopen(marks_path, \"w\");"
    print "    if ($value$plusargs(\"DUMP=%s\", dump_path)) begin"
    print "      if (!$value$plusargs(\"FROM=%d\", dump_from) || !$value$plusargs(\"TO=%d\", dump_to))"
    print "        $fatal(1, \"+DUMP needs +FROM and +TO\");"
    print "      $dumpfile(dump_path);"
    print "    end"
    print "    if (!$value$plusargs(\"TRACE=%s\", path)) $fatal(1, \"no +TRACE\");"
    print "    trace = $fopen(path, \"r\");"
    print "    if (trace == 0) $fatal(1, \"cannot open the trace\");"
    print "    while ((dump_to < 0 || cycle < dump_to) && $fscanf(trace, \"%h %h\\n\", stimulus, expected) == 2) begin"
    print "      if (cycle == dump_from) $dumpvars(0, dut);"
    printf "      #%d;\n", int(period * 0.4)
    print "      if (reset_seen) begin"
    for (i = 1; i <= NR; i++) {
      if (dir[i] != "output") continue
      printf "        if ((|(%s ^ %s_rtl)) === 1'"'"'b1) begin\n", name[i], name[i]
      print "          mismatches = mismatches + 1;"
      printf "          if (mismatches <= 10) $display(\"MISMATCH cycle %%0d %s\", cycle);\n", name[i]
      print "        end"
    }
    print "      end"
    print "      if (marks != 0) $fwrite(marks, \"%0d %b %b %b %0d %b %b %b %b\\n\", cycle, i_rst_n_trace,"
    print "          i_kd_we_trace, i_cmd_we_trace, i_cmd_op_trace, o_cmd_allowed, o_kd_allowed, o_done_pulse, i_test_en);"
    print "      if (i_rst_n_trace === 1'"'"'b0) reset_seen = 1'"'"'b1;"
    printf "      #%d clk = 1'"'"'b1;\n", int(period * 0.1)
    printf "      #%d clk = 1'"'"'b0;\n", period - int(period * 0.4) - int(period * 0.1)
    print "      cycle = cycle + 1;"
    print "    end"
    print "    if (dump_to >= 0) $dumpflush;"
    print "    $display(\"cycles: %0d mismatches: %0d test_en forced: %0d\", cycle, mismatches, test_en_forced);"
    print "    if (mismatches != 0 || cycle < 100) $display(\"TEST FAILED\");"
    print "    else $display(\"TEST PASSED\");"
    print "    $finish;"
    print "  end"
    print "endmodule"
  }' "$out/ports.txt" >"$out/replay.v"
iverilog -g2012 -o "$out/replay.vvp" -s power_replay "$out/replay.v" "$netlist" "$cells"/*RVT*.v \
  "$cells/empty.v" >"$out/replay.build.log" 2>&1 || fail "replay did not build (see $out/replay.build.log)"

# WINDOWS
# A full replay with the gates on checks the netlist against the RTL and marks the cycles. The
# program window runs from the first taken PROGRAM command to its done pulse. The idle window
# is the middle of the longest stretch after reset with no register write and no command.
vvp -n "$out/replay.vvp" +TRACE="$trace" +MARKS="$out/marks.txt" >"$out/full.log" 2>&1
grep -q '^TEST PASSED' "$out/full.log" || fail "the netlist differs from the RTL (see $out/full.log)"
grep -q "^cycles: $lines " "$out/full.log" || fail "the replay did not cover all $lines cycles"
read -r program_from program_to < <(awk '
  from < 0 && $2 == 1 && $4 == 1 && $5 == 1 && $6 == 1 { from = $1 }
  from >= 0 && $1 > from && $8 == 1 { print from, $1 + 1; exit }
  BEGIN { from = -1 }' "$out/marks.txt")
read -r idle_from idle_to < <(awk -v want="$idle_cycles" '
  { quiet = $2 == 1 && $3 == 0 && $4 == 0 && $7 == 1 && $8 == 0 }
  quiet { if (run == 0) start = $1; run++; if (run > best) { best = run; best_start = start } }
  !quiet { run = 0 }
  END { if (best >= want) { from = best_start + int((best - want) / 2); print from, from + want } }' \
  "$out/marks.txt")
[[ -n ${program_from:-} ]] || fail "no PROGRAM command with its done pulse in $test"
[[ -n ${idle_from:-} ]] || fail "no idle stretch of $idle_cycles cycles in $test"

# DUMPS AND POWER
declare -A from=([idle]=$idle_from [program]=$program_from)
declare -A to=([idle]=$idle_to [program]=$program_to)
for window in idle program; do
  for gates in on open; do
    run=${window}_$gates
    args=(+TRACE="$trace" +DUMP="$out/$run.vcd" +FROM="${from[$window]}" +TO="${to[$window]}")
    [[ $gates == open ]] && args+=(+TEST_EN)
    while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
    vvp -n "$out/replay.vvp" "${args[@]}" >"$out/$run.sim.log" 2>&1 &
  done
done
wait
tt_libs="$libs/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz $libs/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
  $libs/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz $libs/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
  $libs/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz"
status=0
rows=()
for window in idle program; do
  for gates in on open; do
    run=${window}_$gates
    if ! grep -q '^TEST PASSED' "$out/$run.sim.log"; then
      echo "$run: replay failed (see $out/$run.sim.log)"
      status=1
      continue
    fi
    POWER_LIBS=$tt_libs POWER_ODB=$odb POWER_SDC=$sdc POWER_SPEF=$spef \
      POWER_RC=$FLOW_HOME/platforms/asap7/setRC.tcl POWER_VCD=$out/$run.vcd \
      POWER_SCOPE=power_replay/dut POWER_OUT=$out/$run \
      openroad -no_splash -exit pnr/power.tcl >"$out/$run.sta.log" 2>&1
    if ! grep -q '^total_power ' "$out/$run.sta.log"; then
      echo "$run: OpenSTA failed (see $out/$run.sta.log)"
      status=1
      continue
    fi
    read -r power annotated unannotated < <(awk '$1 == "total_power" { power = $2 }
      $1 == "vcd" { vcd = $2 } $1 == "unannotated" { left = $2 }
      END { print power, vcd, left }' "$out/$run.sta.log")
    # A pin without activity from the dump would get a default, so none may be left
    if [[ ${unannotated:-x} != 0 ]]; then
      echo "$run: ${unannotated:-unknown} pins without activity (see $out/$run.unannotated.rpt)"
      status=1
    fi
    rows+=("$window $gates ${from[$window]} ${to[$window]} $power $annotated ${unannotated:-?}")
  done
done

# SUMMARY
echo "layout $base, $test seed $seed, $lines cycles replayed with no mismatch"
printf '%-21s %-17s %-24s %8s %6s %6s\n' gate cell "clock in" buffers flops other
awk '$1 == "clock_gate" { printf "%-21s %-17s %-24s %8s %6s %6s\n", $2, $3, $4, $5, $6, $7 }' \
  "$out/idle_on.sta.log"
if ! awk '$1 == "clock_gate" && $5 > 0 && $6 > 0 { gates++ } END { exit gates < 2 }' \
  "$out/idle_on.sta.log"; then
  echo "the clock tree does not run through both gates"
  status=1
fi
printf '%-8s %-5s %-9s %9s %10s %12s\n' window gates cycles "power uW" "pins, vcd" unannotated
for row in "${rows[@]}"; do
  read -r window gates first last power annotated unannotated <<<"$row"
  printf '%-8s %-5s %-9s %9.1f %10s %12s\n' "$window" "$gates" "$first-$last" \
    "$(awk -v watts="$power" 'BEGIN { print watts * 1e6 }')" "$annotated" "$unannotated"
done
if [[ $status -ne 0 || ${#rows[@]} -ne 4 ]]; then
  echo "POWER FAILED"
  exit 1
fi
echo "POWER PASSED"
