#!/usr/bin/env python3
"""Voltage droop steps: reactive current figures and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ["droop_error_up", "droop_error_down", "sag_entered", "trip", "loss_of_sync"]))
