#!/usr/bin/env python3
"""Gate enable on a live grid: inrush figure and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ["peak_grid_current_20ms_pu", "trip", "loss_of_sync"]))
