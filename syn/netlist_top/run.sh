#!/usr/bin/env bash
# Run the host trip test on a gate netlist of imb_top in Icarus
set -euo pipefail
netlist=${1:?usage: syn/netlist_top/run.sh NETLIST [build dir]}
out=${2:-build/netlist_top}
cells=${PDK_ROOT:?PDK_ROOT is not set}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
mkdir -p "$out"
if [[ ! -s $netlist ]]; then
  echo "[netlist_top] missing $netlist, run make synth first" >&2
  exit 1
fi

# Compile the netlist with the cell models, timing checks off. SYNTHESIS
# leaves out the concurrent assertion of the SRAM model, which Icarus cannot read.
echo "[netlist_top] compiling $netlist"
iverilog -g2012 -gno-specify -DSYNTHESIS -o "$out/sim.vvp" -s tb_netlist_top \
  syn/netlist_top/tb_netlist_top.sv "$cells/sg13g2_udp.v" "$cells/sg13g2_stdcell.v" \
  rtl/common/sim/RM_IHPSG13_1P_512x64_c2_bm_bist.sv "$netlist" \
  >"$out/compile.log" 2>&1 || {
  tail -20 "$out/compile.log" >&2
  exit 1
}

# Simulate and take the verdict from the log
echo "[netlist_top] simulating, log in $out/sim.log"
start=$(date +%s)
stdbuf -oL vvp -n "$out/sim.vvp" >"$out/sim.log" 2>&1 || true
grep "^\[netlist_top\]" "$out/sim.log" || true
echo "[netlist_top] simulation took $(($(date +%s) - start)) s"
if ! grep -q "^\[netlist_top\] PASS" "$out/sim.log"; then
  echo "[netlist_top] no PASS line in $out/sim.log" >&2
  exit 1
fi
