#!/usr/bin/env python3
"""The phase-jump sags at SCR 3, reported and not required"""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import ride_check  # noqa: E402

sys.exit(ride_check.main(sys.argv[1], ride_check.jump_names(3, [0, 1, 2, 3]), report=True))
