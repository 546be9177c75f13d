#!/usr/bin/env bash
# make pnr: the OpenROAD flow on the sensor-port configuration, whole or unit by unit.
# 1. Unless PNR_GLS=0: the flow's synthesis of vg_tsn_mac_sensor, its cell count and the
#    gate-level checks of that netlist (syn/run_gls.sh: reset from X in Icarus, one top-level
#    test in Verilator). The requirements allow one layout of the whole design up to 40,000
#    cells and ask for layout unit by unit past that; up to 40,000 the whole design is the one
#    block laid out (config_sensor.mk), past it the units of BLOCKS are.
# 2. Each block of BLOCKS (default: every unit, smallest first), one after the other: the unit
#    vg_<block> synthesized out of context with the sensor port's parameters and laid out as its
#    own block from syn/config_unit.mk and syn/vg_tsn_mac.sdc (floorplan, macro placement with
#    their halo, placement, CTS, global and detailed route, finish), then the sign-off checks
#    on the routed block: every signal net routed, no detailed-route DRC violation, no
#    negative setup or hold slack at WC and BC (OpenROAD with the extracted SPEF, propagated
#    clocks, recovery and removal checks on), every port delay set, no unconstrained endpoint.
#    A block whose netlist has more than PNR_MAX_CELLS cells (default 30,000: about one hour of
#    routing and 9 GB here) is not laid out, and fails.
# 3. syn/pnr_table.py: one table of every block's figures; a missing report or line fails it.
# Usage: BLOCKS="rxra txmm" NUM_CORES=3 PNR_GLS=0 syn/run_pnr.sh  (make pnr passes them on).
# Outputs: build/syn/pnr/ (src/: the copy of rtl/ and syn/ that every block reads, with the
# commit and git status in src_commit.txt, src_status.txt; <block>/: the flow's WORK_HOME,
# signoff.rpt, time.txt). Prints METRIC lines; exits non-zero if a flow step fails or a check
# of any block is unmet or cannot run (the other blocks still run).
set -u -o pipefail
cd "$(dirname "$0")/.." || exit 2
root=$PWD
: "${FLOW_HOME:?FLOW_HOME is not set (OpenROAD flow scripts)}"
for tool in yosys openroad make python3; do
  command -v "$tool" > /dev/null || { echo "FAIL pnr: $tool not found"; exit 1; }
done
# Every unit of the top level, smallest first by the sensor port's unit table (make synth
# CFG=sensor). A unit of the RTL (syn/rtl_units.py) without a block here, or a block that is
# no unit, fails make pnr before any block runs.
all_blocks="pwr txmm rxmac rxra txfr pcs_tx txq stats rxcls tsu pcs_rx tsel psfp"
units=$(python3 syn/rtl_units.py .) || { echo "FAIL pnr: $units"; exit 1; }
for u in $units; do
  case " $all_blocks " in
    *" $u "*) ;;
    *)
      echo "FAIL pnr: unit $u of rtl/top/vg_tsn_mac.v has no block (blocks: $all_blocks)"
      exit 1
      ;;
  esac
done
for b in $all_blocks; do
  grep -q -x "$b" <<< "$units" || {
    echo "FAIL pnr: block $b is no unit of rtl/top/vg_tsn_mac.v (units: $(echo $units))"
    exit 1
  }
done
# Sub-unit blocks, <block>:<unit>: modules inside a unit that is past one layout run, each laid
# out on its own (the stages of the BASE-R FEC decoder of pcs_rx; pcs_rx's other logic is not
# one of them). make pnr runs them after the units.
sub_blocks="fec_dec_lock:pcs_rx fec_dec_syn:pcs_rx fec_dec_align:pcs_rx fec_dec_trap:pcs_rx
  fec_dec_out:pcs_rx"
for sb in $sub_blocks; do
  grep -q -x "${sb#*:}" <<< "$units" ||
    { echo "FAIL pnr: sub-unit block ${sb%%:*} is in no unit of the RTL (${sb#*:})"; exit 1; }
  all_blocks="$all_blocks ${sb%%:*}"
