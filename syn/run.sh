#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
build=${BUILD_DIR:-build}/synth
jobs=${JOBS:-2}
only=${UNITS:-}
top_mb=${TOP_MB:-6000}
platform=${PLATFORM_DIR:-${FLOW_HOME:-}/platforms/asap7}
export TMPDIR=/tmp

# LIBRARIES
lib_src=$platform/lib/NLDM
lib_dir=$build/lib
mkdir -p "$lib_dir"
for lib in AO INVBUF OA SIMPLE SEQ; do
  src=$(ls "$lib_src"/asap7sc7p5t_${lib}_RVT_SS_nldm_*.lib* 2>/dev/null | head -1)
  if [[ -z "$src" ]]; then
    echo "SYNTH FAILED: no ASAP7 $lib library under $lib_src (set FLOW_HOME or PLATFORM_DIR)"
    exit 1
  fi
  dst=$lib_dir/$(basename "${src%.gz}")
  if [[ "$src" == *.gz ]]; then zcat "$src" >"$dst"; else cp "$src" "$dst"; fi
done
for macro in fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64; do
  cp "$lib_src/$macro.lib" "$lib_dir/" || exit 1
done

# UNIT RUNS
run_unit() {
  local name=$1 module=$2 params=$3 out=$build/$1
  rm -rf "$out"
  mkdir -p "$out"
  SYN_MODULE=$module SYN_PARAMS=$params SYN_OUT=$out SYN_LIB_DIR=$lib_dir \
    /usr/bin/time -f "%e %M" -o "$out/time.txt" \
    yosys -q -l "$out/yosys.log" -c syn/synth.tcl >"$out/yosys.out" 2>&1 || return
  SYN_MODULE=$module SYN_OUT=$out SYN_LIB_DIR=$lib_dir \
    sta -no_init -no_splash -exit syn/sta.tcl >"$out/sta.log" 2>&1
}

run_top() {
  local out=$build/top name module params src netlists=()
  rm -rf "$out"
  mkdir -p "$out"
  while read -r name module params; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    src=$build/$name/netlist.v
    if [[ ! -s "$src" ]]; then
      echo "top: no netlist for $name"
      return 1
    fi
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
  SYN_MODULE=ime_top SYN_PARAMS="" SYN_STUBS=$out/stubs.v SYN_OUT=$out SYN_LIB_DIR=$lib_dir \
    /usr/bin/time -f "%e %M" -o "$out/time.txt" \
    yosys -q -l "$out/yosys.log" -c syn/synth.tcl >"$out/yosys.out" 2>&1 || return

  # The linked top peaks at about 4.7 GB in OpenSTA. It is not started on a machine that
  # has less free, because the kernel would then kill the largest job, which may be another.
  local free_mb
  free_mb=$(awk '/^MemAvailable:/ { print int($2 / 1024) }' /proc/meminfo)
  if ((free_mb < top_mb)); then
    echo "top: $free_mb MB free, $top_mb MB needed, run UNITS=top again later"
    return 1
  fi
  SYN_MODULE=ime_top SYN_NETLISTS="$out/netlist.v ${netlists[*]}" SYN_OUT=$out SYN_LIB_DIR=$lib_dir \
    /usr/bin/time -f "%e %M" -o "$out/sta_time.txt" \
    sta -no_init -no_splash -exit syn/sta.tcl >"$out/sta.log" 2>&1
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

# SUMMARY
status=0
table=""
paths=""
for name in "${names[@]}"; do
  out=$build/$name
  cells=$(awk '$3 == "cells" && $1 ~ /^[0-9]+$/ { print $1; exit }' "$out/stat.rpt" 2>/dev/null)
  area=$(awk '/^ *Chip area for module/ { print $NF; exit }' "$out/stat.rpt" 2>/dev/null)
  read -r wall peak_kb <"$out/time.txt" 2>/dev/null || { wall=""; peak_kb=""; }
  wns=""
  path_count=0
  unparsed=0
  unit_paths=""
  while read -r key rest; do
    case "$key" in
      WNS) wns=$rest ;;
      TNS | FAILING) ;;
      PATH)
        path_count=$((path_count + 1))
        unit_paths+=$(printf '  %-18s %s\n' "$name" "$rest")$'\n'
        ;;
      *)
        unparsed=$((unparsed + 1))
        echo "$name: unparsed line: $key $rest"
        ;;
    esac
  done < <(cat "$out/sta.log" 2>/dev/null)
  if [[ -z "$cells" || -z "$area" || -z "$wns" || -z "$wall" || $path_count -lt 10 || $unparsed -ne 0 ]]; then
    echo "$name: report incomplete (see $out)"
    status=1
    continue
  fi
  if awk -v s="$wns" 'BEGIN { exit !(s < 0) }'; then
    echo "$name: setup slack $wns ps is negative"
    status=1
  fi
  table+=$(printf '%-18s %9s %12s %10s %8s %8s' "$name" "$cells" "$area" "$wns" "$wall" \
    "$((peak_kb / 1024))")$'\n'
  paths+=$unit_paths
