#!/usr/bin/env bash
# Gate-level checks of the synthesized sensor-port netlist (vg_tsn_mac_sensor); make pnr runs
# them on the netlist of its own synthesis.
# Usage: syn/run_gls.sh [netlist] [work dir] [source copy]
#   netlist default: build/syn/sensor/results/asap7/vg_tsn_mac_sensor/base/1_2_yosys.v
#   (from make synth CFG=sensor); work dir default: build/syn/sensor_gls; source copy: the
#   copy of rtl/ that the netlist was synthesized from (default build/syn/sensor/src).
# 1. Icarus Verilog: syn/tb_vg_gls_reset.v, every register from X, through reset; every control
#    output must be known afterwards (GLS RESET PASSED).
# 2. Verilator: the top-level test sensor_loopback_10g (tb_vg_top, CFG=1, seed 1) with the
#    netlist in place of the RTL sensor wrapper; the other configurations' RTL is compiled only
#    to resolve the testbench's unused generate branches, and the bound checkers, which bind to
#    RTL modules, are left out. Passes on TEST PASSED with no failure line.
# Cells: the platform's ASAP7 RVT Verilog models, except that Verilator gets the sequential
# cells from syn/asap7_seq_models.v (the platform's table model of the flop with asynchronous
# set and reset races there); SRAM macros: rtl/common/tech/sim (of the source copy).
# Exits non-zero if a tool, file or result is missing, a build fails or a check fails.
set -u -o pipefail
cd "$(dirname "$0")/.." || exit 2
root=$PWD
: "${FLOW_HOME:?FLOW_HOME is not set (OpenROAD flow scripts, for the ASAP7 cell models)}"
netlist="${1:-$root/build/syn/sensor/results/asap7/vg_tsn_mac_sensor/base/1_2_yosys.v}"
work="${2:-$root/build/syn/sensor_gls}"
src="${3:-$root/build/syn/sensor/src}"
for tool in iverilog vvp verilator make stdbuf; do
  command -v "$tool" > /dev/null || { echo "FAIL gls: $tool not found"; exit 1; }
done
[ -s "$netlist" ] || { echo "FAIL gls: no netlist $netlist"; exit 1; }
grep -q '^module vg_tsn_mac_sensor(' "$netlist" ||
  { echo "FAIL gls: $netlist has no module vg_tsn_mac_sensor"; exit 1; }
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
comb_models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v)
cell_models=("${comb_models[@]}" "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v)
vl_cell_models=("${comb_models[@]}" "$root/syn/asap7_seq_models.v")
for f in "${cell_models[@]}" "${vl_cell_models[@]}"; do
  [ -s "$f" ] || { echo "FAIL gls: no cell model $f"; exit 1; }
done
[ -f "$src/rtl/vg_tsn_mac.f" ] || { echo "FAIL gls: no source copy $src/rtl"; exit 1; }
mapfile -t macro_models < <(grep -v '^[[:space:]]*\(//\|#\|$\)' \
  "$src/rtl/common/tech/sim/sim_models.f" | sed "s|^|$src/|")
mkdir -p "$work"
fail=0

# 1. Reset from X under Icarus.
log="$work/reset_x.log"
echo "INFO gls: $(date -u '+%H:%M UTC') Icarus reset check, log $log"
if ! iverilog -g2005 -o "$work/reset_x.vvp" -s tb_vg_gls_reset syn/tb_vg_gls_reset.v \
    "$netlist" "${macro_models[@]}" "${cell_models[@]}" > "$work/reset_x_build.log" 2>&1; then
  tail -n 20 "$work/reset_x_build.log"
  echo "FAIL gls: Icarus build failed ($work/reset_x_build.log)"
  fail=1
elif ! timeout 3600 vvp -n "$work/reset_x.vvp" > "$log" 2>&1; then
  tail -n 20 "$log"
  echo "FAIL gls: Icarus run failed or timed out ($log)"
  fail=1
elif ! grep -q '^GLS RESET PASSED$' "$log" || grep -q -E 'FAILED|^ERROR' "$log"; then
  grep -m 12 -E 'FAILED|^ERROR|^INFO' "$log"
  echo "FAIL gls: control outputs unknown after reset ($log)"
  fail=1
else
  grep '^INFO' "$log"
  echo "PASS gls: reset from X, every control output known"
fi

# 2. One top-level test on the netlist under Verilator.
test=sensor_loopback_10g
seed=1
files=$(make -s --no-print-directory print-var VAR="${test}_FILES")
args=$(make -s --no-print-directory print-var VAR="${test}_ARGS")
plusargs=$(make -s --no-print-directory print-var VAR="${test}_PLUSARGS")
if [ -z "$files" ]; then
  echo "FAIL gls: test $test is not registered"
  exit 1
fi
# RTL (from the source copy) of everything but the sensor wrapper; no bound checkers. The -f
# lists are read at every depth, as in syn/config_common.mk.
rtl_files=$(cd "$src" && awk 'function rd(f, l) {
    while ((getline l < f) > 0) {
      if (l ~ /^[ \t]*-f[ \t]/) { sub(/^[ \t]*-f[ \t]+/, "", l); sub(/[ \t]+$/, "", l); rd(l) }
      else if (l !~ /^[ \t]*(-|\/\/|#|$)/) print l }
    close(f) } BEGIN { rd("rtl/vg_tsn_mac.f") }' | grep -v '^rtl/top/vg_tsn_mac_sensor\.v$' |
  sed "s|^|$src/|")
tb_files=$(printf '%s\n' $files | grep -v -E '^(-f|rtl/.*\.f|dv/sva/.*)$')
bdir="$work/top_test"
mkdir -p "$bdir"
echo "INFO gls: $(date -u '+%H:%M UTC') Verilator build of $test on the netlist," \
  "log $bdir/build.log"
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique \
    -I"$src/rtl/include" -Idv -Idv/sva -Idv/agents -Idv/model -Idv/scoreboard -Idv/env \
    --top-module tb_vg_top -Mdir "$bdir/obj" -o Vtb_vg_top -j 2 $args \
    $rtl_files "$netlist" "${macro_models[@]}" "${vl_cell_models[@]}" $tb_files \
    > "$bdir/build.log" 2>&1; then
  tail -n 30 "$bdir/build.log"
  echo "FAIL gls: Verilator build failed ($bdir/build.log)"
  exit 1
fi
log="$bdir/run_seed${seed}.log"
echo "INFO gls: $(date -u '+%H:%M UTC') running $test seed $seed on the netlist, log $log"
# shellcheck disable=SC2086
# Line-buffered, so that a run stopped by the time limit leaves its log.
timeout 7200 stdbuf -oL -eL "$bdir/obj/Vtb_vg_top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +seed="$seed" $plusargs > "$log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" &&
    ! grep -q -E "TEST FAILED|%Error|Assertion failed" "$log"; then
  echo "PASS gls: $test seed $seed on the netlist"
else
  grep -m 5 -E "TEST FAILED|%Error|Assertion failed|ERROR" "$log"
  echo "FAIL gls: $test seed $seed on the netlist, rc $rc ($log)"
  fail=1
fi
[ "$fail" -eq 0 ]
