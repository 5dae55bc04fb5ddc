#!/usr/bin/env python3
"""Overmodulation on a sagging link: limit, peak, release and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ["link_below_need_ticks", "limit_ticks", "peak_phase_fundamental_pu", "peak_grid_current_pu", "release_tick", "tracking_error_pu", "link_error_end_pu", "trip", "loss_of_sync"]))
