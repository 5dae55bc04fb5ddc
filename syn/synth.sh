#!/usr/bin/env bash
# Synthesize and time imb_top on SG13G2
set -euo pipefail
out=${1:-build/syn}
lib=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export TMPDIR=/tmp
mkdir -p "$out"

# Collect the file list
incdirs=$(sed -n 's/^+incdir+/+incdir+/p' rtl/imb_top.f | tr '\n' ' ')
files=$(grep -v -e '^+' -e '^#' -e '^$' rtl/imb_top.f | tr '\n' ' ')

# Give ABC a real driver and load, because before placement nothing is
# buffered. The 10 ns target keeps 2.5 ns for wires and clock skew.
cat >"$out/abc.constr" <<CONSTR
set_driving_cell sg13g2_buf_2
set_load 0.02
CONSTR

# Multipliers are counted after width reduction, before Booth encoding and
# techmap turn them into gates. Flops are named after their registers so
# that timing paths can be read.
echo "[synth] imb_top: yosys"
yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS $incdirs $files --top imb_top
  hierarchy -check -top imb_top
  proc
  flatten
  opt -fast
  wreduce
  opt_clean
  tee -q -o $out/multipliers.txt select -list t:\$mul
  tee -q -o $out/multipliers.dump dump t:\$mul
  synth -top imb_top -flatten -booth -noabc -extra-map +/choices/kogge-stone.v
  dfflibmap -liberty $lib
  read_liberty -lib $lib
  rename -wire -suffix _reg t:sg13g2_dfrbpq_1
  abc -liberty $lib -D 10000 -constr $out/abc.constr
  opt_clean -purge
  tee -q -o $out/cells.txt stat -liberty $lib
  write_verilog -noattr $out/netlist.v
"
grep -E "Chip area|cells$" "$out/cells.txt" | sed "s/^ */[synth] imb_top: /"

# List the multipliers with their widths and sources
muls=$(grep -c . "$out/multipliers.txt" || true)
echo "[synth] imb_top: $muls multipliers"
awk '/attribute .src/ { src = $3 }
  /A_WIDTH/ { a = $3 } /B_WIDTH/ { b = $3 }
  /connect .Y/ { printf "[synth] imb_top:   %sx%s at %s -> %s\n", a, b, src, $3 }' \
  "$out/multipliers.dump"

# Time the netlist at the slow corner
echo "[synth] imb_top: sta at the slow corner, 80 MHz"
cat >"$out/sta.tcl" <<TCL
read_liberty $lib
read_verilog $out/netlist.v
link_design imb_top
read_sdc syn/imb_top.sdc
report_checks -path_delay max -digits 3
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
report_worst_slack -max -digits 3
report_tns -digits 3
exit
TCL
sta -no_splash "$out/sta.tcl" >"$out/sta.log" 2>&1
grep -E "^(worst slack|tns)" "$out/sta.log" | sed "s/^/[synth] imb_top: /"
grep -E "^(Startpoint|Endpoint)" "$out/sta.log" | head -2 | sed "s/^/[synth] imb_top: /"

# Check against the requirements
fail=0
slack=$(sed -n 's/^worst slack max //p' "$out/sta.log")
if [[ -z $slack ]]; then
  echo "[synth] imb_top: no slack in the timing report" >&2
  fail=1
elif [[ $slack == -* ]]; then
  echo "[synth] imb_top: negative setup slack, paths in $out/sta.log"
  fail=1
fi
wide=$(grep -c "A_WIDTH 32" "$out/multipliers.dump" || true)
if ((muls != 4 || wide != 4)); then
  echo "[synth] imb_top: expected four 32x18 multipliers, found $muls"
  fail=1
fi
if ((fail)); then
  echo "[synth] imb_top: FAIL"
  exit 1
fi
echo "[synth] imb_top: PASS"
