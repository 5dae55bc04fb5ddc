#!/usr/bin/env python3
"""Commit ticks and model comparison of the commit and trip case"""
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from imb_model.compare import LATENCY_MAX, Mismatch, compare_ticks  # noqa: E402
from imb_model.ctrl import CtrlModel  # noqa: E402
from imb_model.ticklog import LogError, read_log  # noqa: E402

# cc bank words of kp and id_ref
CC_K_KP = 12
CC_K_ID_REF = 19


def read_notes(path):
    commits, overruns = {}, set()
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "C":
            commits[int(fields[1])] = (int(fields[2], 16), int(fields[3], 16))
        elif fields[0] == "O":
            overruns.add(int(fields[1]))
    return commits, overruns


def check_run(run):
    notes = run / "commits.txt"
    logs = sorted(run.glob("tick*.log"))
    if not notes.exists() or len(logs) != 1:
        raise LogError(f"{run}: expected commits.txt and one tick log")
    commits, overruns = read_notes(notes)
    if not commits or not overruns:
        raise LogError(f"{notes}: no commit or no overrun listed")
    ticks = read_log(logs[0])
    by_number = {tick.number: tick for tick in ticks}

    # check that the bank changes exactly at the listed ticks
    first = min(commits)
    for tick in ticks:
        previous = by_number.get(tick.number - 1)
        if tick.number < first or previous is None:
            continue
        words = (tick.banks["cc"][CC_K_KP], tick.banks["cc"][CC_K_ID_REF])
        changed = words != (previous.banks["cc"][CC_K_KP], previous.banks["cc"][CC_K_ID_REF])
        if tick.number in commits:
            if words != commits[tick.number]:
                raise Mismatch(f"tick {tick.number}: cc bank kp {words[0]:08x} id_ref {words[1]:08x}, "
                               f"committed {commits[tick.number][0]:08x} {commits[tick.number][1]:08x}")
            if not changed:
                raise Mismatch(f"tick {tick.number}: the committed bank was already in use")
        elif changed:
            raise Mismatch(f"tick {tick.number}: cc bank changed without a commit")
    print(f"  {len(commits)} commits, each first used in its listed tick")

    # allow a missing shadow load only in the overrun ticks
    for index, tick in enumerate(ticks):
        if tick.latency is None:
            if tick.number in overruns or index == len(ticks) - 1:
                continue
            raise Mismatch(f"tick {tick.number}: no latency record")
        if tick.number in overruns:
            raise Mismatch(f"tick {tick.number}: overrun tick has a shadow load")
        if tick.latency > LATENCY_MAX:
            raise Mismatch(f"tick {tick.number}: latency {tick.latency} clocks")
    print(f"  shadow load missing only in overrun ticks {sorted(overruns)}")

    started = time.time()
    matched = compare_ticks(ticks, CtrlModel())
    print(f"  {matched} ticks match the integer model ({time.time() - started:.1f} s)")


build = Path(sys.argv[1])
runs = sorted(path for path in build.glob("run*") if path.is_dir())
print(f"{len(runs)} runs in {build}")
status = 0 if runs else 1
for run in runs:
    print(f"{run.name}:")
    try:
        check_run(run)
    except (LogError, Mismatch, OSError, KeyError) as error:
        print(f"  {error}")
        status = 1
print("commit and trip check " + ("passed" if status == 0 else "failed"))
sys.exit(status)
