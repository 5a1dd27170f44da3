#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
build=${BUILD_DIR:-build}/synth
jobs=${JOBS:-2}
only=${UNITS:-}
top_mb=${TOP_MB:-7000}
lib_src=${PLATFORM_DIR:-${FLOW_HOME:-}/platforms/asap7}/lib/NLDM
lib_dir=$build/lib
export TMPDIR=/tmp SYN_LIB_DIR=$lib_dir
mkdir -p "$lib_dir"

# LIBRARIES
for lib in AO INVBUF OA SIMPLE SEQ; do
  src=$(ls "$lib_src"/asap7sc7p5t_${lib}_RVT_SS_nldm_*.lib* 2>/dev/null | head -1)
  if [[ -z "$src" ]]; then
    echo "SYNTH FAILED: no ASAP7 $lib library under $lib_src (set FLOW_HOME or PLATFORM_DIR)"
    exit 1
  fi
  zcat -f "$src" >"$lib_dir/$(basename "${src%.gz}")"
done
for macro in fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64; do
  cp "$lib_src/$macro.lib" "$lib_dir/" || exit 1
done

# UNIT RUNS
run_unit() {
  local out=$build/$1
  rm -rf "$out"
  mkdir -p "$out"
  SYN_MODULE=$2 SYN_PARAMS=$3 SYN_OUT=$out /usr/bin/time -f "%e %M" -o "$out/time.txt" \
    yosys -q -l "$out/yosys.log" -c syn/synth.tcl >"$out/yosys.out" 2>&1 || return
  SYN_MODULE=$2 SYN_OUT=$out sta -no_init -no_splash -exit syn/sta.tcl >"$out/sta.log" 2>&1
}

# The top's own gates with the units as stubs, linked to the unit netlists
run_top() {
  local out=$build/top name module params src netlists=() free_mb
  rm -rf "$out"
  mkdir -p "$out"
  while read -r name module params; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    src=$build/$name/netlist.v
    [[ -s "$src" ]] || { echo "top: no netlist for $name"; return 1; }
    if [[ "$name" != "$module" ]]; then
      sed "s/^module $module(/module $name(/" "$src" >"$out/$name.v"
      src=$out/$name.v
    fi
    netlists+=("$src")
    awk -v name="$name" '/^module / { sub(/^module [^(]*/, "module " name); head = 1 }
      head { print; if (/;$/) head = 0; next }
      /^ *(input|output|inout) / { print }
      END { print "endmodule" }' "$src" >>"$out/stubs.v"
  done <syn/units.txt
  SYN_MODULE=ime_top SYN_PARAMS="" SYN_STUBS=$out/stubs.v SYN_OUT=$out /usr/bin/time -f "%e %M" \
    -o "$out/time.txt" yosys -q -l "$out/yosys.log" -c syn/synth.tcl >"$out/yosys.out" 2>&1 || return

  # The linked top peaks at about 6.5 GB in OpenSTA. It is not started on a machine that
  # has less free, because the kernel would then kill the largest job, which may be another.
  free_mb=$(awk '/^MemAvailable:/ { print int($2 / 1024) }' /proc/meminfo)
  if ((free_mb < top_mb)); then
    echo "top: $free_mb MB free, $top_mb MB needed, run UNITS=top again later"
    return 1
  fi
  SYN_MODULE=ime_top SYN_NETLISTS="$out/netlist.v ${netlists[*]}" SYN_OUT=$out \
    /usr/bin/time -f "%e %M" -o "$out/sta_time.txt" sta -no_init -no_splash -exit syn/sta.tcl >"$out/sta.log" 2>&1
}

names=()
while read -r name module params; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$only" && " $only " != *" $name "* ]] && continue
  names+=("$name")
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  echo "synthesizing $name"
  run_unit "$name" "$module" "$params" </dev/null &
