#!/usr/bin/env bash
# Check routing and timing of the imb_top layout
set -euo pipefail
out=${1:-build/pnr}
results=$out/results/ihp-sg13g2/imb_top/base
logs=$out/logs/ihp-sg13g2/imb_top/base
reports=$out/reports/ihp-sg13g2/imb_top/base
libs=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
fail=0

# Require the routed and extracted design
for file in "$results/6_final.odb" "$results/6_final.v" "$results/6_final.sdc" \
  "$results/6_final.spef" "$logs/5_2_route.log"; do
  if [[ ! -s $file ]]; then
    echo "[pnr] missing $file" >&2
    exit 1
  fi
done

# Count the router's last violations
drc=$(grep -o "Number of violations = [0-9]*" "$logs/5_2_route.log" | tail -1 | grep -o "[0-9]*$" || true)
if [[ -z $drc ]]; then
  echo "[pnr] no violation count in 5_2_route.log" >&2
  fail=1
elif ((drc > 0)); then
  echo "[pnr] router DRC violations: $drc (see $reports/5_route_drc.rpt)"
  fail=1
else
  echo "[pnr] router DRC violations: 0"
fi

# Check that every net is routed
cat >"$out/routed.tcl" <<TCL
read_db $results/6_final.odb
if {[design_is_routed]} { puts "routed: yes" } else { puts "routed: no" }
exit
TCL
if openroad -no_init -no_splash -exit "$out/routed.tcl" 2>&1 | grep -q "^routed: yes"; then
  echo "[pnr] every net routed"
else
  echo "[pnr] unrouted nets in 6_final.odb"
  fail=1
fi

# Time both corners with the extracted parasitics
cat >"$out/corners.tcl" <<TCL
define_corners slow fast
read_liberty -corner slow $libs/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $libs/sg13g2_stdcell_fast_1p32V_m40C.lib
read_verilog $results/6_final.v
link_design imb_top
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef
foreach corner {slow fast} {
  puts "slack \$corner setup [format %.3f [worst_slack -corner \$corner -max]]"
  puts "slack \$corner hold [format %.3f [worst_slack -corner \$corner -min]]"
}
report_checks -corner slow -path_delay max -digits 3
report_checks -corner fast -path_delay min -digits 3
exit
TCL
sta -no_splash "$out/corners.tcl" >"$out/corners.log" 2>&1 || true
slacks=$(grep "^slack " "$out/corners.log" || true)
if [[ $(wc -l <<<"$slacks") -ne 4 ]]; then
  echo "[pnr] corner timing did not run (see $out/corners.log)" >&2
  exit 1
fi
while read -r _ corner check value; do
  echo "[pnr] $corner $check slack: $value ns"
  if [[ $value == -* ]]; then
    fail=1
  fi
done <<<"$slacks"

if ((fail)); then
  echo "[pnr] FAIL"
  exit 1
fi
echo "[pnr] PASS"
