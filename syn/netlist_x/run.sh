#!/usr/bin/env bash
# Run a gate netlist of imb_top from X in Icarus
set -euo pipefail
netlist=${1:?usage: syn/netlist_x/run.sh NETLIST [build dir]}
out=${2:-build/netlist_x}
cells=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
mkdir -p "$out"
if [[ ! -s $netlist ]]; then
  echo "[netlist_x] missing $netlist, run make synth first" >&2
  exit 1
fi

# Compile the netlist with the cell models, timing checks off. SYNTHESIS
# leaves out the concurrent assertion of the SRAM model, which Icarus cannot read.
echo "[netlist_x] compiling $netlist"
iverilog -g2012 -gno-specify -DSYNTHESIS -o "$out/sim.vvp" -s tb_netlist_x \
  syn/netlist_x/tb_netlist_x.sv "$cells/sg13g2_udp.v" "$cells/sg13g2_stdcell.v" \
  rtl/common/sim/RM_IHPSG13_1P_512x64_c2_bm_bist.sv "$netlist" \
  >"$out/compile.log" 2>&1 || {
  tail -20 "$out/compile.log" >&2
  exit 1
}

# Simulate a short and a long reset, and take the verdicts from the logs
fail=0
for reset_clocks in 4 300; do
  log=$out/sim_reset$reset_clocks.log
  vvp -n "$out/sim.vvp" +reset_clocks=$reset_clocks >"$log" 2>&1 || true
  grep "^\[netlist_x\]" "$log" || true
  grep -q "^\[netlist_x\] PASS" "$log" || fail=1
done
exit $fail
