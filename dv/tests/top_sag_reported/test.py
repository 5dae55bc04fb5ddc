#!/usr/bin/env python3
"""Reported cases of the balanced-sag matrix"""
import importlib.util
import sys
from pathlib import Path

# load the matrix check of top_sag and give it this folder's runs
here = Path(__file__).resolve().parent
spec = importlib.util.spec_from_file_location("top_sag_check", here.parent / "top_sag" / "test.py")
check = importlib.util.module_from_spec(spec)
spec.loader.exec_module(check)
sys.exit(check.main(Path(sys.argv[1]), here))
