#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
build=$(realpath -m "${BUILD_DIR:-build}")
out=$build/gls
jobs=${JOBS:-2}
parts=${GLS_PARTS:-regulator key_unit top}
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

declare -a rows=()
declare -A replay

# GENERATED CAPTURE AND REPLAY
# A Verilator run of the RTL records the ports of a unit in every cycle, and Icarus replays them
# on the unit from X.

# Payload outputs and the condition that makes them valid. Every other output is a control output
# and must be known from the first reset edge on.
declare -A payload=(
  [ime_regulator]="o_rd_adm_line=o_rd_adm_valid o_wr_adm_line=o_wr_adm_valid
    o_wr_adm_data=o_wr_adm_valid o_wr_adm_mask=o_wr_adm_valid"
  [ime_csr]="o_prdata=i_psel&i_penable&~i_pwrite o_kd_idx=o_kd_we o_kd_wdata=o_kd_we
    o_cmd_op=o_cmd_we o_cmd_xts256=o_cmd_we o_cmd_integrity=o_cmd_we o_cmd_kid=o_cmd_we"
  [ime_ds_port]="o_m_awid=o_m_awvalid o_m_awaddr=o_m_awvalid o_m_awlen=o_m_awvalid
    o_m_awsize=o_m_awvalid o_m_awburst=o_m_awvalid o_m_wdata=o_m_wvalid o_m_wstrb=o_m_wvalid
    o_m_wlast=o_m_wvalid o_m_wuser=o_m_wvalid o_m_arid=o_m_arvalid o_m_araddr=o_m_arvalid
    o_m_arlen=o_m_arvalid o_m_arsize=o_m_arvalid o_m_arburst=o_m_arvalid o_r_id=o_r_valid o_r_data=o_r_valid
    o_r_mac=o_r_valid o_r_err=o_r_valid o_b_id=o_b_valid o_b_err=o_b_valid o_err=o_err_valid"
  [ime_key_unit]="o_sw_kid=o_sw_req o_sw_valid=o_sw_req o_sw_xts256=o_sw_req
    o_sw_integrity=o_sw_req o_sw_k1=o_sw_req o_sw_k2=o_sw_req o_sw_k1d=o_sw_req o_sw_mac=o_sw_req"
  [ime_rekey]="o_req_line=o_req_valid o_hole_line=o_hole_valid"
)

