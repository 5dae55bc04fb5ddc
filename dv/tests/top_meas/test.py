#!/usr/bin/env python3
"""Recorder ring against the tick log, then every tick log against the integer model"""
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

# observation codes of the recorder page that the tick log also holds
CODE_OMEGA = 12
CODE_VP_MAG = 13
CODE_STATE = 27
SYNC_R_VP_MAG = 32
SYNC_R_OMEGA = 34

build = Path(sys.argv[1])
failures = []


def read_ticks(path):
    """Map tick number to its imb_sync registers and supervisor state"""
    ticks = {}
    tick = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "T":
            tick = int(fields[1])
            ticks[tick] = {}
        elif tick is None:
            continue
        elif fields[0] == "R" and fields[1] == "sync":
            ticks[tick]["sync"] = [int(word, 16) for word in fields[2:-1]]
        elif fields[0] == "E":
            ticks[tick]["state"] = int(fields[1])
    return ticks


def check_ring(run):
    """Compare the recorder ring of rec.txt with the tick log of its run"""
    lines = (run / "rec.txt").read_text().splitlines()
    head = lines[0].split()
    if head[0] != "P":
        failures.append(f"{run.name}: rec.txt does not start with its P record")
        return
    select = int(head[2], 16)
    trig_index = int(head[3])
    codes = [(select >> (8 * slot)) & 0xFF for slot in range(4)]
    records = []
    for line in lines[1:]:
        fields = line.split()
        if len(fields) != 4 or fields[0] != "D":
            failures.append(f"{run.name}: cannot read rec.txt line '{line}'")
            return
        records.append((int(fields[1]), int(fields[2]), int(fields[3], 16)))
    if len(records) != 512:
        failures.append(f"{run.name}: {len(records)} records read back, expected 512")
        return

    logs = sorted(run.glob("tick*.log"))
    ticks = {}
    for path in logs:
        ticks.update(read_ticks(path))

    # consecutive ticks, NORMAL before the trigger record and not in it
    compared = 0
    mismatches = 0
    previous = 0
    for index, tick, word in records:
        slots = [(word >> (16 * slot)) & 0xFFFF for slot in range(4)]
        if index > 0 and tick != records[index - 1][1] + 1:
            failures.append(f"{run.name}: record {index} holds tick {tick} after tick {records[index - 1][1]}")
        entry = ticks.get(tick)
        if entry is None or "sync" not in entry or "state" not in entry:
            failures.append(f"{run.name}: record {index} holds tick {tick}, which the tick log lacks")
            continue
        # omega is the current copy, written by imb_sync in the tick before
        before = ticks.get(tick - 1, {}).get("sync")
        want = {CODE_VP_MAG: (entry["sync"][SYNC_R_VP_MAG] >> 12) & 0xFFFF}
        if before:
            want[CODE_OMEGA] = (before[SYNC_R_OMEGA] >> 12) & 0xFFFF
        for slot, code in enumerate(codes):
            if code in want:
                compared += 1
                if slots[slot] != want[code]:
                    mismatches += 1
                    if code == CODE_OMEGA and slots[slot] == (entry["sync"][SYNC_R_OMEGA] >> 12) & 0xFFFF:
                        previous += 1
                    if mismatches <= 5:
                        failures.append(f"{run.name}: record {index} (tick {tick}) slot {slot} "
                                        f"{slots[slot]:04x}, tick log {want[code]:04x}")
            if code == CODE_STATE:
                compared += 1
                state = slots[slot] & 3
                if state != entry["state"]:
                    mismatches += 1
                    failures.append(f"{run.name}: record {index} (tick {tick}) state {state}, "
                                    f"tick log {entry['state']}")
                if index < trig_index and state != 0:
                    failures.append(f"{run.name}: record {index} before the trigger record in state {state}")
                if index == trig_index and state == 0:
                    failures.append(f"{run.name}: trigger record {index} in NORMAL")
    trigger_tick = records[trig_index][1]
    print(f"{run.name}: 512 records, trigger record {trig_index} holds tick {trigger_tick}, "
          f"{compared} slots compared with the tick log, {mismatches} differ, "
          f"{previous} of them hold the omega written in the same tick")
    for index in range(max(0, trig_index - 3), min(512, trig_index + 4)):
        tick = records[index][1]
        entry = ticks.get(tick, {})
        print(f"  record {index}: tick {tick}, state {entry.get('state', '-')}, "
              f"|V+| {(entry.get('sync', [0] * 40)[SYNC_R_VP_MAG]) / 2**20:.4f} pu")


runs = sorted(path.parent for path in build.glob("run*/rec.txt"))
if not runs:
    failures.append("no rec.txt in any run folder")
for run in runs:
    check_ring(run)

logs = sorted(build.glob("run*/tick*.log"))
print(f"{len(logs)} tick logs in {build}")
if not logs:
    failures.append("no tick logs")
status = 1
if logs:
    started = time.time()
    from imb_model import compare  # noqa: E402

    status = compare.main([str(path) for path in logs])
    print(f"model comparison {'passed' if status == 0 else 'failed'} in {time.time() - started:.1f} s")
for failure in failures:
    print(f"FAIL {failure}")
sys.exit(1 if failures or status else 0)