done
blocks="${BLOCKS:-$all_blocks}"
cores="${NUM_CORES:-3}"
gls="${PNR_GLS:-1}"
max_cells="${PNR_MAX_CELLS:-30000}"
# BLOCKS is also a variable of the flow's own Makefile (its hierarchical flow): neither it nor
# the command line of make pnr (MAKEFLAGS) may reach the flow's make.
unset BLOCKS MAKEFLAGS MFLAGS MAKELEVEL
for b in $blocks; do
  case " $all_blocks " in
    *" $b "*) ;;
    *) echo "FAIL pnr: unknown block $b (blocks: $all_blocks)"; exit 1 ;;
  esac
done
pnr="$root/build/syn/pnr"
src="$pnr/src"
mkdir -p "$pnr"
rm -rf "$src"
mkdir -p "$src"
cp -a "$root/rtl" "$root/syn" "$src/"
git -C "$root" rev-parse HEAD > "$pnr/src_commit.txt" 2> /dev/null
git -C "$root" status --short -- rtl syn > "$pnr/src_status.txt" 2> /dev/null
fail=0

# The flow command of one block: flow settings, work folder, extra make variables.
flow_cmd() {
  local config=$1 work=$2
  shift 2
  printf '%s\n' '# Written by syn/run_pnr.sh: keep the replicated enable-flop copies apart.' \
    'setattr -mod -set keep_hierarchy 1 vg_*_en_flop*' > "$work/keep_hierarchy.tcl"
  flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$config" "VG_ROOT=$src" "WORK_HOME=$work"
    "SYNTH_CANONICALIZE_TCL=$work/keep_hierarchy.tcl" "NUM_CORES=$cores" "$@")
}

# Sign-off script (OpenROAD, loaded through the flow): per corner and clock the worst setup and
# hold slack, per corner the total negative slack, the routed-net count, cells and area.
write_signoff_tcl() {
  cat << 'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
set b $::env(VG_PNR_NAME)
puts "SECTION check_setup"
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops
puts "SECTION routed_nets"
set unrouted 0
set signal 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] != "SIGNAL"} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr signal
  if {[$net getWire] == "NULL"} { incr unrouted }
}
puts "METRIC pnr_${b}_signal_nets $signal"
puts "METRIC pnr_${b}_unrouted_nets $unrouted"
puts "SECTION timing"
# Worst slack per corner (scene) and clock, setup (max) and hold (min), over every path that
# ends at a register or port of that clock (crossings and recovery or removal included); no
# path is an error. TNS: the sum of the negative slacks, one path per endpoint.
foreach corner {WC BC} {
  set sc [get_scenes $corner]
  foreach clk [get_clocks *] {
    set cn [get_name $clk]
    foreach {mm tag} {max setup min hold} {
      set pes [find_timing_paths -scenes $sc -path_delay $mm -to $clk -group_path_count 1 \
        -sort_by_slack]
      if {[llength $pes] == 0} { error "no timed $mm path to clock $cn at corner $corner" }
      puts [format "METRIC pnr_%s_%s_%s_%s %.1f ps" $b $tag $corner $cn \
        [get_property [lindex $pes 0] slack]]
    }
  }
  foreach {mm tag} {max setup min hold} {
    set pes [find_timing_paths -scenes $sc -path_delay $mm -group_path_count 1 -sort_by_slack]
    if {[llength $pes] == 0} { error "no timed $mm path at corner $corner" }
    puts [format "METRIC pnr_%s_%s_%s %.1f ps" $b $tag $corner \
      [get_property [lindex $pes 0] slack]]
    set tns 0.0
    foreach pe [find_timing_paths -scenes $sc -path_delay $mm -group_path_count 100000 \
        -endpoint_path_count 1 -slack_max 0.0] {
      set tns [expr {$tns + [get_property $pe slack]}]
    }
    puts [format "METRIC pnr_%s_tns_%s_%s %.1f ps" $b $tag $corner $tns]
  }
  report_checks -path_delay max -scenes $sc -group_path_count 3 -digits 1
  report_checks -path_delay min -scenes $sc -group_path_count 3 -digits 1
}
puts "SECTION design"
set n 0
foreach c [get_cells *] { incr n }
puts "METRIC pnr_${b}_cells $n"
report_design_area
puts "SECTION end"
EOF
}

