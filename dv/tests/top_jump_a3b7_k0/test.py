#!/usr/bin/env python3
"""Phase a 0.3, b 0.7 pu, 30 degrees, K_NEG 0 at SCR 6: figures and model comparison"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ride_check.jump_names(6, [0])))
