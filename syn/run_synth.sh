#!/usr/bin/env bash
# make synth: OpenROAD flow synthesis (Yosys, slang front end) of one configuration, then OpenSTA
# at the slow corner (WC) on the synthesized netlist with syn/vg_tsn_mac.sdc.
# Usage: syn/run_synth.sh [gateway|sensor ...]   (default: gateway)
# Outputs: build/syn/<cfg>/ (flow WORK_HOME), build/syn/<cfg>/sta_wc.rpt (timing report).
# The flow reads a copy of rtl/ and syn/ (build/syn/<cfg>/src, with the git status of that
# moment in src_status.txt), so that edits made in the tree while it runs do not mix in.
# Before placement only data pins are timed: reset nets are unbuffered until then, so recovery
# and removal checks are off. Prints METRIC lines; exits non-zero if synthesis fails, STA fails,
# a report section is missing, or a port delay or an endpoint is left unconstrained.
set -u -o pipefail
cd "$(dirname "$0")/.." || exit 2
root=$PWD
: "${FLOW_HOME:?FLOW_HOME is not set (OpenROAD flow scripts)}"
for tool in yosys openroad sta make python3; do
  command -v "$tool" > /dev/null || { echo "FAIL synth: $tool not found"; exit 1; }
done
cfgs=("$@")
[ ${#cfgs[@]} -eq 0 ] && cfgs=(gateway)

# OpenSTA script: the timing report, section by section. Any Tcl error ends it non-zero.
sta_tcl() {
  cat << 'EOF'
proc unit_of {name} {
  if {[regexp {^u_mac[./]u_([A-Za-z0-9_]+)} $name -> u]} { return $u }
  if {[regexp {^u_mac[./]} $name]} { return top }
  return port
}
proc depth_of {pe} {
  # Cells on the path: output pins of instances, less the launching register's output.
  set n 0
  foreach pt [get_property $pe points] {
    set pin [get_property $pt pin]
    if {[get_property $pin is_port]} { continue }
    if {[get_property $pin direction] == "output"} { incr n }
  }
  set sp [get_property $pe startpoint]
  if {![get_property $sp is_port]} { incr n -1 }
  return $n
}
proc max_fanout_of {pe} {
  set m 0
  foreach pt [get_property $pe points] {
    set pin [get_property $pt pin]
    if {[get_property $pin is_port] || [get_property $pin direction] != "output"} { continue }
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] == 0} { continue }
    set f [expr {[llength [get_pins -quiet -of_objects $net -filter "direction == input"]] \
      + [llength [get_ports -quiet -of_objects $net -filter "direction == output"]]}]
    if {$f > $m} { set m $f }
  }
  return $m
}
proc path_line {pe} {
  set sp [get_full_name [get_property $pe startpoint]]
  set ep [get_full_name [get_property $pe endpoint]]
  return [format "%9.1f %-10s %-6s %-6s %5d %6d  %s -> %s" [get_property $pe slack] \
    [get_full_name [get_property $pe endpoint_clock]] [unit_of $sp] [unit_of $ep] \
    [depth_of $pe] [max_fanout_of $pe] $sp $ep]
}
set hdr [format "%9s %-10s %-6s %-6s %5s %6s  %s" "slack_ps" "clock" "from" "to" "depth" \
  "maxfo" "startpoint -> endpoint"]

foreach lib $::env(VG_STA_LIBS) { read_liberty $lib }
read_verilog $::env(VG_STA_NETLIST)
link_design $::env(VG_STA_TOP)
read_sdc $::env(VG_SDC)
set sta_recovery_removal_checks_enabled 0
set cfg $::env(VG_CFG)

puts "SECTION design"
set n_leaf 0
set area 0.0
set macro_n 0
set macro_area 0.0
set n_flop 0
foreach c [get_cells -hierarchical *] {
  if {[get_property $c is_hierarchical]} { continue }
  incr n_leaf
  set lc [get_lib_cells -of_objects $c]
  if {[string match DFF* [get_name $lc]]} { incr n_flop }
  set a [get_property $lc area]
  set area [expr {$area + $a}]
  if {[string match fakeram* [get_name $lc]]} {
    incr macro_n
    set macro_area [expr {$macro_area + $a}]
  }
}
puts [format "cells %d (of them SRAM macros %d)" $n_leaf $macro_n]
puts [format "area_um2 %.1f (SRAM macros %.1f, standard cells %.1f)" $area $macro_area \
  [expr {$area - $macro_area}]]
puts "flip-flops $n_flop (DFF* cells)"
puts "METRIC synth_${cfg}_cells $n_leaf"
puts "METRIC synth_${cfg}_flops $n_flop"
puts [format "METRIC synth_%s_area_um2 %.1f" $cfg $area]

puts "SECTION units"
# Per unit: the leaf cells under the kept unit instance u_mac.u_<unit> (every other cell is the
# top level's own: clock gates, reset synchronizers, glue), the DFF* cells among them, the area,
# the memory bits in SRAM macros (words x width from the macro name) and the memory bits in
# flop arrays (the inferred memories of the design before synthesis, from mem_stat.txt).
array set u_cells {}
array set u_flops {}
array set u_area {}
array set u_mbits {}
array set u_fbits {}
foreach c [get_cells -hierarchical *] {
  if {[get_property $c is_hierarchical]} { continue }
  set u top
  regexp {^u_mac[.]u_([a-z0-9_]+)/} [get_full_name $c] -> u
  if {![info exists u_cells($u)]} {
    set u_cells($u) 0
    set u_flops($u) 0
    set u_area($u) 0.0
    set u_mbits($u) 0
    set u_fbits($u) 0
  }
  set lc [get_lib_cells -of_objects $c]
  set ln [get_name $lc]
  incr u_cells($u)
  if {[string match DFF* $ln]} { incr u_flops($u) }
  set u_area($u) [expr {$u_area($u) + [get_property $lc area]}]
  if {[regexp {^fake[a-z0-9]*_([0-9]+)x([0-9]+)$} $ln -> words width]} {
    incr u_mbits($u) [expr {$words * $width}]
  }
}
set fh [open $::env(VG_MEM_STAT)]
set mod ""
set n_mem_lines 0
while {[gets $fh line] >= 0} {
  # The closing summary (design hierarchy) repeats the totals: it ends the module list.
  if {[regexp {^=== (.*) ===$} $line -> mod]} {
    if {$mod == "design hierarchy"} { break }
    continue
  }
  if {[regexp {^ +([0-9]+) +memory bits$} $line -> bits]} {
    incr n_mem_lines
    set u top
    if {[regexp {[$]vg_tsn_mac_[a-z]+[.]u_mac[.]u_([a-z0-9_]+)} $mod -> v] && \
        [info exists u_cells($v)]} {
      set u $v
    }
    incr u_fbits($u) $bits
  }
}
close $fh
if {$n_mem_lines == 0} { error "no memory-bit line in $::env(VG_MEM_STAT)" }
puts [format "%-8s %9s %8s %11s %11s %11s" unit cells flops area_um2 macro_bits flop_bits]
foreach u [lsort [array names u_cells]] {
  puts [format "%-8s %9d %8d %11.1f %11d %11d" $u $u_cells($u) $u_flops($u) $u_area($u) \
    $u_mbits($u) $u_fbits($u)]
  foreach {k v} [list cells $u_cells($u) flops $u_flops($u) macro_bits $u_mbits($u) \
      flop_bits $u_fbits($u)] {
    puts "METRIC synth_${cfg}_unit_${u}_${k} $v"
  }
  puts [format "METRIC synth_%s_unit_%s_area_um2 %.1f" $cfg $u $u_area($u)]
}

puts "SECTION check_setup"
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops

puts "SECTION wns"
foreach clk [get_clocks *] {
  set cn [get_name $clk]
  set pes [find_timing_paths -path_delay max -path_group $cn -group_path_count 1]
  if {[llength $pes] == 0} { error "no timed path ends at clock $cn" }
  set pe [lindex $pes 0]
  puts [format "clock %-10s period %7.1f ps  worst setup slack %9.1f ps" $cn \
    [get_property $clk period] [get_property $pe slack]]
  puts [format "METRIC synth_%s_wns_%s %.1f ps" $cfg $cn [get_property $pe slack]]
}
report_tns -digits 1

puts "SECTION crossings"
# Worst path of each ordered clock pair: the SDC bounds crossings by set_max_delay, so they must
# show up here as timed paths. A pair without a path has no crossing in that direction.
set n_pairs 0
foreach from [get_clocks *] {
  foreach to [get_clocks *] {
    if {$from == $to} { continue }
    set pes [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
    set fn [get_name $from]
    set tn [get_name $to]
    if {[llength $pes] == 0} {
      puts [format "crossing %-10s -> %-10s no path" $fn $tn]
      continue
    }
    incr n_pairs
    set pe [lindex $pes 0]
    puts [format "crossing %-10s -> %-10s worst slack %9.1f ps  %s -> %s" $fn $tn \
      [get_property $pe slack] [get_full_name [get_property $pe startpoint]] \
      [get_full_name [get_property $pe endpoint]]]
    puts [format "METRIC synth_%s_xing_%s_%s %.1f ps" $cfg $fn $tn [get_property $pe slack]]
  }
}
puts "METRIC synth_${cfg}_timed_crossing_pairs $n_pairs"

puts "SECTION worst_paths"
set all {}
foreach pe [find_timing_paths -path_delay max -group_path_count 20 -sort_by_slack] {
  lappend all $pe
}
puts $hdr
foreach pe [lrange $all 0 19] { puts [path_line $pe] }

puts "SECTION worst_per_unit"
# Worst path ending in each unit (one path per endpoint, up to 20000 endpoints searched).
array set seen {}
puts $hdr
foreach pe [find_timing_paths -path_delay max -group_path_count 20000 -sort_by_slack] {
  set u [unit_of [get_full_name [get_property $pe endpoint]]]
  set k "$u/[get_full_name [get_property $pe endpoint_clock]]"
  if {[info exists seen($k)]} { continue }
  set seen($k) 1
  puts [path_line $pe]
}

puts "SECTION path_detail"
report_checks -path_delay max -group_path_count 5 -sort_by_slack -fields {fanout cap slew} \
  -digits 1
puts "SECTION end"
EOF
}

# Canonicalize hook (Yosys Tcl): the memory bits of every module before synthesis (each module
# is one instance: the front end names it <module>$<instance path>), then keep_hierarchy on the
# replicated enable flops (so that the copies are not merged) and on each unit instance
# u_mac.u_<unit> (so that the netlist can be counted unit by unit; no logic is optimized across
# a unit boundary).
keep_tcl() {
  printf '%s\n' '# Written by syn/run_synth.sh (keep_tcl): memory statistics, kept hierarchy.' \
    "tee -q -o $1/mem_stat.txt stat" \
    'setattr -mod -set keep_hierarchy 1 vg_*_en_flop*' \
    'foreach m [tee -q -s result.string select -list-mod *] {' \
    '  if {[regexp {^vg_([a-z0-9_]+)[$]vg_tsn_mac_[a-z]+[.]u_mac[.]u_\1$} $m]} {' \
    '    setattr -mod -set keep_hierarchy 1 $m' \
    '  }' \
    '}'
}

fail=0
for cfg in "${cfgs[@]}"; do
  if [ ! -f "$root/syn/config_${cfg}.mk" ]; then
    echo "FAIL synth: no flow settings syn/config_${cfg}.mk"
    fail=1
    continue
  fi
  top="vg_tsn_mac_${cfg}"
  work="$root/build/syn/${cfg}"
  src="$work/src"
  mkdir -p "$work"
  rm -rf "$src"
  mkdir -p "$src"
  cp -a "$root/rtl" "$root/syn" "$src/"
  git -C "$root" rev-parse HEAD > "$work/src_commit.txt" 2> /dev/null
  git -C "$root" status --short -- rtl syn > "$work/src_status.txt" 2> /dev/null
  config="$src/syn/config_${cfg}.mk"
  # Synthesis always runs again: the copy's time stamps would not show a changed file list.
  rm -f "$work/results/asap7/${top}/base/1_"* "$work/mem_stat.txt"
  # keep_hierarchy on the replicated enable flops (modules vg_<unit>_en_flop*; names are
  # uniquified by the front end, hence the pattern), so that the copies are not merged.
  keep_tcl "$work" > "$work/keep_hierarchy.tcl"
  flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$config" "VG_ROOT=$src" "WORK_HOME=$work"
    "SYNTH_CANONICALIZE_TCL=$work/keep_hierarchy.tcl")
  echo "INFO synth ${cfg}: $(date -u '+%Y-%m-%d %H:%M UTC') flow synthesis," \
    "log $work/orfs_synth.log"
  if ! (cd "$work" && "${flow[@]}" synth) > "$work/orfs_synth.log" 2>&1; then
    echo "FAIL synth ${cfg}: flow synthesis failed ($work/orfs_synth.log)"
    grep -E -i "error" "$work/orfs_synth.log" | head -n 20
    fail=1
    continue
  fi
  netlist="$work/results/asap7/${top}/base/1_2_yosys.v"
  [ -s "$netlist" ] || { echo "FAIL synth ${cfg}: no netlist $netlist"; fail=1; continue; }
  # Every elaborated instance of an enable-flop module (one module per instance after the
  # front end, named <module>$<hierarchical path>, in the canonicalized design) must survive as
  # a module of its own in the netlist.
  rtlil="$work/results/asap7/${top}/base/1_1_yosys_canonicalize.rtlil"
  [ -s "$rtlil" ] || { echo "FAIL synth ${cfg}: no elaborated design $rtlil"; fail=1; continue; }
  keep_re='^module \\vg_[a-z0-9_]*_en_flop[^ ]*'
  n_elab=$(grep -c "$keep_re" "$rtlil")
  n_lost=$(comm -23 <(grep -o "$keep_re" "$rtlil" | sort) <(grep -o "$keep_re" "$netlist" | sort) |
    tee "$work/keep_lost.txt" | wc -l)
  echo "INFO synth ${cfg}: ${n_elab} enable-flop instances elaborated, ${n_lost} not kept"
  if [ "$n_lost" -ne 0 ]; then
    echo "FAIL synth ${cfg}: enable-flop instances merged into their parent ($work/keep_lost.txt)"
    fail=1
  fi
  libs=$(cd "$work" && "${flow[@]}" print-WC_LIB_FILES 2> /dev/null | sed -n 's/^WC_LIB_FILES: //p')
  [ -n "$libs" ] || { echo "FAIL synth ${cfg}: WC Liberty list not found"; fail=1; continue; }
  rpt="$work/sta_wc.rpt"
  echo "INFO synth ${cfg}: $(date -u '+%H:%M UTC') OpenSTA at WC, report $rpt"
  sta_tcl > "$work/sta_wc.tcl"
  if ! VG_CFG="$cfg" VG_STA_LIBS="$libs" VG_STA_NETLIST="$netlist" VG_STA_TOP="$top" \
      VG_SDC="$src/syn/vg_tsn_mac.sdc" VG_MEM_STAT="$work/mem_stat.txt" sta -no_init -no_splash -exit "$work/sta_wc.tcl" \
      > "$rpt" 2>&1; then
    echo "FAIL synth ${cfg}: OpenSTA failed ($rpt)"
    tail -n 20 "$rpt"
    fail=1
    continue
  fi
  missing=0
  for s in design units check_setup wns crossings worst_paths worst_per_unit path_detail end; do
    grep -q "^SECTION $s\$" "$rpt" ||
      { echo "FAIL synth ${cfg}: report section $s missing"; missing=1; }
  done
  grep -q "^METRIC synth_${cfg}_cells [0-9]" "$rpt" || missing=1
  # The unit table: one row per unit of the RTL (syn/rtl_units.py on the copy) and one for the
  # top level's own cells, no other row.
  if ! units=$(python3 "$src/syn/rtl_units.py" "$src"); then
    echo "FAIL synth ${cfg}: the units of the RTL could not be counted ($units)"
    missing=1
    units=""
  fi
  rows=$(sed -n "s/^METRIC synth_${cfg}_unit_\([a-z0-9_]*\)_cells [0-9][0-9]*\$/\1/p" "$rpt" |
    sort)
  for u in $units top; do
    grep -q -x "$u" <<< "$rows" ||
      { echo "FAIL synth ${cfg}: unit ${u} has no row in the unit table"; missing=1; }
  done
  for u in $rows; do
    grep -q -x "$u" <<< "$(printf '%s\n' $units top)" ||
      { echo "FAIL synth ${cfg}: row ${u} of the unit table is no unit of the RTL"; missing=1; }
  done
  echo "INFO synth ${cfg}: $(wc -w <<< "$units") units in the RTL ($(echo $units))," \
    "$(wc -w <<< "$rows") rows in the unit table with the top level's own"
  nclk=$(grep -c "^METRIC synth_${cfg}_wns_" "$rpt")
  [ "$nclk" -eq 4 ] || { echo "FAIL synth ${cfg}: $nclk clocks timed, 4 expected"; missing=1; }
  if grep -q -E "^(Error|ERROR)" "$rpt"; then
    echo "FAIL synth ${cfg}: errors in $rpt"
    missing=1
  fi
  # A port delay that the SDC could not set, or an unconstrained endpoint, leaves paths untimed.
  n_sdc=$(grep -c '^Warning 440' "$rpt")
  if [ "$n_sdc" -gt 0 ]; then
    echo "FAIL synth ${cfg}: the SDC could not set $n_sdc port delays (Warning 440 in $rpt)"
    missing=1
  fi
  n_unc=$(sed -n -E 's/^Warning: There (are|is) ([0-9]+) unconstrained endpoints?.*/\2/p' "$rpt")
  if [ -n "$n_unc" ]; then
    echo "FAIL synth ${cfg}: $n_unc unconstrained endpoints (section check_setup of $rpt)"
    missing=1
  fi
  n_nod=$(grep -c -E '^Warning: There (are|is) [0-9]+ (input|output) ports? missing' "$rpt")
  if [ "$n_nod" -gt 0 ]; then
    echo "FAIL synth ${cfg}: ports without input or output delay (section check_setup of $rpt)"
    missing=1
  fi
  grep -q "^METRIC synth_${cfg}_timed_crossing_pairs [1-9]" "$rpt" ||
    { echo "FAIL synth ${cfg}: no clock crossing is timed"; missing=1; }
  [ "$missing" -eq 0 ] || fail=1
  sed -n '/^SECTION design$/,/^SECTION path_detail$/p' "$rpt" | grep -v '^SECTION path_detail$'
  echo "INFO synth ${cfg}: $(date -u '+%H:%M UTC') done; path details in $rpt"
done
[ "$fail" -eq 0 ]
