#!/usr/bin/env bash
# Synthesize and time imb_top on SG13G2
set -euo pipefail
out=${1:-build/syn}
libs=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref
lib=$libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
macro=RM_IHPSG13_1P_512x64_c2_bm_bist
macro_lib=$libs/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
export TMPDIR=/tmp
mkdir -p "$out"

# Collect the file list, with the macro model for its ports only
incdirs=$(sed -n 's/^+incdir+/+incdir+/p' rtl/imb_top.f | tr '\n' ' ')
files=$(grep -v -e '^+' -e '^#' -e '^$' rtl/imb_top.f | tr '\n' ' ')
files="$files rtl/common/sim/$macro.sv"

# Give ABC a real driver and load, because before placement nothing is
# buffered. The 10 ns target keeps 2.5 ns for wires and clock skew.
cat >"$out/abc.constr" <<CONSTR
set_driving_cell sg13g2_buf_2
set_load 0.02
CONSTR

# Keep one module per reported unit and flatten the rest into it. Multipliers
# are counted after width reduction, before Booth encoding and techmap turn
# them into gates. Flops are named after their registers so that timing paths
# can be read.
units="imb_sdm imb_prot imb_pwm imb_eng imb_cordic imb_sync imb_cc imb_outer imb_mod imb_seq"
units="$units imb_regs imb_rec"
keep=""
for unit in $units; do
  keep="$keep $unit\$*"
done
echo "[synth] imb_top: yosys"
yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS $incdirs $files --top imb_top --keep-hierarchy \
    --blackboxed-module $macro
  hierarchy -check -top imb_top
  setattr -mod -set keep_hierarchy 1 $keep
  proc
  flatten
  opt -fast
  wreduce
  opt_clean
  tee -q -o $out/multipliers.txt select -list t:\$mul
  tee -q -o $out/multipliers.dump dump t:\$mul
  synth -top imb_top -booth -noabc -extra-map +/choices/kogge-stone.v
  dfflibmap -liberty $lib
  read_liberty -lib $lib
  rename -wire -suffix _reg t:sg13g2_dfrbpq_1
  abc -liberty $lib -D 10000 -constr $out/abc.constr
  opt_clean -purge
  tee -q -o $out/cells.txt stat -liberty $lib -liberty $macro_lib -top imb_top
  write_verilog -noattr $out/netlist.v
"

# Tabulate area, cells and multipliers per unit, the recorder without its macro
macro_area=$(sed -n 's/^[[:space:]]*area[[:space:]]*:[[:space:]]*\([0-9.]*\).*/\1/p' "$macro_lib" | head -1)
awk -v muls="$out/multipliers.txt" -v macro="$macro" -v macro_area="$macro_area" '
  BEGIN {
    while ((getline line < muls) > 0) {
      split(line, part, "/")
      count[part[1]]++
    }
  }
  /^=== design hierarchy ===/ { module = ""; top = 1; next }
  /^=== / { module = $2; next }
  /^ +[0-9]+ +[0-9.E+-]+ +cells$/ {
    if (top) total_cells = $1
    else cells[module] = $1
  }
  /Chip area for top module/ { total_area = $NF; next }
  /Chip area for module/ { area[module] = $NF; order[++n] = module }
  END {
    printf "%-32s %8s %14s %12s\n", "unit", "cells", "area (um2)", "32x18 mults"
    split("imb_sdm imb_prot imb_pwm imb_eng imb_cordic imb_sync imb_cc imb_outer imb_mod " \
          "imb_seq imb_regs imb_rec imb_top", units, " ")
    for (u = 1; u in units; u++) {
      for (i = 1; i <= n; i++) {
        name = order[i]
        split(name, part, "$")
        if (part[1] != units[u]) continue
        label = name
        sub(/\$imb_top\./, " ", label)
        value = area[name]
        if (units[u] == "imb_rec") {
          value -= macro_area
          cells[name]--
          label = label " logic"
        }
        if (units[u] == "imb_top") label = "imb_top glue"
        printf "%-32s %8d %14.1f %12d\n", label, cells[name], value, count[name]
      }
    }
    printf "%-32s %8d %14.1f %12d\n", macro, 1, macro_area, 0
    printf "%-32s %8d %14.1f %12d\n", "total", total_cells, total_area, n_mul()
  }
  function n_mul(   k, t) { for (k in count) t += count[k]; return t }
' "$out/cells.txt" >"$out/area.txt"
sed "s/^/[synth] imb_top: /" "$out/area.txt"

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
read_liberty $macro_lib
read_verilog $out/netlist.v
link_design imb_top
read_sdc syn/imb_top.sdc
report_checks -path_delay max -digits 3
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -from [all_inputs] -to [all_outputs] -unconstrained -digits 3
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
if grep -q "^No paths found" "$out/sta.log"; then
  echo "[synth] imb_top: no path from an input port to an output port"
else
  echo "[synth] imb_top: a path runs from an input port to an output port, see $out/sta.log"
  fail=1
fi
wide=$(grep -c "A_WIDTH 32" "$out/multipliers.dump" || true)
if ((muls != 4 || wide != 4)); then
  echo "[synth] imb_top: expected four 32x18 multipliers, found $muls"
  fail=1
fi
{
  echo
  echo "multipliers: $muls ($wide of them 32 bits wide)"
  echo "worst setup slack at the slow corner, 80 MHz: ${slack:-none} ns"
} >>"$out/area.txt"
if ((fail)); then
  echo "[synth] imb_top: FAIL"
  exit 1
fi
echo "[synth] imb_top: PASS"
