#!/usr/bin/env python3
"""Unbalanced sag at the limit: negative sequence after the sag and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ["in_40ms_after_pu", "in_100ms_after_pu", "limit_share_after", "trip", "loss_of_sync"]))
