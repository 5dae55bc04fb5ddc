#!/usr/bin/env python3
"""Engine log check against the model engine arithmetic"""
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model import engine  # noqa: E402

N_REGS = 64
N_FLAGS = 8
Q_MAX = (1 << 31) - 1
Q_MIN = -(1 << 31)
ACC_MAX = (1 << 35) - 1
ACC_MIN = -(1 << 35)

# step_t fields from the most significant bit down
STEP_LAYOUT = (
    ("mac", 1), ("start", 1), ("a_src", 2), ("a_idx", 6), ("b_src", 2),
    ("b_idx", 6), ("b_imm", 18), ("shift_ext", 1), ("shift", 5), ("wb", 1),
    ("wb_idx", 6), ("lim", 4), ("pred_en", 1), ("pred_pol", 1),
    ("pred_idx", 4), ("flag_mode", 2), ("flag_idx", 3),
)
STEP_W = sum(width for _, width in STEP_LAYOUT)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def decode_step(word):
    fields = {}
    position = STEP_W
    for name, width in STEP_LAYOUT:
        position -= width
        fields[name] = (word >> position) & ((1 << width) - 1)
    fields["b_imm"] = signed(fields["b_imm"], 18)
    return fields


class Replay:
    """Replay the logged steps through the model arithmetic."""

    def __init__(self, name):
        self.name = name
        self.errors = 0
        self.steps = 0
        self.cover = {}
        self.reset_values = None
        self.coef = []

    def hit(self, point):
        self.cover[point] = self.cover.get(point, 0) + 1

    def error(self, text):
        self.errors += 1
        if self.errors <= 20:
            print(f"  {self.name}: {text}")

    def reset(self):
        self.regs = list(self.reset_values)
        self.acc = 0
        self.flags = [0] * N_FLAGS

    def flag_word(self):
        return sum(bit << index for index, bit in enumerate(self.flags))

    def step(self, fields):
        (tick, number, word, a_ext, b_ext, shift_ext, cond, lo, hi, flags_before,
         wb_seen, wb_idx_seen, data_seen) = fields
        s = decode_step(word)
        where = f"tick {tick} step {number}"
        self.steps += 1

        if flags_before != self.flag_word():
            self.error(f"{where}: flags {flags_before:02x} before the step, "
                       f"model {self.flag_word():02x}")

        if not s["mac"]:
            if wb_seen:
                self.error(f"{where}: bubble wrote r{wb_idx_seen}")
            self.hit("bubble")
            return

        # operands
        if s["a_src"] == 0:
            a = self.regs[s["a_idx"]]
        elif s["a_src"] == 1:
            a = signed(a_ext, 32)
        elif s["a_src"] == 2:
            a = self.coef[s["a_idx"]]
        else:
            a = engine.Q_ONE
        if s["b_src"] == 0:
            b = s["b_imm"]
        elif s["b_src"] == 1:
            b = signed(self.coef[s["b_idx"]], 18)
        elif s["b_src"] == 2:
            b = engine.b_reg(self.regs[s["b_idx"]])
            if b == (1 << 17) - 1 and self.regs[s["b_idx"]] >> 14 == (1 << 17) - 1:
                self.hit("b_reg saturated")
        else:
            b = signed(b_ext, 18)
        shift = shift_ext if s["shift_ext"] else s["shift"]
        self.hit(f"a_src {s['a_src']}")
        self.hit(f"b_src {s['b_src']}")
        self.hit(f"shift {shift}")
        if s["shift_ext"]:
            self.hit("shift_ext")

        # arithmetic from the model
        exact = engine.round_shift(a * b, shift)
        if not ACC_MIN <= exact <= ACC_MAX:
            self.hit("product saturated")
        if shift and (a * b) >> shift == ACC_MAX and (a * b) >> (shift - 1) & 1:
            self.hit("round at the maximum")
        base = 0 if s["start"] else self.acc
        product = max(ACC_MIN, min(ACC_MAX, exact))
        if not s["start"]:
            self.hit("accumulate")
            if not ACC_MIN <= base + product <= ACC_MAX:
                self.hit("accumulator saturated")
        self.acc, w = engine.mac(a, b, shift, self.acc, s["start"])
        if not Q_MIN <= self.acc <= Q_MAX:
            self.hit("write-back saturated")

        value, clamp_hit = w, False
        if s["lim"]:
            value, clamp_hit = engine.clamp(w, signed(lo, 32), signed(hi, 32))
            if w > signed(hi, 32):
                self.hit("clamp high")
            elif w < signed(lo, 32):
                self.hit("clamp low")
            else:
                self.hit("clamp pass")

        write = bool(s["wb"])
        if s["pred_en"]:
            index = s["pred_idx"]
            condition = self.flags[index] if index < N_FLAGS else (cond >> (index - N_FLAGS)) & 1
            passed = condition == s["pred_pol"]
            self.hit(f"predicate {'flag' if index < N_FLAGS else 'cond'} "
                     f"{'pass' if passed else 'block'}")
            write = write and passed

        if s["flag_mode"] == 1:
            self.flags[s["flag_idx"]] = int(clamp_hit)
            self.hit(f"clamp flag {int(clamp_hit)}")
        elif s["flag_mode"] == 2:
            self.flags[s["flag_idx"]] = int(value < 0)
            self.hit(f"sign flag {int(value < 0)}")

        # compare the write-back
        if write != bool(wb_seen):
            self.error(f"{where}: write strobe {wb_seen}, model {int(write)}")
        elif write:
            if wb_idx_seen != s["wb_idx"]:
                self.error(f"{where}: wrote r{wb_idx_seen}, model r{s['wb_idx']}")
            if signed(data_seen, 32) != value:
                self.error(f"{where}: a {a} b {b} shift {shift}: wrote {signed(data_seen, 32)}, "
                           f"model {value}")
            self.regs[s["wb_idx"]] = value

    def done(self, tick, flags, words):
        if flags != self.flag_word():
            self.error(f"tick {tick}: flags {flags:02x} at done, model {self.flag_word():02x}")
        for index, word in enumerate(words):
            if signed(word, 32) != self.regs[index]:
                self.error(f"tick {tick}: r{index} {signed(word, 32)} at done, "
                           f"model {self.regs[index]}")

    def run(self, path):
        for line in path.read_text().splitlines():
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "I":
                self.reset_values = [signed(int(word, 16), 32) for word in parts[1:]]
                self.reset()
            elif kind == "X":
                self.reset()
                self.hit("reset")
            elif kind == "C":
                self.coef = [signed(int(word, 16), 32) for word in parts[2:]]
            elif kind == "W":
                tick, number = int(parts[1]), int(parts[2])
                values = [int(word, 16) for word in parts[3:11]]
                wb_seen, wb_idx = int(parts[11]), int(parts[12])
                data = int(parts[13], 16)
                self.step([tick, number] + values + [wb_seen, wb_idx, data])
            elif kind == "D":
                self.done(int(parts[1]), int(parts[2], 16), [int(w, 16) for w in parts[3:]])
            else:
                self.error(f"unparsed line: {line[:40]}")


