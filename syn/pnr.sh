#!/bin/bash
set -u -o pipefail

build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=$2
shift 2
syn=$(cd "$(dirname "$0")" && pwd)

# Up to three runs side by side, because a run of 30,000 cells takes up to 8 GB and three
# fill the memory of a 24 GB machine. The cores are shared among the runs.
lanes=${PNR_LANES:-3}
[ "$lanes" -ge 1 ] && [ "$lanes" -le 3 ] || { echo "pnr: PNR_LANES must be 1 to 3"; exit 1; }
cores=$(( jobs / lanes ))
[ "$cores" -ge 1 ] || cores=1

# module and parameters of both blocks, largest first so that the long runs start early
# Both blocks are far past the cell limit at which a block is routed whole, so each unit is
# routed alone. A unit over the limit is replaced by its sub-modules, and the nearest-centroid
# search by one group of two points, which keeps its depth. A module that holds only its reset
# stage, sub-module instances and wires has no run of its own.
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(
    gfbc_reproject_fetch_channel
    "gfbc_nearest_centroid Points 2 PointGroups 1"
    gfbc_predict_channel
    gfbc_reproject_ring
    gfbc_reproject_reciprocal
    "gfbc_nearest_centroid CoordWidth 8 Points 2 PointGroups 1"
    gfbc_palette_beats
    gfbc_centroid_divider
    gfbc_palette_init
    gfbc_decoder
    gfbc_arbiter
    gfbc_cluster_update
    gfbc_reproject_filter_lane
    gfbc_reproject_coord_classify
    gfbc_reproject_timing
    gfbc_reproject_coord_column
    gfbc_reproject_transform_quotient
    gfbc_reproject_transform_row
    gfbc_assembler
    gfbc_reproject_control
    gfbc_palette_result
    gfbc_reproject_coord_lane
    gfbc_control
    gfbc_reproject_transform_store
    gfbc_reproject_transform_sequence
    gfbc_reproject_coord_line
    gfbc_reproject_mesh
    gfbc_packer
    gfbc_predict_result
    gfbc_reproject_ports
    gfbc_reproject_fetch_merge
    gfbc_block_relay
  )
fi
cell_limit=40000

# one run, its line of the table written to its folder
run_unit() {
  local entry=$1 unit params name results start flow minutes cells verdict slack
  read -r unit params <<< "$entry"
  name=${entry// /_}
  results=$build/$name/reports/ihp-sg13g2/gfbc/base
  rm -rf "${build:?}/$name" && mkdir -p "$build/$name"
  start=$(date +%s)
  # synthesis first, so that a unit over the cell limit stops before placement
  (cd "$build/$name" && GFBC_UNIT=$unit GFBC_PARAMS=$params make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$syn/config.mk" NUM_CORES="$cores" \
    POST_FINAL_REPORT_TCL="$syn/pnr_report.tcl" synth > flow.log 2>&1)
  flow=$?
  cells=$(awk '$NF == "cells" { print $1; exit }' "$results/synth_stat.txt" 2>/dev/null)
  if [ $flow -eq 0 ] && [[ "${cells:-}" =~ ^[0-9]+$ ]] && [ "$cells" -lt $cell_limit ]; then
    (cd "$build/$name" && GFBC_UNIT=$unit GFBC_PARAMS=$params make -f "$FLOW_HOME/Makefile" \
      DESIGN_CONFIG="$syn/config.mk" NUM_CORES="$cores" \
      POST_FINAL_REPORT_TCL="$syn/pnr_report.tcl" >> flow.log 2>&1)
    flow=$?
  else
    echo "pnr: $entry stopped after synthesis with ${cells:-no} cells" >> "$build/$name/flow.log"
    flow=1
  fi
  minutes=$(( ($(date +%s) - start + 59) / 60 ))

  # a missing value is a failure
  declare -A value=([routed]=- [drc]=- [setup_slow]=- [hold_slow]=- [setup_fast]=- [hold_fast]=-)
  if [ $flow -eq 0 ] && [ -f "$results/pnr_result.txt" ]; then
    read -r -a pairs < "$results/pnr_result.txt"
    for ((i = 0; i + 1 < ${#pairs[@]}; i += 2)); do
      value[${pairs[i]}]=${pairs[i + 1]}
    done
  fi
  verdict=pass
  [[ "${cells:-}" =~ ^[0-9]+$ ]] && [ "$cells" -lt $cell_limit ] || verdict=fail
  [ "${value[routed]}" = yes ] || verdict=fail
  [ "${value[drc]}" = 0 ] || verdict=fail
  for slack in setup_slow hold_slow setup_fast hold_fast; do
    awk -v slack="${value[$slack]}" 'BEGIN { exit !(slack ~ /^-?[0-9.]+$/ && slack >= 0) }' ||
      verdict=fail
  done
  echo "$name ${cells:--} ${value[routed]} ${value[drc]} ${value[setup_slow]}" \
    "${value[hold_slow]} ${value[setup_fast]} ${value[hold_fast]} $minutes $verdict" \
    > "$build/$name/line"
  echo "pnr: $entry $verdict after $minutes min, see $build/$name/flow.log"
}

for entry in "${units[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$lanes" ]; do
    wait -n
  done
  echo "pnr: $entry started on $cores cores"
  run_unit "$entry" &
done
wait

failed=0
table="unit cells routed drc setup_slow hold_slow setup_fast hold_fast minutes verdict"
for entry in "${units[@]}"; do
  name=${entry// /_}
  line=$(cat "$build/$name/line" 2>/dev/null) || line="$name - - - - - - - - fail"
  [[ $line == *" pass" ]] || failed=1
  table+=$'\n'"$line"
done

echo
column -t <<< "$table"
exit $failed
