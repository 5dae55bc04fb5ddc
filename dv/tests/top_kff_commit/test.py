#!/usr/bin/env python3
"""k_ff commit while exporting: tracking figures and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ["error_before_pu", "error_kff_up_pu", "error_kff_down_pu", "trip", "loss_of_sync"]))
