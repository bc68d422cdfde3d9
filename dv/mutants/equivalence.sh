#!/usr/bin/env bash
# Proves with eqy that a surviving row changes nothing at the ports of the unit it is in. The
# SRAM macros are black boxes in both designs, so their pins are compared too.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(cd "$root" && realpath -m "${BUILD:-build}")
id=${1:?row id}

# unit, its sources and the registers whose value the row changes
case $id in
  r03)
    top=gfbc_reproject_mesh
    sources=(rtl/common/gfbc_reset_stage.sv rtl/common/gfbc_ram_sp.sv
      rtl/reproject/gfbc_reproject_pkg.sv rtl/reproject/gfbc_reproject_mesh.sv)
    changed=(read_q read_bank_q)
    ;;
  *)
    echo "$id: no equivalence set-up"
    exit 1
    ;;
esac

IFS=$'\t' read -r id unit kind file line operator old new rest < <(
  awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/reproject.tsv")
out=$build/mutants/$id-eqy
rm -rf "$out" && mkdir -p "$out/gate"

# the row is applied as run.sh applies it, to the line nearest to the recorded one
gate_sources=()
for source in "${sources[@]}"; do
  if [ "$source" = "$file" ]; then
    line=$(OLD_LINE=$line OLD_TEXT=$old awk '
      { text = $0; sub(/^ */, "", text); sub(/ *$/, "", text) }
      text == ENVIRON["OLD_TEXT"] {
        distance = NR - ENVIRON["OLD_LINE"]; if (distance < 0) distance = -distance
        if (best == "" || distance < best) { best = distance; found = NR }
      }
      END { print found }' "$root/$file")
    [ -n "$line" ] || { echo "$id: line gone"; exit 1; }
    OLD_LINE=$line NEW_TEXT=$new awk '
      NR == ENVIRON["OLD_LINE"] { match($0, /^ */); print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]; next }
      { print }' "$root/$file" > "$out/gate/$(basename "$file")"
    gate_sources+=("$out/gate/$(basename "$file")")
  else
    gate_sources+=("$root/$source")
  fi
done
cmp -s "$root/$file" "$out/gate/$(basename "$file")" && { echo "$id: row not applied"; exit 1; }

design() {
  echo "read_verilog -sv -lib -DSYNTHESIS $root/rtl/common/macros/RM_IHPSG13_*.sv"
  echo "read_slang -D SYNTHESIS --top $top $*"
  echo "prep -top $top"
  echo "async2sync"
}

{
  echo "[gold]"
  design "${sources[@]/#/$root/}"
  echo "[gate]"
  design "${gate_sources[@]}"
  echo "[match *]"
  for name in "${changed[@]}"; do
    echo "gold-nomatch $name"
    echo "gate-nomatch $name"
  done
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 5"
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 4"
  echo "engine smtbmc"
} > "$out/$id.eqy"

(cd "$out" && timeout "${EQY_TIMEOUT:-1800}" eqy -j 1 -f "$id.eqy" > eqy.log 2>&1)
rc=$?
tail -n 5 "$out/eqy.log"
if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$out/eqy.log"; then
  echo "$id: equivalent at the ports of $top"
  exit 0
fi
echo "$id: not proved (exit code $rc), see $out/eqy.log"
exit 1