# Sign-off checks of one routed block on its report; prints its METRIC lines.
check_block() {
  local b=$1 work=$2 top=$3 rpt=$2/signoff.rpt bad=0 s drc n v m
  for s in check_setup routed_nets timing design end; do
    grep -q "^SECTION $s\$" "$rpt" || { echo "FAIL pnr $b: report section $s missing"; bad=1; }
  done
  # The last count of the detailed router is the one after its final iteration.
  drc=$(grep -o "Number of violations = [0-9]*" "$work/logs/asap7/${top}/base/5_2_route.log" \
    2> /dev/null | tail -n 1 | grep -o "[0-9]*$")
  if [ -z "$drc" ]; then
    echo "FAIL pnr $b: no DRC count in the detailed-route log"
    bad=1
  else
    echo "METRIC pnr_${b}_drc_violations $drc" | tee -a "$rpt"
    [ "$drc" -eq 0 ] || { echo "FAIL pnr $b: $drc detailed-route DRC violations"; bad=1; }
  fi
  n=$(grep -c -E 'Warning 440|STA-0440' "$rpt")
  [ "$n" -eq 0 ] || { echo "FAIL pnr $b: the SDC could not set $n port delays"; bad=1; }
  n=$(sed -n -E 's/.*There (are|is) ([0-9]+) unconstrained endpoints?.*/\2/p' "$rpt" | head -n 1)
  [ -z "$n" ] || { echo "FAIL pnr $b: $n unconstrained endpoints"; bad=1; }
  n=$(grep -c -E 'There (are|is) [0-9]+ (input|output) ports? missing' "$rpt")
  [ "$n" -eq 0 ] || { echo "FAIL pnr $b: ports without input or output delay"; bad=1; }
  grep "^METRIC pnr_${b}_" "$rpt"
  v=$(sed -n "s/^METRIC pnr_${b}_unrouted_nets //p" "$rpt")
  [ "${v:-x}" = "0" ] || { echo "FAIL pnr $b: unrouted nets: ${v:-not reported}"; bad=1; }
  for m in setup_WC hold_WC setup_BC hold_BC; do
    v=$(sed -n "s/^METRIC pnr_${b}_${m} \\([-0-9.]*\\) ps/\\1/p" "$rpt")
    if [ -z "$v" ]; then
      echo "FAIL pnr $b: worst ${m} slack not reported"
      bad=1
    elif awk -v v="$v" 'BEGIN { exit !(v < 0) }'; then
      echo "FAIL pnr $b: worst ${m} slack ${v} ps is negative"
      bad=1
    fi
  done
  return $bad
}