# Port list of a unit netlist, one "direction width name" a line
netlist_ports() {
  awk -v unit="$1" '$1 == "module" { inside = ($2 == unit || index($2, unit "(") == 1) }
    inside && /^ *(input|output) / {
      gsub(/;/, ""); width = 1
      if ($2 ~ /^\[/) { split($2, range, /[\[:\]]/); width = range[2] - range[3] + 1; name = $3 }
      else name = $2
      print $1, width, name }
    inside && /^ *endmodule/ { exit }' "$2" | sort -k3
}

# Verilator module bound into a unit, writing its ports every cycle under +CAPTURE. With
# +CAPTURE_SCOPE only the instance of that path opens the file, and each instance that opens it
# says so in the transcript.
capture_module() {
  local unit=$1 ports=$2
  awk -v unit="$unit" '{ dir[NR] = $1; width[NR] = $2; name[NR] = $3 }
    END {
      print "module gls_capture_" unit " ("
      for (i = 1; i <= NR; i++)
        printf "    input logic [%d:0] %s%s\n", width[i] - 1, name[i], i < NR ? "," : ""
      print ");"
      print "  integer trace = 0;"
      print "  string path;"
      print "  string scope;"
      print "  initial begin"
      print "    if ($value$plusargs(\"CAPTURE=%s\", path) && (!$value$plusargs(\"CAPTURE_SCOPE=%s\", scope)"
      print "        || $sformatf(\"%m\") == {scope, \".u_gls_capture\"})) begin"
      print "      trace = $fopen({path, \"." unit "\"}, \"w\");"
      print "      $display(\"GLS CAPTURE %m %s." unit "\", path);"
      print "    end"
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
      print "bind " unit " gls_capture_" unit " u_gls_capture (.*);"
    }' "$ports"
}

# Instances that opened one trace, from the transcript of the capture run
opened() {
  awk -v file="$2" '$1 == "GLS" && $2 == "CAPTURE" && $4 == file' "$1" | wc -l
}

# Icarus module beside the gate replay that counts the cycles after the first reset edge in which
# a flop behind a clock gate is X, per gate. Reset opens every gate, so none may be X after it.
# Buffers of a routed clock tree between a gate and its flops are followed.
gated_module() {
  awk '
    NF == 3 && $3 == "(" { cell = $1; inst = $2; clk = q = gclk = a = y = ""; next }
    /^ *\.(CLK|Q|GCLK|A|Y)\(/ {
      port = $0; sub(/^ *\./, "", port); sub(/\(.*/, "", port)
      net = $0; sub(/^ *\.[A-Z]+\(/, "", net); sub(/\),?$/, "", net)
      if (port == "CLK") clk = net; else if (port == "Q") q = net
      else if (port == "GCLK") gclk = net; else if (port == "A") a = net; else y = net
    }
    /^ *\);/ {
      if (cell ~ /^ICG/) { name = inst; sub(/^\\/, "", name); sub(/\.u_icg$/, "", name)
        gsub(/[^A-Za-z0-9_]/, "_", name); gate[gclk] = name; order[++gates] = gclk }
      else if (cell ~ /^BUF/ && a != "" && y != "") driver[y] = a
      else if (clk != "" && q != "") { flop_clk[++flops] = clk; flop_q[flops] = q }
      cell = ""
    }
    END {
      for (i = 1; i <= flops; i++)
        for (step = 0; step < 64 && !(flop_clk[i] in gate) && (flop_clk[i] in driver); step++)
          flop_clk[i] = driver[flop_clk[i]]
      print "module gls_gated_flops;"
      for (g = 1; g <= gates; g++) {
        bank = gate[order[g]]; n = 0; list = ""
        for (i = 1; i <= flops; i++) if (flop_clk[i] == order[g]) {
          list = list (n ? ",\n      " : "") "gls_replay.dut." flop_q[i]; n++ }
        if (n == 0) { print "no flop behind " bank > "/dev/stderr"; exit 1 }
        width[g] = n
        printf "  wire [%d:0] %s = {\n      %s\n  };\n", n - 1, bank, list
        printf "  integer %s_unknown = 0;\n", bank
        printf "  integer %s_edges = 0;\n", bank
      }
      if (gates == 0) { print "no clock gate in the netlist" > "/dev/stderr"; exit 1 }
      print "  integer cycles = 0;"
      print ""
      print "  always @(negedge gls_replay.clk) begin"
      print "    if (gls_replay.reset_seen) begin"
      print "      cycles = cycles + 1;"
      for (g = 1; g <= gates; g++)
        printf "      if ((^%s) === 1'"'"'bx) %s_unknown = %s_unknown + 1;\n", gate[order[g]], gate[order[g]], gate[order[g]]
      print "    end"
      print "  end"
      for (g = 1; g <= gates; g++)
        printf "  always @(posedge gls_replay.dut.%s) if (gls_replay.reset_seen) %s_edges = %s_edges + 1;\n", order[g], gate[order[g]], gate[order[g]]
      print ""
      print "  final begin"
      printf "    $display(\"gate edges in %%0d cycles:"
      for (g = 1; g <= gates; g++) printf "%s %s %%0d (%d flops)", (g > 1 ? "," : ""), gate[order[g]], width[g]
      printf "\", cycles"
      for (g = 1; g <= gates; g++) printf ", %s_edges", gate[order[g]]
      print ");"
      printf "    $display(\"gated X cycles:"
      for (g = 1; g <= gates; g++) printf "%s %s %%0d", (g > 1 ? "," : ""), gate[order[g]]
      printf "\""
      for (g = 1; g <= gates; g++) printf ", %s_unknown", gate[order[g]]
      print ");"
      sum = ""
      for (g = 1; g <= gates; g++) sum = sum (g > 1 ? " + " : "") gate[order[g]] "_unknown"
      print "    if (" sum " != 0) $display(\"TEST FAILED\");"
      print "  end"
      print "endmodule"
    }' "$1"
}

# Icarus bench that replays a capture on the unit gates from X
replay_module() {
  local unit=$1 ports=$2
  awk -v unit="$unit" -v payload="${payload[$unit]}" '
    BEGIN {
      n = split(payload, pairs, /[ \n]+/)
      for (i = 1; i <= n; i++) if (split(pairs[i], kv, "=") == 2) valid_when[kv[1]] = kv[2]
    }
    { dir[NR] = $1; width[NR] = $2; name[NR] = $3 }
    END {
      for (i = 1; i <= NR; i++) {
        if (dir[i] == "input" && name[i] != "i_clk") in_w += width[i]
        if (dir[i] == "output") out_w += width[i]
      }
      for (key in valid_when) {
        found = 0
        for (i = 1; i <= NR; i++) if (dir[i] == "output" && name[i] == key) found = 1
        if (!found) { print "no output " key " in the " unit " netlist" > "/dev/stderr"; exit 1 }
      }
      print "`timescale 1ns / 10ps"
      print "module gls_replay;"
      print "  reg clk = 1'"'"'b0;"
      printf "  reg [%d:0] stimulus;\n", in_w - 1
      printf "  reg [%d:0] expected;\n", out_w - 1
      printf "  wire [%d:0] seen;\n", out_w - 1
      in_hi = in_w - 1; out_hi = out_w - 1
      for (i = 1; i <= NR; i++) {
        if (name[i] == "i_clk") continue
        if (dir[i] == "input") {
          printf "  wire [%d:0] %s = stimulus[%d:%d];\n", width[i] - 1, name[i], in_hi, in_hi - width[i] + 1
          in_hi -= width[i]
        } else {
          printf "  wire [%d:0] %s = seen[%d:%d];\n", width[i] - 1, name[i], out_hi, out_hi - width[i] + 1
          printf "  wire [%d:0] %s_rtl = expected[%d:%d];\n", width[i] - 1, name[i], out_hi, out_hi - width[i] + 1
          lo[i] = out_hi - width[i] + 1; hi[i] = out_hi
          out_hi -= width[i]
        }
      }
      print "  integer cycle = 0, compared = 0, unknown = 0, mismatches = 0;"
      print "  reg reset_seen = 1'"'"'b0;"
      print ""
      print "  " unit " dut ("
      printf "      .i_clk(clk)"
      for (i = 1; i <= NR; i++) {
        if (name[i] == "i_clk") continue
        if (dir[i] == "input") printf ",\n      .%s(%s)", name[i], name[i]
        else printf ",\n      .%s(seen[%d:%d])", name[i], hi[i], lo[i]
      }
      print "\n  );"
      print ""
      print "  task note(input string kind, input string port);"
      print "    if (unknown + mismatches <= 10) $display(\"%s cycle %0d %s\", kind, cycle, port);"
      print "  endtask"
      print ""
      print "  initial begin : replay"
      print "    reg [8*256-1:0] path;"
      print "    integer trace;"
      print "    if (!$value$plusargs(\"TRACE=%s\", path)) $fatal(1, \"no +TRACE\");"
      print "    trace = $fopen(path, \"r\");"
      print "    if (trace == 0) $fatal(1, \"cannot open the trace\");"
      print "    while ($fscanf(trace, \"%h %h\\n\", stimulus, expected) == 2) begin"
      print "      #4;"
      print "      if (reset_seen) begin"
      print "        compared = compared + 1;"
      for (i = 1; i <= NR; i++) {
        if (dir[i] != "output") continue
        cond = (name[i] in valid_when) ? "(" valid_when[name[i]] ") === 1'"'"'b1 && " : ""
        printf "        if (%s(^%s) === 1'"'"'bx) begin unknown = unknown + 1; note(\"UNKNOWN\", \"%s\"); end\n", cond, name[i], name[i]
        printf "        if ((|(%s ^ %s_rtl)) === 1'"'"'b1) begin mismatches = mismatches + 1; note(\"MISMATCH\", \"%s\"); end\n", name[i], name[i], name[i]
      }
      print "      end"
      print "      if (i_rst_n === 1'"'"'b0) reset_seen = 1'"'"'b1;"
      print "      #1 clk = 1'"'"'b1;"
      print "      #5 clk = 1'"'"'b0;"
      print "      cycle = cycle + 1;"
      print "    end"
      print "    $display(\"cycles: %0d compared: %0d unknown: %0d mismatches: %0d\", cycle, compared, unknown, mismatches);"
      print "    if (unknown != 0 || mismatches != 0 || compared < 100) $display(\"TEST FAILED\");"
      print "    else $display(\"TEST PASSED\");"
      print "    $finish;"
      print "  end"
      print "endmodule"
    }' "$ports"
}

