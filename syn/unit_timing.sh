#!/bin/bash
# Unit synthesis and slow-corner timing at 425 MHz on ASAP7
# usage: syn/unit_timing.sh <unit> [file list] [build folder]
# The file list defaults to rtl/<unit>/<unit>.f and the report goes to
# <build folder>/timing_<unit>/ (default build/timing_<unit>/).
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 <unit> [file list] [build folder]" >&2
  exit 2
fi

unit=$1
shift
file_list=rtl/$unit/$unit.f
if [ $# -gt 0 ] && [[ $1 == *.f ]]; then
  file_list=$1
  shift
fi
build=${1:-build}
root=$(cd "$(dirname "$0")/.." && pwd)
case $build in
  /*) out=$build/timing_$unit ;;
  *) out=$root/$build/timing_$unit ;;
esac
platform=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}/platforms/asap7/lib/NLDM

for tool in yosys sta; do
  command -v $tool > /dev/null || { echo "unit_timing: $tool not found" >&2; exit 1; }
done

mkdir -p "$out/lib"
cd "$root"
[ -s "$file_list" ] || { echo "unit_timing: file list $file_list not found" >&2; exit 1; }

# Slow-corner RVT cells, unpacked once for ABC
cell_libs=""
for name in AO OA SIMPLE INVBUF; do
  packed=$(ls "$platform"/asap7sc7p5t_${name}_RVT_SS_nldm_*.lib.gz)
  plain=$out/lib/$(basename "$packed" .gz)
  [ -s "$plain" ] || zcat "$packed" > "$plain"
  cell_libs="$cell_libs $plain"
done
seq_lib=$(ls "$platform"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
cell_libs="$cell_libs $seq_lib"

# Common leaves with the RAM wrappers swapped for their black boxes
sources=""
while read -r file; do
  [ -z "$file" ] && continue
  case $file in
    */cnk_ram_1p.sv) sources="$sources syn/cnk_ram_1p_bb.sv" ;;
    */cnk_ram_2p.sv) sources="$sources syn/cnk_ram_2p_bb.sv" ;;
    *) sources="$sources $file" ;;
  esac
done < rtl/common/common.f
case " $sources " in
  *" rtl/common/cnk_pkg.sv "*) ;;
  *) sources="rtl/common/cnk_pkg.sv $sources" ;;
esac
while read -r file; do
  [ -z "$file" ] && continue
  sources="$sources $file"
done < "$file_list"

export UNIT_TOP=cnk_$unit
export UNIT_OUT=$out
export UNIT_SOURCES=$sources
export UNIT_CELL_LIBS=$cell_libs
export UNIT_SEQ_LIB=$seq_lib
export UNIT_RAM_LIBS="$root/syn/cnk_ram_1p_bb.lib $root/syn/cnk_ram_2p_bb.lib"
export UNIT_SDC=$root/syn/unit.sdc
export TMPDIR=${TMPDIR:-/tmp}

# Units whose report also gets cells per submodule
hier_stat=""
case $unit in
  rev) hier_stat=1 ;;
esac
export UNIT_HIER_STAT=$hier_stat

yosys -q -l "$out/synth.log" -c syn/unit_synth.tcl
sta -no_init -no_splash -exit syn/unit_sta.tcl > "$out/sta.log" 2>&1

# Every report section must be there
for report in synth_check.txt synth_stat.txt sta_paths.txt sta_summary.txt; do
  [ -s "$out/$report" ] || { echo "unit_timing: $report missing" >&2; exit 1; }
done
if grep -q -i "^error" "$out/sta.log"; then
  echo "unit_timing: sta reported errors, see $out/sta.log" >&2
  exit 1
fi
grep -q "^wns_ps" "$out/sta_summary.txt" || { echo "unit_timing: no slack figure" >&2; exit 1; }

# Cells of the unit and of each of its direct submodules. The names come from
# the design hierarchy table of Yosys, where the indent of a name gives its
# depth, and the totals are summed here from the local count of every module
# below the instance, because the table's own totals leave out submodules.
if [ -n "$hier_stat" ]; then
  [ -s "$out/synth_hier_stat.txt" ] || { echo "unit_timing: synth_hier_stat.txt missing" >&2; exit 1; }
  awk 'function path_of(name) { return index(name, "$") ? substr(name, index(name, "$") + 1) : name }
       /^=== design hierarchy ===/ { section = ""; table = 1; next }
       /^=== .* ===$/ { section = $2; next }
       section != "" && NF == 3 && $3 == "cells" && !(section in local) { local[section] = $1 }
       table && /Count including submodules/ { rows = 1; next }
       rows && /^ *\|/ { next }
       rows && NF == 0 { rows = 0; table = 0; next }
       rows && NF == 3 {
         rest = substr($0, index($0, " " $2 " ") + length($2) + 2)
         if (length(rest) == length($3)) order[++count] = $3
       }
       END {
         if (count == 0) exit 1
         for (row = 1; row <= count; row++) {
           base = path_of(order[row])
           total = 0
           for (name in local) {
             path = path_of(name)
             if (row == 1 || path == base || index(path, base ".") == 1) total += local[name]
           }
           label = order[row]
           sub(/\$[^.]*\./, " ", label)
           printf "cells %s %d\n", label, total
         }
       }' "$out/synth_hier_stat.txt" > "$out/synth_hier_cells.txt" \
    || { echo "unit_timing: no cells per submodule" >&2; exit 1; }
  cat "$out/synth_hier_cells.txt"
fi
cat "$out/sta_summary.txt"

# Pass rule: no negative setup slack at 2353 ps. A value that does not parse
# fails, and a minus sign fails even where the rounding prints -0.0.
wns=$(awk '$1 == "wns_ps" { print $2 }' "$out/sta_summary.txt")
[[ $wns =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "unit_timing: slack figure '$wns' does not parse" >&2; exit 1; }
if [[ $wns == -* ]]; then
  echo "unit_timing: cnk_$unit fails setup, worst slack $wns ps at 2353 ps" >&2
  exit 1
fi
echo "unit_timing: cnk_$unit meets setup at 2353 ps"