def check_hazard_rule():
    """The table check must reject a read two steps after a write."""
    print("hazard check: elaborating a legal and an illegal table")
    failures = 0
    for case, expect_error in (("legal", False), ("illegal", True)):
        result = subprocess.run(
            ["verilator", "--lint-only", "-Wno-lint", "-Wno-style",
             "+incdir+rtl/pkg", "rtl/pkg/imb_pkg.sv", "rtl/pkg/imb_reg_pkg.sv",
             "rtl/pkg/imb_sched_pkg.sv",
             "rtl/eng/imb_eng_check.sv", "dv/tests/eng/tb_eng_check.sv",
             f"-GCASE_ILLEGAL={int(expect_error)}", "--top-module", "tb_eng_check"],
            cwd=ROOT, capture_output=True, text=True, check=False)
        rejected = result.returncode != 0 and "imb_eng_check" in result.stderr
        print(f"  {case} table: {'rejected' if rejected else 'accepted'}")
        if rejected != expect_error:
            print(result.stderr[-2000:])
            failures += 1
    return failures


REQUIRED = (
    ["a_src 0", "a_src 1", "a_src 2", "a_src 3", "b_src 0", "b_src 1", "b_src 2", "b_src 3"]
    + [f"shift {s}" for s in range(32)]
    + ["shift_ext", "product saturated", "round at the maximum", "accumulate", "accumulator saturated",
       "write-back saturated", "b_reg saturated", "clamp high", "clamp low", "clamp pass",
       "clamp flag 0", "clamp flag 1", "sign flag 0", "sign flag 1",
       "predicate flag pass", "predicate flag block", "predicate cond pass",
       "predicate cond block", "bubble", "reset"]
)


def main():
    started = time.time()
    build = Path(sys.argv[1])
    logs = sorted(build.glob("run*/eng.log"))
    if not logs:
        print("no engine logs found")
        return 1
    total_errors = 0
    cover = {}
    for path in logs:
        replay = Replay(path.parent.name)
        replay.run(path)
        print(f"{path.parent.name}: {replay.steps} steps, {replay.errors} mismatches")
        total_errors += replay.errors
        for point, count in replay.cover.items():
            cover[point] = cover.get(point, 0) + count

    missing = [point for point in REQUIRED if point not in cover]
    print(f"coverage: {len(REQUIRED) - len(missing)} of {len(REQUIRED)} points hit")
    for point in missing:
        print(f"  not covered: {point}")

    hazard_failures = check_hazard_rule()
    print(f"wall time {time.time() - started:.1f} s")
    if total_errors or missing or hazard_failures:
        print("FAILED")
        return 1
    print("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
