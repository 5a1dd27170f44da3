#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."
build=$(realpath -m "${BUILD_DIR:-build}")/pnr
units=${PNR_UNITS:-ime_key_unit ime_csr ime_ds_port ime_key_store ime_regulator}
cores=${NUM_CORES:-3}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$build"

status=0
for unit in $units; do
  config=$PWD/pnr/$unit/config.mk
  if [[ ! -f $config ]]; then
    echo "PNR FAILED: no config for $unit"
    exit 1
  fi
  echo "laying out $unit"
  rm -rf "$build"/{logs,objects,reports,results}/asap7/"$unit"
  mkdir -p "$build/$unit"
  /usr/bin/time -f "%e %M" -o "$build/$unit/time.txt" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$build" \
    NUM_CORES="$cores" >"$build/$unit/flow.log" 2>&1 </dev/null
  flow_status=$?
  echo "$flow_status" >"$build/$unit/status"
  if [[ $flow_status -ne 0 ]]; then
    echo "$unit: flow failed (see $build/$unit/flow.log)"
    status=1
  fi
done

pnr/report.py "$build" $units || status=1
exit $status
