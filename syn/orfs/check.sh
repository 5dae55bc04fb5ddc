#!/usr/bin/env bash
# Check routing and timing of one unit layout
set -euo pipefail
out=${1:?usage: check.sh RUN_FOLDER UNIT [SDC]}
unit=${2:?usage: check.sh RUN_FOLDER UNIT [SDC]}
results=$out/results/ihp-sg13g2/$unit/base

# Time against the constraints of the run, or against a later unit.sdc
sdc=${3:-$results/6_final.sdc}
logs=$out/logs/ihp-sg13g2/$unit/base
reports=$out/reports/ihp-sg13g2/$unit/base
libs=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref
macro=RM_IHPSG13_1P_512x64_c2_bm_bist
fail=0

# Require the routed and extracted design
for file in "$results/6_final.odb" "$results/6_final.v" "$results/6_final.sdc" \
  "$results/6_final.spef" "$logs/5_2_route.log" "$sdc"; do
  if [[ ! -s $file ]]; then
    echo "[pnr] $unit: missing $file" >&2
    exit 1
  fi
done

# Count the router's last violations
drc=$(grep -o "Number of violations = [0-9]*" "$logs/5_2_route.log" | tail -1 | grep -o "[0-9]*$" || true)
if [[ -z $drc ]]; then
  echo "[pnr] $unit: no violation count in 5_2_route.log" >&2
  exit 1
fi
echo "[pnr] $unit: router DRC violations: $drc"

# Require the router's report to list the same violations
if [[ ! -f $reports/5_route_drc.rpt ]]; then
  echo "[pnr] $unit: missing $reports/5_route_drc.rpt" >&2
  exit 1
fi
listed=$(grep -c "^violation type:" "$reports/5_route_drc.rpt" || true)
if ((listed != drc)); then
  echo "[pnr] $unit: 5_route_drc.rpt lists $listed violations, the route log $drc" >&2
  exit 1
fi
if ((drc > 0)); then
  echo "[pnr] $unit: see $reports/5_route_drc.rpt"
  fail=1
fi

# Read routing state, cell count and area from the final database
cat >"$out/final.tcl" <<TCL
read_db $results/6_final.odb
set block [ord::get_db_block]
set unrouted 0
foreach net [\$block getNets] {
  if {[\$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] < 2} { continue }
  if {[\$net getWire] eq "NULL"} { incr unrouted }
}
puts "result unrouted \$unrouted"
set cells 0
foreach inst [\$block getInsts] {
  if {![[\$inst getMaster] isFiller]} { incr cells }
}
puts "result cells \$cells"
set die [\$block getDieArea]
set dbu [\$block getDbUnitsPerMicron]
puts "result die [format %.1fx%.1f [expr {[\$die dx] / double(\$dbu)}] [expr {[\$die dy] / double(\$dbu)}]]"
report_design_area
exit
TCL
openroad -no_init -no_splash -exit "$out/final.tcl" >"$out/final.log" 2>&1 || true

# Time both corners with the extracted parasitics
slow_libs="$libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
fast_libs="$libs/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib"
if grep -q "^ *$macro " "$results/6_final.v"; then
  slow_libs="$slow_libs $libs/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib"
  fast_libs="$fast_libs $libs/sg13g2_sram/lib/${macro}_fast_1p32V_m55C.lib"
fi
cat >"$out/corners.tcl" <<TCL
define_corners slow fast
foreach lib {$slow_libs} { read_liberty -corner slow \$lib }
foreach lib {$fast_libs} { read_liberty -corner fast \$lib }
read_verilog $results/6_final.v
link_design $unit
read_sdc $sdc
set_propagated_clock [get_clocks clk]
read_spef $results/6_final.spef
puts "result clock-period [format %.3f [get_property [get_clocks clk] period]]"
foreach corner {slow fast} {
  puts "result \$corner-setup [format %.3f [worst_slack -corner \$corner -max]]"
  puts "result \$corner-hold [format %.3f [worst_slack -corner \$corner -min]]"
}
report_checks -corner slow -path_delay max -digits 3
report_checks -corner fast -path_delay min -digits 3
exit
TCL
sta -no_splash -exit "$out/corners.tcl" </dev/null >"$out/corners.log" 2>&1 || true

