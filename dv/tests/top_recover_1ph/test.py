#!/usr/bin/env python3
"""Return from a single-phase sag: capacitive reference kept by the cut, and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ["absorbing_ticks", "capacitive_ticks", "cut_invalid_ticks", "sag_entered",
                                       "normal_at_end", "trip", "loss_of_sync"]))