# REGULATOR
# The unit bench runs closed-loop on the gates, with the known-value check beside it. The RTL
# run on the same seed must print the same lines. Only the first seed of each test is run,
# because a gate-level run takes minutes.
if [[ " $parts " != *" regulator "* ]]; then
  :
elif gates=$(netlist ime_regulator) && rtl_model ime_regulator; then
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
# The key store bench runs on the RTL in Verilator with the key unit ports recorded. The RTL
# model and the gates replay the inputs and must give the recorded outputs. The bench holds two
# twins of the unit, u_key_unit with working gates (i_test_en low) and u_key_unit_open with its
# gates held open, by i_test_en on odd seeds and by a clear i_cg_enable on even ones. Each twin is
# recorded in a run of its own and replayed on its own.
declare -A ku_scope=([gated]=tb_key_store.u_key_unit [open]=tb_key_store.u_key_unit_open)
declare -A ku_row=([gated]=u_key_unit [open]=u_key_unit_open)

# Capture of one twin in one test, then its two replays
ku_run() {
  local name=$1 seed=$2 twin=$3
  local run=$out/${name}_${seed}_$twin

  # Both twins bind the same capture module, so the scope picks the one that writes the file.
  "$capture/Vtb_key_store" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +CAPTURE="$run" +CAPTURE_SCOPE="${ku_scope[$twin]}" \
    >"${run}_capture.log" 2>&1
  for model in rtl gates; do
    vvp -n "$out/key_unit_$model.vvp" +TRACE="$run.ime_key_unit" >"${run}_$model.log" 2>&1
  done
}