# Stop on any error of the two tools
if grep -H -i -E "^(error|\[error)" "$out/final.log" "$out/corners.log" >&2; then
  echo "[pnr] $unit: the checks above ended in an error" >&2
  exit 1
fi

# Allow only the warnings on the antenna diodes and the chip clock
# The diodes are physical cells that the final netlist leaves out, so the
# SPEF names them and the timer drops their pin load. The flow writes
# set_propagated_clock for every clock, and the virtual clock of the chip
# pins cannot be propagated. Any other warning stops the check.
diode='^Warning [0-9]+: .*6_final\.spef line [0-9]+, (instance ANTENNA_[0-9]+:A|net ANTENNA_[0-9]+) not found\.$'
virtual='^Warning 450: .*6_final\.sdc line [0-9]+, virtual clock chip_clk can not be propagated\.$'
if grep -H -i -E "^(warning|\[warning)" "$out/final.log" "$out/corners.log" |
  grep -v -E -e ":${diode#^}" -e ":${virtual#^}" >&2; then
  echo "[pnr] $unit: the warnings above are not expected" >&2
  exit 1
fi
diodes=$(grep -c -E "$diode" "$out/corners.log" || true)

# Parse every result line and require each known key exactly once
keys="unrouted cells die clock-period slow-setup slow-hold fast-setup fast-hold"
declare -A value
while read -r _ key number; do
  if [[ " $keys " != *" $key "* ]]; then
    echo "[pnr] $unit: unknown result line '$key $number'" >&2
    exit 1
  fi
  if [[ -n ${value[$key]:-} ]]; then
    echo "[pnr] $unit: result $key given twice" >&2
    exit 1
  fi
  value[$key]=$number
done < <(grep -h "^result " "$out/final.log" "$out/corners.log" || true)
for key in $keys; do
  if [[ -z ${value[$key]:-} ]]; then
    echo "[pnr] $unit: no $key in $out/final.log or $out/corners.log" >&2
    exit 1
  fi
done
for key in unrouted cells; do
  if ! [[ ${value[$key]} =~ ^[0-9]+$ ]]; then
    echo "[pnr] $unit: cannot read $key '${value[$key]}'" >&2
    exit 1
  fi
done
if ! [[ ${value[die]} =~ ^[0-9]+\.[0-9]x[0-9]+\.[0-9]$ ]]; then
  echo "[pnr] $unit: cannot read die '${value[die]}'" >&2
  exit 1
fi

# Require the clock of the SDC and a finite slack on every check
# OpenSTA gives a slack of about 1e30 when no path is constrained, which
# would otherwise pass as a large positive figure.
period=$(sed -n 's/^create_clock -name clk .*-period \([0-9.]*\) .*/\1/p' "$out/src/syn/orfs/unit.sdc" 2>/dev/null || true)
if [[ -z $period ]] || ! awk -v a="$period" -v b="${value[clock-period]}" 'BEGIN { exit !(a == b) }'; then
  echo "[pnr] $unit: clock period '${value[clock-period]}' ns is not the '${period}' ns of unit.sdc" >&2
  exit 1
fi
for key in slow-setup slow-hold fast-setup fast-hold; do
  if ! [[ ${value[$key]} =~ ^-?[0-9]{1,3}\.[0-9]{3}$ ]]; then
    echo "[pnr] $unit: cannot read $key '${value[$key]}', no constrained path or no timing" >&2
    exit 1
  fi
done
area=$(sed -n 's/^Design area \([0-9.]*\) um^2 \([0-9.]*%\) utilization.*/\1 um2 at \2/p' "$out/final.log")
if [[ -z $area ]]; then
  echo "[pnr] $unit: no design area in $out/final.log" >&2
  exit 1
fi

# Report and judge
echo "[pnr] $unit: ${value[cells]} cells, die ${value[die]} um, $area utilization"
echo "[pnr] $unit: unrouted nets: ${value[unrouted]}"
echo "[pnr] $unit: SPEF lines on antenna diodes left out of the netlist: $diodes"
((value[unrouted] == 0)) || fail=1
for key in slow-setup slow-hold fast-setup fast-hold; do
  echo "[pnr] $unit: $key slack: ${value[$key]} ns"
  [[ ${value[$key]} != -* ]] || fail=1
done
if ((fail)); then
  echo "[pnr] $unit: FAIL"
  exit 1
fi
echo "[pnr] $unit: PASS"
