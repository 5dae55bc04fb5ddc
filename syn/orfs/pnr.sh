#!/usr/bin/env bash
# Lay out the chip unit by unit with the OpenROAD flow
set -euo pipefail
out=$(mkdir -p "${1:-build/pnr}" && cd "${1:-build/pnr}" && pwd)
shift || true
units=("$@")
if ((${#units[@]} == 0)); then
  units=(imb_cordic imb_sdm imb_prot imb_pwm imb_seq imb_rec imb_regs imb_sync imb_cc imb_outer imb_mod)
fi
cores=${NUM_CORES:-3}
: "${FLOW_HOME:?FLOW_HOME is not set}"
: "${PDK_ROOT:?PDK_ROOT is not set}"
export TMPDIR=/tmp
root=$(pwd)
commit=$(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)
changed=$(git -C "$root" status --porcelain -- rtl syn/orfs 2>/dev/null | awk '{print $2}' | tr '\n' ' ')

fail=0
for unit in "${units[@]}"; do
  run=$out/$unit

  # Copy the sources, so edits in the tree cannot reach a running layout
  echo "[pnr] $unit: copying the sources of $commit to $run/src"
  rm -rf "$run"
  mkdir -p "$run/src/syn"
  cp -r "$root/rtl" "$run/src/"
  cp -r "$root/syn/orfs" "$run/src/syn/"
  {
    echo "commit $commit"
    echo "changed since the commit: ${changed:-none}"
  } >"$run/commit.txt"

  # Run every stage up to the routed and extracted design
  echo "[pnr] $unit: flow on $cores cores, log in $run/flow.log"
  start=$(date +%s)
  if ! make -C "$run" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$run/src/syn/orfs/config.mk" IMB_UNIT="$unit" NUM_CORES="$cores" \
    >"$run/flow.log" 2>&1; then
    echo "[pnr] $unit: flow failed, last lines of $run/flow.log:" >&2
    tail -20 "$run/flow.log" >&2
    fail=1
    continue
  fi
  echo "[pnr] $unit: flow took $((($(date +%s) - start) / 60)) min"

  # Check routing and timing of the final layout
  if ! "$root/syn/orfs/check.sh" "$run" "$unit"; then
    fail=1
  fi
done
exit $fail
