#!/usr/bin/env python3
"""Tick logs against the integer model"""
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

build = Path(sys.argv[1])
logs = sorted(build.glob("run*/tick*.log"))
print(f"{len(logs)} tick logs in {build}")
if not logs:
    print("no tick logs")
    sys.exit(1)

started = time.time()
from imb_model import compare  # noqa: E402
from imb_model.ticklog import LogError, read_log  # noqa: E402

LATENCY_MAX = 456

status = compare.main([str(path) for path in logs])
print(f"model comparison {'passed' if status == 0 else 'failed'} in {time.time() - started:.1f} s")

# every tick within the latency limit of the specification, 456 clocks
for path in logs:
    try:
        worst = compare.check_latency(read_log(path), LATENCY_MAX)
        print(f"{path.name}: worst latency {worst} clocks (limit {LATENCY_MAX})")
    except (LogError, compare.Mismatch, OSError) as error:
        print(f"{path.name}: {error}")
        status = 1
sys.exit(status)