done

if [[ ${#names[@]} -ne 0 ]]; then
  echo
  printf '%-18s %9s %12s %10s %8s %8s\n' unit cells "area um2" "WNS ps" "synth s" "peak MB"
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
  wns=""
  tns=""
  failing=""
  unit_count=0
  path_count=0
  cross_count=0
  signal_count=0
  signals_listed=""
  rm -f "$out/signals.txt"
  unparsed=0
  top_paths=""
  cross_paths=""
  while read -r key rest; do
    case "$key" in
      WNS) wns=$rest ;;
      TNS) tns=$rest ;;
      FAILING) failing=$rest ;;
      UNIT) unit_count=$((unit_count + 1)) ;;
      PATH)
        path_count=$((path_count + 1))
        read -r slack start end chain <<<"$rest"
        mark=" "
        [[ "$chain" == *">"* ]] && mark="x"
        top_paths+=$(printf '  %s %9s %s %s  (%s)' "$mark" "$slack" "$start" "$end" "$chain")$'\n'
        ;;
      SIGNAL)
        signal_count=$((signal_count + 1))
        echo "$rest" >>"$out/signals.txt"
        ;;
      SIGNALS) signals_listed=$rest ;;
      CROSS)
        cross_count=$((cross_count + 1))
        read -r slack start end chain <<<"$rest"
        cross_paths+=$(printf '  %9s %s %s  (%s)' "$slack" "$start" "$end" "$chain")$'\n'
        ;;
      *)
        unparsed=$((unparsed + 1))
        echo "top: unparsed line: $key $rest"
        ;;
    esac
  done < <(cat "$out/sta.log" 2>/dev/null)
  read -r wall peak_kb 2>/dev/null <"$out/sta_time.txt" || { wall=""; peak_kb=""; }
  unit_rows=$(grep -cv '^ *\(#\|$\)' syn/units.txt)
  if [[ -z "$wns" || -z "$tns" || -z "$failing" || -z "$wall" || $path_count -lt 10 ||
    $cross_count -eq 0 || "$signals_listed" != "$signal_count" || $unit_count -ne $unit_rows ||
    $unparsed -ne 0 ]]; then
    echo "top: report incomplete (see $out)"
    status=1
  else
    echo "ime_top with $unit_count unit netlists: WNS $wns ps, TNS $tns ps, $failing failing endpoints"
    echo "STA $wall s, peak $((peak_kb / 1024)) MB"
    echo
    echo "Worst paths (x crosses units, slack ps, start, end, units on the path)"
    printf '%s' "$top_paths"
    echo
    echo "Worst paths between units (slack ps, start, end, units on the path)"
    printf '%s' "$cross_paths"
    echo
    echo "$signal_count unit output buses reach another unit through logic or a wire (see $out/signals.txt)"
    if awk -v s="$wns" 'BEGIN { exit !(s < 0) }'; then
      echo "top: setup slack $wns ps is negative"
      status=1
    fi
  fi
fi
if [[ $status -ne 0 ]]; then
  echo "SYNTH FAILED"
  exit 1
fi
echo "SYNTH PASSED"
