#!/bin/bash
set -u -o pipefail

build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=$2
shift 2
syn=$(cd "$(dirname "$0")" && pwd)

# module and parameters, smallest first
# The whole design is far past the cell limit at which a block is routed whole,
# so each unit is routed alone. A unit over the limit is replaced by its
# sub-modules, and the nearest-centroid search by one group of two points,
# which keeps its depth.
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(
    gfbc_block_relay
    gfbc_control
    gfbc_packer
    gfbc_assembler
    gfbc_arbiter
    gfbc_centroid_divider
    gfbc_decoder
    gfbc_palette_init
    # one group of two points, as in the Lloyd stage and in the final assignment
    "gfbc_nearest_centroid Points 2 PointGroups 1"
    "gfbc_nearest_centroid CoordWidth 8 Points 2 PointGroups 1"
    gfbc_predict_error
  )
fi
cell_limit=40000

failed=0
table="unit cells routed drc setup_slow hold_slow setup_fast hold_fast minutes verdict"
for entry in "${units[@]}"; do
  read -r unit params <<< "$entry"
  name=${entry// /_}
  results=$build/$name/reports/ihp-sg13g2/gfbc/base
  mkdir -p "$build/$name"
  start=$(date +%s)
  echo "pnr: $entry"
  (cd "$build/$name" && GFBC_UNIT=$unit GFBC_PARAMS=$params make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$syn/config.mk" NUM_CORES="$jobs" \
    POST_FINAL_REPORT_TCL="$syn/pnr_report.tcl" > flow.log 2>&1)
  flow=$?
  minutes=$(( ($(date +%s) - start + 59) / 60 ))
  cells=$(awk '$NF == "cells" { print $1; exit }' "$results/synth_stat.txt" 2>/dev/null)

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
  if [ $verdict = fail ]; then
    failed=1
    echo "pnr: $entry failed, see $build/$name/flow.log"
  fi
  table+=$'\n'"$name ${cells:--} ${value[routed]} ${value[drc]} ${value[setup_slow]} ${value[hold_slow]}"
  table+=" ${value[setup_fast]} ${value[hold_fast]} $minutes $verdict"
  unset value
done

echo
column -t <<< "$table"
exit $failed
