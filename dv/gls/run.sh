#!/bin/bash
# Gate-level simulation of the netlists of make synth: reset from X and one job
# usage: dv/gls/run.sh <synth folder> <output folder>
# GLS_MEM_KB caps the virtual memory of each simulator step, GLS_JOB_SIM picks
# the simulator of the job (icarus or verilator).
set -euo pipefail

synth=${1:?usage: run.sh <synth folder> <output folder>}
out=${2:?usage: run.sh <synth folder> <output folder>}
mem_kb=${GLS_MEM_KB:-7000000}
job_sim=${GLS_JOB_SIM:-icarus}
jobs=${GLS_JOBS:-2}
root=$(cd "$(dirname "$0")/../.." && pwd)
cells=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}/platforms/asap7/verilog/stdcell
python=${PYTHON:-python3}

units="sgm dsi cost post sel rect mesh rdma wdma safe csr"
xcheck_cycles=64
max_cycles=20000

fail() {
  echo "gls: $*" >&2
  exit 1
}

# Tools, netlists and models
for tool in iverilog vvp "$python"; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
if [ "$job_sim" = verilator ]; then
  command -v verilator > /dev/null || fail "verilator not found"
elif [ "$job_sim" != icarus ]; then
  fail "GLS_JOB_SIM must be icarus or verilator, not $job_sim"
fi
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

# Every cell and macro of the netlists must have a model
mkdir -p "$out"
cat $netlists | grep -oE '^\s+[A-Za-z][A-Za-z0-9_]* \\?[^ ]+ \(' | awk '{print $1}' | sort | uniq -c \
  > "$out/cell_types.txt"
missing=0
while read -r count type; do
  case $type in
    cnk_*) continue ;;
  esac
  if ! grep -q -E "^\s*module $type\b" $cell_models "$cells/empty.v" $macro_models; then
    echo "gls: no model of $type ($count instances)" >&2
    missing=1
  fi
done < "$out/cell_types.txt"
[ $missing -eq 0 ] || fail "models missing"
total_cells=$(awk '$2 !~ /^cnk_/ && $2 !~ /^fake/ {sum += $1} END {print sum}' "$out/cell_types.txt")
total_macros=$(awk '$2 ~ /^fake/ {sum += $1} END {print sum + 0}' "$out/cell_types.txt")
echo "gls: $total_cells cell and $total_macros macro instances in the unit netlists"

# Test vectors of the job from the reference model
"$python" "$root/dv/tests/gen_top.py" --case gls --seed 1 --out "$out/vectors" > "$out/vectors.log" \
  || fail "the generator failed, see $out/vectors.log"

# Icarus build of the linked netlist and the bench
free -g | head -2 | tail -1 | awk '{print "gls: " $7 " GB available before the Icarus build"}'
(
  ulimit -v "$mem_kb"
  /usr/bin/time -v -o "$out/icarus_build.time" \
    iverilog -g2012 -s tb_gls -o "$out/tb_gls.vvp" "$root/dv/gls/tb_gls.sv" $netlists \
    $macro_models $cell_models "$cells/empty.v"
) > "$out/icarus_build.log" 2>&1 || fail "Icarus build failed, see $out/icarus_build.log"

report_time() {
  local name=$1 file=$2
  local wall peak
  wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$file")
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$file")
  [ -n "$wall" ] && [ -n "$peak" ] || fail "no time figures in $file"
  echo "gls: $name took $wall, peak $((peak / 1024)) MB"
}
report_time "Icarus build" "$out/icarus_build.time"

verdict() {
  local name=$1 log=$2
  if grep -q "TEST FAILED\|ERROR" "$log" || ! grep -q "TEST PASSED" "$log"; then
    grep -m 12 "ERROR\|TEST FAILED" "$log" >&2 || true
    echo "gls: $name FAILED, see $log"
    return 1
  fi
  echo "gls: $name passed"
}

# Reset from X in Icarus
status=0
(
  ulimit -v "$mem_kb"
  /usr/bin/time -v -o "$out/xcheck.time" \
    vvp -n "$out/tb_gls.vvp" +reset_cycles=1 +xcheck_cycles=$xcheck_cycles +max_cycles=1000
) > "$out/xcheck.log" 2>&1 || true
report_time "reset from X in Icarus" "$out/xcheck.time"
verdict "reset from X in Icarus" "$out/xcheck.log" || status=1

# One job on the netlist
if [ "$job_sim" = icarus ]; then
  (
    ulimit -v "$mem_kb"
    /usr/bin/time -v -o "$out/job.time" \
      vvp -n "$out/tb_gls.vvp" +vectors="$out/vectors" +max_cycles=$max_cycles
  ) > "$out/job.log" 2>&1 || true
else
  (
    ulimit -v "$mem_kb"
    /usr/bin/time -v -o "$out/verilator_build.time" \
      verilator --binary --timing -j "$jobs" --top-module tb_gls -Wno-fatal -Wno-lint -Wno-style \
      -Wno-SPECIFYIGN -CFLAGS -O1 --Mdir "$out/verilator" -o Vtb_gls \
      "$root/dv/gls/tb_gls.sv" $netlists $macro_models $cell_models "$cells/empty.v"
  ) > "$out/verilator_build.log" 2>&1 || fail "Verilator build failed, see $out/verilator_build.log"
  report_time "Verilator build" "$out/verilator_build.time"
  (
    ulimit -v "$mem_kb"
    /usr/bin/time -v -o "$out/job.time" \
      "$out/verilator/Vtb_gls" +vectors="$out/vectors" +max_cycles=$max_cycles
  ) > "$out/job.log" 2>&1 || true
fi
report_time "job in $job_sim" "$out/job.time"
verdict "job 16x1 at 64 levels in $job_sim" "$out/job.log" || status=1
grep -h "TEST PASSED\|cycles per second" "$out/xcheck.log" "$out/job.log" | sed 's/^/gls: /' || true
exit $status
