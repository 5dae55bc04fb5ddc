#!/usr/bin/env bash
# Lay out imb_top with the OpenROAD flow
set -euo pipefail
out=$(mkdir -p "${1:-build/pnr}" && cd "${1:-build/pnr}" && pwd)
cores=${NUM_CORES:-4}
: "${FLOW_HOME:?FLOW_HOME is not set}"
: "${PDK_ROOT:?PDK_ROOT is not set}"
export TMPDIR=/tmp

# Copy the sources, so edits in the tree cannot reach a running layout
echo "[pnr] copying the sources to $out/src"
rm -rf "$out/src"
mkdir -p "$out/src/syn"
cp -r rtl "$out/src/"
cp -r syn/orfs syn/imb_top.sdc "$out/src/syn/"

# Run every stage up to the routed netlist
echo "[pnr] flow on $cores cores, log in $out/flow.log"
if ! make -C "$out" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$out/src/syn/orfs/config.mk" NUM_CORES="$cores" \
  >"$out/flow.log" 2>&1; then
  echo "[pnr] flow failed, last lines of $out/flow.log:" >&2
  tail -20 "$out/flow.log" >&2
  exit 1
fi

# Check routing and timing of the final layout
syn/orfs/check.sh "$out"

# Leave reset from X in the routed netlist
syn/netlist_x/run.sh "$out/results/ihp-sg13g2/imb_top/base/6_final.v" "$out/netlist_x"