if [[ " $parts " != *" key_unit "* ]]; then
  :
elif gates=$(netlist ime_key_unit) && rtl_model ime_key_unit; then
  capture=$out/ku_capture
  netlist_ports ime_key_unit "$gates" >"$out/ku_ports.txt"
  capture_module ime_key_unit "$out/ku_ports.txt" >"$out/ku_capture.sv"
  replay_module ime_key_unit "$out/ku_ports.txt" >"$out/ku_replay.v" || status=1
  gated_module "$gates" >"$out/ku_gated.v" || status=1
  rm -rf "$capture"
  if ! {
    verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" -LDFLAGS -lcrypto -Idv/model \
      -f rtl/ime.f -f dv/bench/key_store/key_store.f "$out/ku_capture.sv" \
      dv/model/*.c --top tb_key_store -Mdir "$capture" -o Vtb_key_store &&
      make -s -j "$jobs" -C "$capture" -f Vtb_key_store.mk OPT_SLOW=-O0 OPT_FAST=-O1 \
        OPT_GLOBAL=-O1 Vtb_key_store
  } >"$out/ku_capture.build.log" 2>&1; then
    echo "GLS FAILED: key unit capture did not build (see $out/ku_capture.build.log)"
    status=1
  fi
  for model in rtl gates; do
    if [[ $model == rtl ]]; then
      design=(-s gls_replay "$out/ime_key_unit_rtl.v")
    else
      design=(-s gls_replay -s gls_gated_flops "$gates" "$out/ku_gated.v")
    fi
    iverilog -g2012 -o "$out/key_unit_$model.vvp" "${design[@]}" "$out/ku_replay.v" \
      "$cells"/*RVT*.v "$cells/empty.v" >"$out/key_unit_$model.build.log" 2>&1 || {
      echo "GLS FAILED: key unit $model did not build (see $out/key_unit_$model.build.log)"
      status=1
    }
  done
  while read -r name seed; do
    for twin in gated open; do
      while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
      ku_run "$name" "$seed" "$twin" &
    done
  done < <(list_runs key_store ku_ 0)
  wait
  while read -r name seed; do
    for twin in gated open; do
      run=$out/${name}_${seed}_$twin
      trace=$run.ime_key_unit
      bench=$(result "${run}_capture.log")
      lines=$(cat "$trace" 2>/dev/null | wc -l)
      for model in rtl gates; do
        replay[$model]=$(result "${run}_$model.log")
        grep -q "^cycles: $lines " "${run}_$model.log" || replay[$model]=FAIL
      done
      gated=$(awk '/^gate edges in / { for (i = 5; i < NF; i++) if ($(i + 1) ~ /^\(/) edges = edges (edges ? "/" : "") $i
        cycles = $4 }
        /^gated X cycles: / { for (i = 5; i <= NF; i += 2) { n = $i; sub(/,/, "", n); x = x (x ? "/" : "") n } }
        END { if (x != "" && edges != "") print "gated X " x " edges " edges " of " cycles }' "${run}_gates.log")
      [[ -n $gated ]] || replay[gates]=FAIL
      rtl=${replay[rtl]}
      [[ $bench == PASS ]] || rtl="FAIL(bench)"
      count=$(opened "${run}_capture.log" "$trace")
      [[ $count == 1 ]] || rtl="FAIL(opened:$count)"
      [[ $rtl == PASS && ${replay[gates]} == PASS ]] && rm -f "$trace"
      summary=$(grep -o 'unknown: [0-9]* mismatches: [0-9]*' "${run}_gates.log" || echo 'no summary')
      [[ $summary == "no summary" ]] || summary+=" $gated"
      rows+=("${ku_row[$twin]} $name $seed $rtl ${replay[gates]} $summary")
    done
  done < <(list_runs key_store ku_ 0)
else
  status=1
fi

# TOP WITH UNIT GATES
# The top bench runs with the gates of the small units in place of their RTL and the rest of the
# top as RTL. Each test must pass and print the same lines as the all-RTL run, once with the flops
# of the RTL run's random start and once with another. The RTL run also records the ports of these
# units, and Icarus replays them on the gates from X.
top_units=${GLS_TOP_UNITS:-ime_regulator ime_csr ime_ds_port ime_key_unit}
top_tests=${GLS_TOP_TESTS:-err_log key_reprogram_traffic thru_read rmw_storm mac_mixed rekey_basic}

# Verilator build of the top bench, as make test builds it
top_build() {
  local dir=$1
  shift
  rm -rf "$dir"
  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique -j "$jobs" -LDFLAGS -lcrypto -Idv/model \
    "$@" dv/model/*.c --top tb_top -Mdir "$dir" -o Vtb_top &&
    make -s -j "$jobs" -C "$dir" -f Vtb_top.mk OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1 Vtb_top
}

# Transcripts without the run-time report
same_lines() {
  diff -q <(grep -v '^- \(S i m u l a t i o n\|Verilator:\)' "$1") \
    <(grep -v '^- \(S i m u l a t i o n\|Verilator:\)' "$2") >/dev/null
}

top_ok=0
[[ " $parts " == *" top "* ]] && top_ok=1
declare -A top_gates
for unit in $top_units; do
  ((top_ok)) || break
  if grep -q "^ *$unit *#" rtl/ime_top.sv; then
    echo "GLS FAILED: ime_top overrides parameters of $unit, which the netlist does not have"
    top_ok=0
  fi
  top_gates[$unit]=$(netlist "$unit") || top_ok=0
done
if ((top_ok)); then
  capture_sv=$out/top_capture.sv
  : >"$capture_sv"
  grep -v "/\($(echo "$top_units" | sed 's/ /\\|/g')\)\.sv$" rtl/ime.f >"$out/top_gates.f"
  for unit in $top_units; do
    echo "${top_gates[$unit]}" >>"$out/top_gates.f"
    netlist_ports "$unit" "${top_gates[$unit]}" >"$out/${unit}_ports.txt"
    capture_module "$unit" "$out/${unit}_ports.txt" >>"$capture_sv"
    replay_module "$unit" "$out/${unit}_ports.txt" >"$out/${unit}_replay.v" || top_ok=0
    iverilog -g2012 -o "$out/${unit}_replay.vvp" -s gls_replay "$out/${unit}_replay.v" \
      "${top_gates[$unit]}" "$cells"/*RVT*.v "$cells/empty.v" >"$out/${unit}_replay.build.log" 2>&1 || {
      echo "GLS FAILED: $unit replay did not build (see $out/${unit}_replay.build.log)"
      top_ok=0
    }
  done
fi
if ((top_ok)); then
  start=$SECONDS
  top_build "$out/top_rtl" -f rtl/ime.f -f dv/bench/top/top.f "$capture_sv" \
    >"$out/top_rtl.build.log" 2>&1 || {
    echo "GLS FAILED: top RTL bench did not build (see $out/top_rtl.build.log)"
    top_ok=0
  }
  # The cell models set a timescale, so they go last to leave the bench at the default one.
  top_build "$out/top_gates" -f "$out/top_gates.f" -f dv/bench/top/top.f "$cells"/*RVT*.v \
    "$cells/empty.v" >"$out/top_gates.build.log" 2>&1 || {
    echo "GLS FAILED: top bench on unit gates did not build (see $out/top_gates.build.log)"
    top_ok=0
  }
  echo "top benches built in $((SECONDS - start)) s" >&2
fi
if ((top_ok)); then
  for name in $top_tests; do
    seed=1
    run_args=(+TEST="$name" +SEED="$seed" +verilator+rand+reset+2)
    start=$SECONDS
    timeout 3600 "$out/top_rtl/Vtb_top" "${run_args[@]}" +verilator+seed+"$seed" \
      +CAPTURE="$out/${name}_${seed}" >"$out/top_${name}_${seed}_rtl.log" 2>&1
    for init in 1 2; do
      timeout 3600 "$out/top_gates/Vtb_top" "${run_args[@]}" +verilator+seed+"$init" \
        >"$out/top_${name}_${seed}_gates$init.log" 2>&1
    done
    rtl=$(result "$out/top_${name}_${seed}_rtl.log")
    gate=PASS
    same=same
    for init in 1 2; do
      [[ $(result "$out/top_${name}_${seed}_gates$init.log") == PASS ]] || gate=FAIL
      same_lines "$out/top_${name}_${seed}_rtl.log" "$out/top_${name}_${seed}_gates$init.log" ||
        same=DIFFERENT
    done
    rows+=("ime_top $name $seed $rtl $gate $same")
    for unit in $top_units; do
      log=$out/top_${name}_${seed}_$unit.log
      trace=$out/${name}_${seed}.$unit
      lines=$(cat "$trace" 2>/dev/null | wc -l)
      vvp -n "$out/${unit}_replay.vvp" +TRACE="$trace" >"$log" 2>&1
      replay=$(result "$log")
      grep -q "^cycles: $lines " "$log" || replay=FAIL
      count=$(opened "$out/top_${name}_${seed}_rtl.log" "$trace")
      [[ $count == 1 ]] || replay="FAIL(opened:$count)"
      [[ $replay == PASS ]] && rm -f "$trace"
      rows+=("$unit $name $seed $rtl $replay $(grep -o 'unknown: [0-9]* mismatches: [0-9]*' \
        "$log" || echo 'no summary')")
    done
    echo "top $name: $((SECONDS - start)) s" >&2
  done
elif [[ " $parts " == *" top "* ]]; then
  status=1
fi

# SUMMARY
printf '%-16s %-22s %4s %-12s %-6s %s\n' unit test seed rtl gates "against rtl"
for row in "${rows[@]}"; do
  read -r unit name seed rtl gate rest <<<"$row"
  printf '%-16s %-22s %4s %-12s %-6s %s\n' "$unit" "$name" "$seed" "$rtl" "$gate" "$rest"
  [[ $rtl == PASS && $gate == PASS && $rest != DIFFERENT && $rest != "no summary" ]] || status=1
done
if [[ ${#rows[@]} -eq 0 || $status -ne 0 ]]; then
  echo "GLS FAILED"
  exit 1
fi
echo "GLS PASSED"
