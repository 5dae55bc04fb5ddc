#!/usr/bin/env bash
# Synthesize and time one arithmetic block on SG13G2
set -euo pipefail
top=${1:?usage: syn/eng/synth.sh imb_eng|imb_cordic [build dir]}
out=${2:-build/syn_eng}/$top
lib=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export TMPDIR=/tmp
mkdir -p "$out"

# Choose the files and the sizes of a typical unit
case $top in
  imb_eng)
    files="rtl/pkg/imb_pkg.sv rtl/pkg/imb_reg_pkg.sv rtl/pkg/imb_sched_pkg.sv rtl/eng/imb_eng.sv"
    params="-G N_STEPS=320 -G N_A_EXT=8 -G N_B_EXT=4 -G N_COEF=16"
    adders="-extra-map +/choices/kogge-stone.v"
    ;;
  imb_cordic)
    files="rtl/pkg/imb_pkg.sv rtl/pkg/imb_reg_pkg.sv rtl/pkg/imb_sched_pkg.sv rtl/eng/imb_cordic.sv"
    params=""
    adders=""
    ;;
  *)
    echo "synth: unknown block $top" >&2
    exit 1
    ;;
esac

# Give ABC a real driver and load, because before placement nothing is
# buffered and its unloaded delays let it build ripple carries. The 10 ns
# target keeps 2.5 ns for wires and clock skew. The engine also needs
# Kogge-Stone carries, because with the default adders its product path is
# 0.8 ns short. The CORDIC meets timing without them and stays 5 % smaller.
cat >"$out/abc.constr" <<CONSTR
set_driving_cell sg13g2_buf_2
set_load 0.02
CONSTR

echo "[synth] $top: yosys"
yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS +incdir+rtl/pkg $params $files --top $top
  synth -top $top -flatten -booth -noabc $adders
  dfflibmap -liberty $lib
  abc -liberty $lib -D 10000 -constr $out/abc.constr
  opt_clean -purge
  tee -o $out/cells.txt stat -liberty $lib
  write_verilog -noattr $out/netlist.v
"
grep -E "Chip area|cells$" "$out/cells.txt" | sed "s/^/[synth] $top: /"

echo "[synth] $top: sta at 80 MHz, data pins only"
cat >"$out/sta.tcl" <<TCL
read_liberty $lib
read_verilog $out/netlist.v
link_design $top
create_clock -name clk -period 12.5 [get_ports i_clk]
set data_in {}
foreach port [all_inputs] {
  if {[lsearch -exact {i_clk i_rst_n} [get_full_name \$port]] < 0} {
    lappend data_in \$port
  }
}
set_input_delay 0 -clock clk \$data_in
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports i_rst_n]
report_checks -path_delay max -digits 3
report_worst_slack -max -digits 3
report_tns -digits 3
exit
TCL
sta -no_splash "$out/sta.tcl" >"$out/sta.log" 2>&1
grep -E "^(worst slack|tns)" "$out/sta.log" | sed "s/^/[synth] $top: /"
if ! grep -q "^worst slack" "$out/sta.log"; then
  echo "[synth] $top: no slack in the timing report" >&2
  exit 1
fi
