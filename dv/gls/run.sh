#!/bin/bash
# Gate-level simulation of the netlists of make synth: reset from X and three jobs
# usage: dv/gls/run.sh <synth folder> <output folder>
# GLS_MEM_KB caps the virtual memory of the whole-netlist build,
# GLS_RUN_MEM_KB that of each run on it and of cnk_dsi alone, and
# GLS_SMALL_MEM_KB that of the RTL and the other single-unit steps. The
# defaults are those of the Makefile.
set -euo pipefail

synth=${1:?usage: run.sh <synth folder> <output folder>}
out=${2:?usage: run.sh <synth folder> <output folder>}
mem_kb=${GLS_MEM_KB:-19000000}
run_kb=${GLS_RUN_MEM_KB:-9500000}
small_kb=${GLS_SMALL_MEM_KB:-3500000}
jobs=${GLS_JOBS:-2}
root=$(cd "$(dirname "$0")/../.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}/platforms/asap7/verilog/stdcell
python=${PYTHON:-python3}

units="sgm dsi cost rev post sel rect mesh rdma wdma safe csr"
xcheck_cycles=64
max_cycles=20000

# Units reset from X on their own, with the outputs that count as control:
# first the three that drive the control ports of cnk_top, then the others.
# The valid of a bundle is the top bit of each lane's struct (o_rwin/2), and
# cnk_dsi needs the cap of a whole-netlist run.
unit_controls="csr:o_pready,o_pslverr,o_irq rdma:o_arvalid,o_rready wdma:o_awvalid,o_wvalid,o_bready
  safe:o_busy,o_clear,o_halted,o_head_pop,o_idle,o_start,o_stat_push,o_stop_issue,o_ecc_event
  mesh:o_bounds_valid,o_pos_valid rect:o_bounds_ready,o_pix_valid,o_pos_ready
  cost:o_left_ready,o_right_ready,o_feat_valid post:o_opix_valid,o_credit
  sel:o_disp/1,o_rwin/2 sgm:o_sgm/1,o_wb/2 dsi:o_dsi/1,o_feat_ready
  rev:o_credit,o_burst_valid,o_beat_valid,o_rec_mismatch"
large_units="dsi"

fail() {
  echo "gls: $*" >&2
  exit 1
}

# Tools, netlists and models
for tool in iverilog vvp verilator "$python"; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
netlists=$synth/top/cnk_top.v
for unit in $units; do
  netlists="$netlists $synth/$unit/cnk_${unit}_repaired.v"
done
for netlist in $netlists; do
  [ -s "$netlist" ] || fail "netlist $netlist not found, run make synth first"
done
cell_models=$(ls "$cells"/asap7sc7p5t_*_RVT_*.v 2> /dev/null || true)
[ -n "$cell_models" ] || fail "no RVT cell models in $cells"
[ -s "$cells/empty.v" ] || fail "$cells/empty.v not found"
macro_list=$root/dv/tb/macros/macros.f
[ -s "$macro_list" ] || fail "$macro_list not found"
macro_models=$(sed -e 's/#.*//' -e '/^\s*$/d' -e "s|^|$root/|" "$macro_list")
for model in $macro_models; do
  [ -s "$model" ] || fail "macro model $model not found"
done

# Every cell and macro of the linked design must have a model
mkdir -p "$out"
rm -f "$out"/*.time "$out"/*.log
: > "$out/instances.txt"
for unit in $units; do
  copies=$(grep -c -E "^\s+cnk_$unit \S+ \(" "$synth/top/cnk_top.v" || true)
  [ "$copies" -ge 1 ] || fail "cnk_top has no instance of cnk_$unit"
  grep -oE '^\s+[A-Za-z][A-Za-z0-9_]* \S+ +\(' "$synth/$unit/cnk_${unit}_repaired.v" \
    | awk -v copies="$copies" '{count[$1] += copies} END {for (type in count) print type, count[type]}' \
    >> "$out/instances.txt"
done
missing=0
for type in $(awk '{print $1}' "$out/instances.txt" | sort -u); do
  if ! grep -q -E "^\s*module $type\b" $cell_models "$cells/empty.v" $macro_models; then
    echo "gls: no model of $type" >&2
    missing=1
  fi
done
[ $missing -eq 0 ] || fail "models missing"
total_cells=$(awk '$1 !~ /^fake/ {sum += $2} END {print sum}' "$out/instances.txt")
total_macros=$(awk '$1 ~ /^fake/ {sum += $2} END {print sum + 0}' "$out/instances.txt")
echo "gls: linked design of $total_cells standard cells and $total_macros macros"

# Wide internal wires split bit by bit, because Icarus links them in a time
# that grows with the square of their width
mkdir -p "$out/netlists"
split_netlists=$synth/top/cnk_top.v
for unit in $units; do
  "$python" "$root/dv/gls/split_wires.py" "$synth/$unit/cnk_${unit}_repaired.v" \
    "$out/netlists/cnk_$unit.v" | sed "s|$synth/||; s|^|gls: |" || fail "no split netlist of cnk_$unit"
  split_netlists="$split_netlists $out/netlists/cnk_$unit.v"
done

report_time() {
  local name=$1 file=$2
  local wall peak
  wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$file")
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$file")
  [ -n "$wall" ] && [ -n "$peak" ] || fail "no time figures in $file"
  echo "gls: $name took $wall, peak $((peak / 1024)) MB"
}

verdict() {
  local name=$1 log=$2
  if grep -q "TEST FAILED\|ERROR" "$log" || ! grep -q "TEST PASSED" "$log"; then
    grep -m 12 "ERROR\|TEST FAILED" "$log" | sed 's/^/gls:   /' || true
    echo "gls: $name FAILED, see $log"
    return 1
  fi
  grep -h "TEST PASSED" "$log" | sed 's/^/gls:   /'
  echo "gls: $name passed"
}

# A step starts only when its cap fits in the memory available at that
# moment. Memory is not watched after the start, so a layout that grows
# during the step can still run the machine out of memory.
fits() {
  local name=$1 cap=$2 free_kb
  free_kb=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
  if [ "$free_kb" -lt "$cap" ]; then
    echo "gls: $name FAILED, not run: $((free_kb / 1024)) MB available, its cap is $((cap / 1024)) MB"
    return 1
  fi
  echo "gls: $((free_kb / 1024)) MB available before $name"
}

status=0

# Test vectors of the three jobs from the reference model: the smallest
# four-path, eight-path and 384-level jobs
jobs_list="vectors:gls:16x1_at_64_levels vectors_eight:gls_eight:16x2_at_64_levels,_eight-path
  vectors_coarse:gls_coarse:32x2_at_384_levels"
for entry in $jobs_list; do
  IFS=: read -r folder case name <<< "$entry"
  "$python" "$root/dv/tests/gen_top.py" --case "$case" --seed 1 --out "$out/$folder" > "$out/$folder.log" \
    || fail "the generator failed, see $out/$folder.log"
done

# The bench and the vectors on the RTL, in Verilator
rtl_files=$(
  expand() {
    while read -r line; do
      case $line in
        "-f "*) expand < "$root/${line#-f }" ;;
        "") ;;
        *) echo "$root/$line" ;;
      esac
    done
  }
  expand < "$root/rtl/cnk_top.f"
)
if fits "the RTL build" "$small_kb" && (
  ulimit -v "$small_kb"
  /usr/bin/time -v -o "$out/rtl_build.time" \
    verilator --binary --timing -j "$jobs" --top-module tb_gls -Wno-fatal -Wno-lint -Wno-style \
    -CFLAGS -O1 --Mdir "$out/rtl" -o Vtb_gls $rtl_files "$root/dv/gls/tb_gls.sv"
) > "$out/rtl_build.log" 2>&1; then
  report_time "RTL build in Verilator" "$out/rtl_build.time"
  for entry in $jobs_list; do
    IFS=: read -r folder case name <<< "$entry"
    "$out/rtl/Vtb_gls" +vectors="$out/$folder" +max_cycles=$max_cycles > "$out/rtl_$folder.log" 2>&1 || true
    verdict "job ${name//_/ } on the RTL in Verilator" "$out/rtl_$folder.log" || status=1
  done
else
  echo "gls: RTL build in Verilator FAILED, see $out/rtl_build.log"
  status=1
fi

# Icarus build of the whole linked netlist and the bench
whole=0
if ! fits "the Icarus build of the whole netlist" "$mem_kb"; then
  status=1
elif ! (
  ulimit -v "$mem_kb"
  /usr/bin/time -v -o "$out/icarus_build.time" \
    iverilog -g2012 -s tb_gls -o "$out/tb_gls.vvp" "$root/dv/gls/tb_gls.sv" $split_netlists \
    $macro_models $cell_models "$cells/empty.v"
) > "$out/icarus_build.log" 2>&1; then
  status=1
  grep -v "sorry: ifnone" "$out/icarus_build.log" | tail -3 | sed 's/^/gls:   /'
  echo "gls: Icarus build of the whole netlist FAILED under a cap of $((mem_kb / 1024)) MB"
  report_time "Icarus build of the whole netlist" "$out/icarus_build.time"
else
  whole=1
  report_time "Icarus build of the whole netlist" "$out/icarus_build.time"
fi

# Reset from X of the whole netlist in Icarus
if [ $whole -eq 0 ]; then
  echo "gls: reset from X of the whole netlist FAILED, not run without its Icarus build"
elif fits "the reset from X" "$run_kb"; then
  (
    ulimit -v "$run_kb"
    /usr/bin/time -v -o "$out/xcheck.time" \
      vvp -n "$out/tb_gls.vvp" +reset_cycles=1 +xcheck_cycles=$xcheck_cycles +max_cycles=1000
  ) > "$out/xcheck.log" 2>&1 || true
  report_time "reset from X in Icarus" "$out/xcheck.time"
  verdict "reset from X of the whole netlist in Icarus" "$out/xcheck.log" || status=1
else
  status=1
fi

# Reset from X of each unit that drives a control port of cnk_top, alone
set -f
for entry in $unit_controls; do
  unit=${entry%%:*}
  controls=${entry#*:}
  cap=$small_kb
  case " $large_units " in
    *" $unit "*) cap=$run_kb ;;
  esac
  "$python" "$root/dv/gls/unit_bench.py" --netlist "$synth/$unit/cnk_${unit}_repaired.v" \
    --module "cnk_$unit" --control "$controls" --out "$out/tb_$unit.sv" \
    || fail "no bench for cnk_$unit"
  if ! fits "the build of cnk_$unit" "$cap"; then
    status=1
    continue
  fi
  if ! (
    ulimit -v "$cap"
    /usr/bin/time -v -o "$out/${unit}_build.time" \
      iverilog -g2012 -s tb_gls_unit -o "$out/$unit.vvp" "$out/tb_$unit.sv" \
      "$out/netlists/cnk_$unit.v" $macro_models $cell_models "$cells/empty.v"
  ) > "$out/${unit}_build.log" 2>&1; then
    echo "gls: Icarus build of cnk_$unit FAILED, see $out/${unit}_build.log"
    status=1
    continue
  fi
  (
    ulimit -v "$cap"
    /usr/bin/time -v -o "$out/${unit}_xcheck.time" \
      vvp -n "$out/$unit.vvp" +reset_cycles=1 +check_cycles=$xcheck_cycles
  ) > "$out/${unit}_xcheck.log" 2>&1 || true
  report_time "cnk_$unit alone, build" "$out/${unit}_build.time"
  report_time "cnk_$unit alone, reset from X" "$out/${unit}_xcheck.time"
  verdict "reset from X of cnk_$unit alone in Icarus" "$out/${unit}_xcheck.log" || status=1
done
set +f

# Each job on the whole netlist, in Icarus. Verilator is not used on the
# netlists, because it simulates the flop model of the cells with a race.
for entry in $jobs_list; do
  IFS=: read -r folder case name <<< "$entry"
  name=${name//_/ }
  if [ $whole -eq 0 ]; then
    echo "gls: job $name FAILED, not run without the Icarus build of the whole netlist"
    status=1
  elif fits "the job $name" "$run_kb"; then
    (
      ulimit -v "$run_kb"
      /usr/bin/time -v -o "$out/job_$folder.time" \
        vvp -n "$out/tb_gls.vvp" +vectors="$out/$folder" +max_cycles=$max_cycles
    ) > "$out/job_$folder.log" 2>&1 || true
    report_time "job $name in Icarus" "$out/job_$folder.time"
    verdict "job $name in Icarus" "$out/job_$folder.log" || status=1
  else
    status=1
  fi
done

[ $status -eq 0 ] && echo "gls: passed" || echo "gls: FAILED"
exit $status