# One block: synthesis, cell limit, layout, sign-off. Arguments: name, flow settings, top module,
# extra make variables.
run_block() {
  local b=$1 config=$2 top=$3 work="$pnr/$1" t0 cells stat
  shift 3
  t0=$(date +%s)
  mkdir -p "$work"
  # A fresh run every time: earlier results would hide a changed file list behind time stamps.
  rm -rf "$work"/{results,logs,reports,objects} "$work/signoff.rpt" "$work/time.txt"
  cp "$pnr/src_commit.txt" "$pnr/src_status.txt" "$work/"
  flow_cmd "$config" "$work" "$@"
  echo "INFO pnr $b: $(date -u '+%Y-%m-%d %H:%M UTC') synthesis of ${top}, log $work/orfs_synth.log"
  if ! (cd "$work" && "${flow[@]}" synth) > "$work/orfs_synth.log" 2>&1; then
    echo "FAIL pnr $b: flow synthesis failed ($work/orfs_synth.log)"
    grep -E "ERROR|Error" "$work/orfs_synth.log" | head -n 20
    return 1
  fi
  stat="$work/reports/asap7/${top}/base/synth_stat.txt"
  cells=$(sed -n -E 's/^ +([0-9]+) +[^ ]+ +cells$/\1/p' "$stat" 2> /dev/null | tail -n 1)
  [ -n "$cells" ] || { echo "FAIL pnr $b: no cell count in $stat"; return 1; }
  echo "METRIC pnr_${b}_synth_cells $cells"
  if [ "$cells" -gt "$max_cells" ]; then
    echo "FAIL pnr $b: $cells cells, past the $max_cells that one layout run can do on this" \
      "machine; not laid out"
    echo "not_laid_out $cells" > "$work/time.txt"
    return 1
  fi
  echo "INFO pnr $b: $(date -u '+%H:%M UTC') layout, ${cores} cores, log $work/orfs_pnr.log"
  if ! (cd "$work" && "${flow[@]}" finish) > "$work/orfs_pnr.log" 2>&1; then
    echo "FAIL pnr $b: flow failed ($work/orfs_pnr.log)"
    grep -E "ERROR|Error" "$work/orfs_pnr.log" | head -n 20
    echo "flow_failed $(($(date +%s) - t0))" > "$work/time.txt"
    return 1
  fi
  echo "INFO pnr $b: $(date -u '+%H:%M UTC') flow finished; sign-off checks"
  write_signoff_tcl > "$work/signoff.tcl"
  if ! (cd "$work" && VG_PNR_NAME="$b" "${flow[@]}" run RUN_SCRIPT="$work/signoff.tcl" \
      RUN_LOG_NAME_STEM=signoff) > "$work/signoff.rpt" 2>&1; then
    echo "FAIL pnr $b: sign-off timing could not run ($work/signoff.rpt)"
    return 1
  fi
  echo "seconds $(($(date +%s) - t0))" > "$work/time.txt"
  check_block "$b" "$work" "$top"
  local rc=$?
  echo "INFO pnr $b: $(date -u '+%H:%M UTC') done in $(($(date +%s) - t0)) s;" \
    "report $work/signoff.rpt"
  return $rc
}

whole=0
if [ "$gls" != "0" ]; then
  work="$pnr/sensor_synth"
  mkdir -p "$work"
  rm -rf "$work"/{results,logs,reports,objects}
  flow_cmd "$src/syn/config_sensor.mk" "$work"
  top=vg_tsn_mac_sensor
  echo "INFO pnr: $(date -u '+%Y-%m-%d %H:%M UTC') flow synthesis of ${top}," \
    "log $work/orfs_synth.log"
  if ! (cd "$work" && "${flow[@]}" synth) > "$work/orfs_synth.log" 2>&1; then
    echo "FAIL pnr: flow synthesis of ${top} failed ($work/orfs_synth.log)"
    exit 1
  fi
  stat="$work/reports/asap7/${top}/base/synth_stat.txt"
  cells=$(sed -n -E 's/^ +([0-9]+) +[^ ]+ +cells$/\1/p' "$stat" 2> /dev/null | tail -n 1)
  [ -n "$cells" ] || { echo "FAIL pnr: no cell count in $stat"; exit 1; }
  echo "METRIC pnr_sensor_synth_cells $cells"
  echo "INFO pnr: $(date -u '+%H:%M UTC') gate-level checks of the synthesized netlist"
  bash "$root/syn/run_gls.sh" "$work/results/asap7/${top}/base/1_2_yosys.v" "$work/gls" "$src" ||
    fail=1
  if [ "$cells" -le 40000 ]; then
    whole=1
  else
    echo "INFO pnr: $cells cells, past 40,000: layout unit by unit (${blocks})"
  fi
else
  echo "INFO pnr: PNR_GLS=0: the whole-design synthesis, its cell count and the gate-level" \
    "checks are not run; layout unit by unit (${blocks})"
fi

if [ "$whole" -eq 1 ]; then
  blocks=sensor
  run_block sensor "$src/syn/config_sensor.mk" vg_tsn_mac_sensor || fail=1
else
  for b in $blocks; do
    run_block "$b" "$src/syn/config_unit.mk" "vg_$b" "VG_BLOCK=$b" || fail=1
  done
fi
# shellcheck disable=SC2086
python3 "$root/syn/pnr_table.py" "$pnr" $blocks || fail=1
[ "$fail" -eq 0 ]