done <syn/units.txt
wait
top=0
[[ -z "$only" || " $only " == *" top "* ]] && top=1
if [[ ${#names[@]} -eq 0 && $top -eq 0 ]]; then
  echo "SYNTH FAILED: no unit matches '$only'"
  exit 1
fi

# Reads the key lines of an STA log into value[KEY] (the last one), count[KEY] and lines[KEY],
# and counts the lines whose key is not in the list given
read_log() {
  local key rest
  value=() count=() lines=() unparsed=0
  while read -r key rest; do
    if [[ " $3 " != *" $key "* ]]; then
      unparsed=$((unparsed + 1))
      echo "$2: unparsed line: $key $rest"
      continue
    fi
    value[$key]=$rest
    count[$key]=$((${count[$key]:-0} + 1))
    lines[$key]+=$rest$'\n'
  done < <(cat "$1" 2>/dev/null)
}
negative() { awk -v s="$1" 'BEGIN { exit !(s < 0) }'; }
declare -A value count lines

# SUMMARY
status=0
table=""
paths=""
for name in "${names[@]}"; do
  out=$build/$name
  cells=$(awk '$3 == "cells" && $1 ~ /^[0-9]+$/ { print $1; exit }' "$out/stat.rpt" 2>/dev/null)
  area=$(awk '/^ *Chip area for module/ { print $NF; exit }' "$out/stat.rpt" 2>/dev/null)
  read -r wall peak_kb <"$out/time.txt" 2>/dev/null || { wall=""; peak_kb=""; }
  read_log "$out/sta.log" "$name" "GATES FLOPS LATCHES WNS TNS FAILING PATH"
  wns=${value[WNS]:-}
  read -r gates timed enable_slack <<<"${value[GATES]:-}"
  read -r flops gated clocked <<<"${value[FLOPS]:-}"
  latches=${value[LATCHES]:-}
  ((${latches:-0} != 0)) && { echo "$name: $latches latch cells that are not clock gates"; status=1; }
  if [[ -z "$cells" || -z "$area" || -z "$wns" || -z "$wall" || ${count[PATH]:-0} -lt 10 || $unparsed -ne 0 ||
    -z "$timed" || -z "$clocked" || -z "$latches" ]]; then
    echo "$name: report incomplete (see $out)"
    status=1
    continue
  fi
  negative "$wns" && { echo "$name: setup slack $wns ps is negative"; status=1; }
  ((timed != gates)) && { echo "$name: $((gates - timed)) of $gates clock gate enables are not timed"; status=1; }
  ((clocked != flops)) && { echo "$name: $((flops - clocked)) of $flops flops are not clocked by clk"; status=1; }
  table+=$(printf '%-18s %9s %12s %10s %8s %8s %6s %8s %8s %10s' "$name" "$cells" "$area" "$wns" "$wall" \
    "$((peak_kb / 1024))" "$gates" "$flops" "$gated" "$enable_slack")$'\n'
  paths+=$(printf '%s' "${lines[PATH]}" | while read -r rest; do printf '  %-18s %s\n' "$name" "$rest"; done)$'\n'
done
if [[ ${#names[@]} -ne 0 ]]; then
  echo
  printf '%-18s %9s %12s %10s %8s %8s %6s %8s %8s %10s\n' unit cells "area um2" "WNS ps" "synth s" "peak MB" \
    ICG flops gated "enable ps"
  printf '%s' "$table"
  echo
  echo "Worst paths (slack ps, start, end)"
  printf '%s' "$paths"
fi

# TOP RUN
if [[ $top -eq 1 ]]; then
  echo
  echo "timing the top"
  run_top
  out=$build/top
  read_log "$out/sta.log" top "WNS TNS FAILING UNIT PATH SIGNAL SIGNALS CROSS"
  printf '%s' "${lines[SIGNAL]:-}" >"$out/signals.txt"
  read -r wall peak_kb 2>/dev/null <"$out/sta_time.txt" || { wall=""; peak_kb=""; }
  wns=${value[WNS]:-}
  if [[ -z "$wns" || -z "${value[TNS]:-}" || -z "${value[FAILING]:-}" || -z "$wall" || ${count[PATH]:-0} -lt 10 ||
    ${count[CROSS]:-0} -eq 0 || "${value[SIGNALS]:-}" != "${count[SIGNAL]:-0}" ||
    ${count[UNIT]:-0} -ne $(grep -cv '^ *\(#\|$\)' syn/units.txt) || $unparsed -ne 0 ]]; then
    echo "top: report incomplete (see $out)"
    status=1
  else
    echo "ime_top with ${count[UNIT]} unit netlists: WNS $wns ps, TNS ${value[TNS]} ps, ${value[FAILING]} failing endpoints"
    echo "STA $wall s, peak $((peak_kb / 1024)) MB"
    echo
    echo "Worst paths (x crosses units, slack ps, start, end, units on the path)"
    while read -r slack start end chain; do
      mark=" "
      [[ "$chain" == *">"* ]] && mark="x"
      printf '  %s %9s %s %s  (%s)\n' "$mark" "$slack" "$start" "$end" "$chain"
    done <<<"${lines[PATH]%$'\n'}"
    echo
    echo "Worst paths between units (slack ps, start, end, units on the path)"
    while read -r slack start end chain; do
      printf '  %9s %s %s  (%s)\n' "$slack" "$start" "$end" "$chain"
    done <<<"${lines[CROSS]%$'\n'}"
    echo
    echo "${count[SIGNAL]:-0} unit output buses reach another unit through logic or a wire (see $out/signals.txt)"
    negative "$wns" && { echo "top: setup slack $wns ps is negative"; status=1; }
  fi
fi
if [[ $status -ne 0 ]]; then
  echo "SYNTH FAILED"
  exit 1
fi
echo "SYNTH PASSED"
