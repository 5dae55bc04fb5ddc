#!/usr/bin/env python3
"""Restart at the PV open-circuit voltage: inrush, link and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ["inrush_20ms_pu", "link_settled_tick", "trip", "loss_of_sync"]))
