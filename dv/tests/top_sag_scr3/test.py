#!/usr/bin/env python3
"""Balanced-sag matrix table, shared with top_sag_scr6"""
import runpy
from pathlib import Path

runpy.run_path(str(Path(__file__).resolve().parents[1] / "top_sag_scr6" / "test.py"), run_name="__main__")
