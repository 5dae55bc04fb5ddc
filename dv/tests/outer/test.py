#!/usr/bin/env python3
"""Outer loop: document check and bit-exact replay of the logged ticks"""
import math
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model import engine  # noqa: E402

N_REGS = 14
N_FLAGS = 8
COEF_W = 18
Q_W = 32
ONE = 1 << 16

# step_t fields from the most significant bit down
STEP_LAYOUT = (
    ("mac", 1), ("start", 1), ("a_src", 2), ("a_idx", 6), ("b_src", 2),
    ("b_idx", 6), ("b_imm", 18), ("shift_ext", 1), ("shift", 5), ("wb", 1),
    ("wb_idx", 6), ("lim", 4), ("pred_en", 1), ("pred_pol", 1),
    ("pred_idx", 4), ("flag_mode", 2), ("flag_idx", 3),
)
STEP_W = sum(width for _, width in STEP_LAYOUT)

# side-logic constants of doc/outer.rst
W_STEPS = range(193, 198)
K_STEPS = range(221, 225)
R_LINK_ERR, R_FLOOR, R_SUM, R_ROOM, R_D_MINUS, R_D_PLUS, R_RADICAND = 0, 8, 9, 10, 11, 12, 13
R_RAMP_DIR = 9
K_KI, K_IMAX, K_NEG, K_REF_STEP = 2, 6, 15, 17
# KI_TS_DC is shifted right by this in SAG and RECOVERY
KI_RIDE_SHIFT = 3
# engine flags of the three step tests, any of which opens the integrator pair
STEP_FLAGS = (3, 4, 5)
# exports logged per tick: six engine inputs, cut_d, cut_q, the cut flags and the filtered i-dq
X_CUT_D, X_CUT_Q, X_FLAGS, X_I_NEG_D, X_I_NEG_Q = 6, 7, 8, 9, 10
CUT_D_ACT, CUT_Q_ACT = 1, 2
SUP_AFTER_STEP = 173
# the root of the measured |I-| starts at step 225, and r13 changes before step 250 reads it
I_NEG_ROOT_STEP = 225
NORMAL, SAG, RECOVERY, TRIP = 0, 1, 2, 3
STATE_NAMES = ("NORMAL", "SAG", "RECOVERY", "TRIP")
CFG_BASE = 0x280

failures = 0


def fail(message):
    global failures
    failures += 1
    if failures <= 20:
        print(f"  {message}")


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def decode_step(word):
    fields = {}
    position = STEP_W
    for name, width in STEP_LAYOUT:
        position -= width
        fields[name] = (word >> position) & ((1 << width) - 1)
    fields["b_imm"] = signed(fields["b_imm"], COEF_W)
    return fields


def simple_table(text, label):
    """Rows of the reST simple table that follows a label."""
    lines = text[text.index(f".. _{label}:"):].splitlines()
    rules = [number for number, line in enumerate(lines) if re.fullmatch(r"=+( +=+)*", line)]
    if len(rules) < 3:
        raise ValueError(f"table {label} not found")
    starts = [match.start() for match in re.finditer(r"=+", lines[rules[0]])]
    rows = []
    for line in lines[rules[1] + 1:rules[2]]:
        cells = []
        for index, start in enumerate(starts):
            end = starts[index + 1] if index + 1 < len(starts) else len(line)
            cells.append(line[start:end].strip())
        rows.append(cells)
    return rows


def parse_operand(text, sources):
    if text == "one":
        return sources["one"], 0
    match = re.fullmatch(r"r(\d+)|ext (\d+)|bank (\d+)|imm (-?\d+)", text)
    if not match:
        raise ValueError(f"bad operand {text}")
    if match.group(1):
        return sources["reg"], int(match.group(1))
    if match.group(2):
        return sources["ext"], int(match.group(2))
    if match.group(3):
        return sources["bank"], int(match.group(3))
    return sources["imm"], int(match.group(4))


def doc_schedule(text):
    """The schedule of doc/outer.rst as engine step dictionaries."""
    a_sources = {"reg": 0, "ext": 1, "bank": 2, "one": 3}
    b_sources = {"imm": 0, "bank": 1, "reg": 2, "ext": 3}
    steps = {}
    for cells in simple_table(text, "outer-schedule"):
        number, operation, a_text, b_text, shift, dest, clamp, predicate, flag = cells[:9]
        first, _, last = number.partition("-")
        step = {name: 0 for name, _ in STEP_LAYOUT}
        if operation != "nop":
            step["mac"] = 1
            step["start"] = int(operation == "start")
            step["a_src"], step["a_idx"] = parse_operand(a_text, a_sources)
            step["b_src"], value = parse_operand(b_text, b_sources)
            if step["b_src"] == b_sources["imm"]:
                step["b_imm"] = value
            else:
                step["b_idx"] = value
            step["shift"] = int(shift)
            if dest != "-":
                step["wb"] = 1
                step["wb_idx"] = int(dest.lstrip("r"))
            if clamp != "-":
                step["lim"] = int(clamp)
            if predicate != "-":
                match = re.fullmatch(r"([cf])(\d) = ([01])", predicate)
                step["pred_en"] = 1
                step["pred_pol"] = int(match.group(3))
                step["pred_idx"] = (N_FLAGS if match.group(1) == "c" else 0) + int(match.group(2))
            if flag != "-":
                match = re.fullmatch(r"(sign|clamp) f(\d)", flag)
                step["flag_mode"] = engine.FLAG_MODE["FL_SIGN" if match.group(1) == "sign"
                                                     else "FL_CLAMP"]
                step["flag_idx"] = int(match.group(2))
        for index in range(int(first), int(last or first) + 1):
            if index in steps:
                raise ValueError(f"step {index} listed twice")
            steps[index] = dict(step)
    count = max(steps) + 1
    if sorted(steps) != list(range(count)):
        raise ValueError("schedule has gaps")
    return [steps[index] for index in range(count)]


def doc_bank(text):
    """Reset values and write masks of the bank table of doc/regs_outer.rst."""
    words = []
    for cells in simple_table(text, "outer-bank"):
        number, _, form, reset = cells[:4]
        if int(number) != len(words):
            raise ValueError(f"bank word {number} out of order")
        mask = 0xFFFFFFFF if form == "Q12.20" else 0x3FFFF
        words.append((int(reset.replace("_", ""), 16), mask))
    return words


def doc_cfg_reset(text):
    """Reset values of the configuration words, by word, from the region table."""
    words = {}
    lines = text.splitlines()
    for index, line in enumerate(lines):
        match = re.fullmatch(r"\s+\* - (0x2[0-9A-F]{2})(?: to (0x2[0-9A-F]{2}))?", line)
        if not match:
            continue
        access = lines[index + 2].strip().lstrip("- ")
        if access != "RW":
            continue
        first = int(match.group(1), 16)
        resets = [int(value.strip().replace("_", ""), 0)
                  for value in lines[index + 3].strip().lstrip("- ").split(",")]
        for offset, value in enumerate(resets):
            words[(first - CFG_BASE) // 4 + offset] = value
    return words


def divide(numerator, denominator):
    numerator &= 0xFFFFFFFF
    denominator &= 0xFFFFFFFF
    if numerator >= denominator:
        return ONE
    return (numerator << 16) // denominator


def root(radicand):
    radicand = signed(radicand, Q_W)
    return 0 if radicand < 0 else math.isqrt(radicand << 20)


def q15(value):
    return engine.sat((signed(value, Q_W) + 16) >> 5, COEF_W)


class Supervisor:
    """The state machine of doc/outer.rst."""

    def __init__(self):
        self.state = NORMAL
        self.ticks = 0
        self.env = [0] * 4

    def evaluate(self, vm, run, tripped, cfg, ramp_hold):
        sup_en = (cfg[0] >> 2) & 1
        enter, leave, ramp = signed(cfg[1], Q_W), signed(cfg[2], Q_W), cfg[3] & 0xFFFF
        active = sup_en and run and self.state != TRIP
        counts = []
        expired = False
        for i in range(4):
            below = active and vm < signed(cfg[4 + i], Q_W)
            count = min(self.env[i] + 1, 0xFFFF) if below else 0
            counts.append(count)
            limit = cfg[8 + i] & 0xFFFF
            if active and limit and count >= limit:
                expired = True
        state = self.state
        held = ramp_hold and self.state == RECOVERY
        if self.state == TRIP:
            if not tripped:
                state = NORMAL
        elif not (sup_en and run):
            state = NORMAL
        elif expired:
            state = TRIP
        elif self.state == NORMAL:
            if vm < enter:
                state = SAG
        elif self.state == SAG:
            if vm > leave:
                state = RECOVERY
        elif vm < enter:
            state = SAG
        elif not held and self.ticks + 1 >= ramp:
            state = NORMAL
        change = state != self.state
        trip = change and state == TRIP
        if change:
            self.ticks = 0
        elif not held:
            self.ticks = min(self.ticks + 1, 0xFFFF)
        self.env = [0] * 4 if state == TRIP else counts
        self.state = state
        if state == RECOVERY:
            weight = divide(self.ticks, max(ramp, 1))
        else:
            weight = divide(0, 1) if state == SAG else divide(1, 1)
        return change, trip, weight


class TickEnv:
    """Engine inputs and side logic of one outer tick."""

    def __init__(self, eng, bank, cfg, exports, run, sup, current):
        self.eng = eng
        self.bank = bank
        words = [signed(word, Q_W) for word in exports]
        self.a_words = words[:6] + [words[X_CUT_Q], words[X_I_NEG_D], words[X_I_NEG_Q],
                                    signed(current[1], Q_W)]
        self.cut_d, self.cut_q = words[X_CUT_D], words[X_CUT_Q]
        self.cut_flags = exports[X_FLAGS]
        self.run = run
        self.cfg = cfg
        self.droop = (cfg[0] >> 1) & 1
        self.sup = sup
        self.weight = None
        self.events = (False, False)
        k_neg = signed(bank[K_NEG], COEF_W)
        self.k_neg_abs = min(abs(k_neg), (1 << (COEF_W - 1)) - 1)
        self.scale = None
        self.i_neg_root = 0

    def coef(self, index):
        return self.bank[index]

    def a_ext(self, index, number):
        return self.a_words[index]

    def ramp_hold(self):
        """The recovery ramp moves against a cut of iq+."""
        direction = signed(self.eng.regs[R_RAMP_DIR], Q_W)
        return bool(self.cut_flags & CUT_Q_ACT) and direction != 0 \
            and (direction < 0) != (self.cut_q < 0)

    def supervise(self, tripped):
        """The evaluation in clock S, after step 172 has written the ramp direction."""
        vm = self.a_words[2]
        change, trip, self.weight = self.sup.evaluate(vm, self.run, tripped, self.cfg,
                                                      self.ramp_hold())
        self.events = (change, trip)

    def help_word(self, number):
        if number in W_STEPS:
            return self.weight
        if number in K_STEPS:
            if self.scale is None:
                self.scale = divide(self.eng.regs[R_ROOM], self.eng.regs[R_SUM])
            return self.scale
        raise ValueError(f"step {number} reads the helper outside its windows")

    def b_ext(self, index, number):
        if index == 0:
            return self.help_word(number)
        if index == 1:
            return ONE - self.help_word(number)
        if index == 2:
            return self.k_neg_abs
        if index == 3:
            return q15(self.eng.regs[R_D_MINUS])
        if index == 4:
            return q15(self.eng.regs[R_D_PLUS])
        return self.ki()

    def ki(self):
        """Integral gain, shifted right in SAG and RECOVERY, zero for a step in the direction
        of a cut of id+."""
        gain = signed(self.bank[K_KI], COEF_W)
        step_up = (signed(self.eng.regs[R_LINK_ERR], Q_W) < 0) == (gain < 0)
        hold = bool(self.cut_flags & CUT_D_ACT) and ((self.cut_d < 0) == step_up)
        if self.sup.state in (SAG, RECOVERY):
            gain >>= KI_RIDE_SHIFT
        return 0 if hold else gain

    def shift_ext(self, number):
        return 0

    def limit(self, pair):
        if pair == 1:
            return 0, 0x7FFFFFFF
        if pair == 2:
            high = max(root(self.eng.regs[R_RADICAND]), signed(self.eng.regs[R_FLOOR], Q_W))
            return (~high) & 0xFFFFFFFF, high & 0xFFFFFFFF
        if pair == 3:
            return 0, self.bank[K_IMAX]
        if pair == 4:
            return self.i_neg_root, 0x7FFFFFFF
        if pair == 5:
            return (~self.bank[K_REF_STEP]) & 0xFFFFFFFF, self.bank[K_REF_STEP]
        if pair == 6:
            if any(self.eng.flags[index] for index in STEP_FLAGS):
                return 0x80000000, 0x7FFFFFFF
            return self.limit(2)
        return 0, 0

    def cond(self, index, number):
        if index == 0:
            return self.run and self.sup.state != TRIP
        if index == 1:
            return self.droop
        if index == 2:
            return self.sup.state == SAG
        if index == 3:
            return self.sup.state in (SAG, RECOVERY)
        return 0


def replay(path, table):
    """Run every logged outer tick through the engine model and side logic."""
    eng = engine.Engine(table, [0] * N_REGS, name="outer")
    sup = Supervisor()
    current = [0] * 4
    ticks = 0
    pending = {}
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        where = f"{path.parent.name} line {line_number}"
        if kind == "Z":
            eng.reset()
            sup = Supervisor()
            current = [0] * 4
            pending = {}
        elif kind == "T":
            pending = {"outer": int(fields[2]), "run": int(fields[3]), "tripped": int(fields[4]),
                       "ran": False}
        elif kind in ("B", "C", "X"):
            pending[kind] = [int(word, 16) for word in fields[1:]]
        elif kind == "R":
            env = TickEnv(eng, pending["B"], pending["C"], pending["X"], pending["run"], sup,
                          current)

            # Steps from 174 on write back after S, so they see the new state.
            def evaluate_before(number, engine, env=env, tripped=pending["tripped"]):
                if number == SUP_AFTER_STEP:
                    env.supervise(tripped)
                if number == I_NEG_ROOT_STEP - 1:
                    env.i_neg_root = root(engine.regs[R_RADICAND])
            eng.run(env, evaluate_before)
            change, trip = env.events
            seen = [int(word, 16) for word in fields[1:1 + N_REGS]]
            seen_flags, seen_state, seen_ticks, seen_trip, seen_change = (
                int(fields[1 + N_REGS], 16), *[int(word) for word in fields[2 + N_REGS:6 + N_REGS]])
            expected = eng.reg_words()
            for index in range(N_REGS):
                if seen[index] != expected[index]:
                    fail(f"{where}: r{index} seen {seen[index]:08x} expected {expected[index]:08x}")
            if seen_flags != eng.flag_word:
                fail(f"{where}: flags seen {seen_flags:02x} expected {eng.flag_word:02x}")
            if (seen_state, seen_ticks) != (sup.state, sup.ticks):
                fail(f"{where}: state {STATE_NAMES[seen_state]} {seen_ticks} expected "
                     f"{STATE_NAMES[sup.state]} {sup.ticks}")
            if (seen_trip, seen_change) != (int(trip), int(change)):
                fail(f"{where}: events {seen_trip} {seen_change} expected {int(trip)} {int(change)}")
            pending["ran"] = True
            ticks += 1
        elif kind == "O":
            if pending.get("ran"):
                current = [eng.reg_words()[index] for index in range(3, 7)]
            seen = [int(word, 16) for word in fields[1:5]]
            if seen != current:
                fail(f"{where}: current copy {seen} expected {current}")
        else:
            fail(f"{where}: unknown record {kind}")
    return ticks


def main():
    build = Path(sys.argv[1])
    started = time.time()
    outer_doc = (ROOT / "doc" / "outer.rst").read_text()
    regs_doc = (ROOT / "doc" / "regs_outer.rst").read_text()

    print("outer: schedule in doc/outer.rst against the compiled table")
    table = doc_schedule(outer_doc)
    dump = (build / "run1" / "outer_table.log").read_text().splitlines()
    compiled = [decode_step(int(line.split()[2], 16)) for line in dump if line.startswith("S ")]
    if len(compiled) != len(table):
        fail(f"table has {len(compiled)} steps, document {len(table)}")
    match = re.search(r"table of (\d+) steps", outer_doc)
    if not match or int(match.group(1)) != len(compiled):
        fail("the step count in the text differs from the table")
    for number, (seen, expected) in enumerate(zip(compiled, table)):
        for name, _ in STEP_LAYOUT:
            if seen[name] != expected[name]:
                fail(f"step {number} field {name}: table {seen[name]} document {expected[name]}")

    print("outer: three-step rule on the documented schedule")
    try:
        engine.check_table(table)
    except engine.ScheduleError as error:
        fail(str(error))

    print("outer: bank in doc/regs_outer.rst against OUTER_BANK_RESET and OUTER_BANK_WMASK")
    bank = doc_bank(regs_doc)
    compiled_bank = [(int(line.split()[2], 16), int(line.split()[3], 16))
                     for line in dump if line.startswith("K ")]
    if len(compiled_bank) != len(bank):
        fail(f"bank has {len(compiled_bank)} words, document {len(bank)}")
    for number, (seen, expected) in enumerate(zip(compiled_bank, bank)):
        if seen != expected:
            fail(f"bank word {number}: compiled {seen[0]:08x}/{seen[1]:08x} "
                 f"document {expected[0]:08x}/{expected[1]:08x}")

    print("outer: configuration reset values against OUTER_CFG_RESET")
    cfg = doc_cfg_reset(regs_doc)
    compiled_cfg = {int(line.split()[1]): int(line.split()[2], 16)
                    for line in dump if line.startswith("G ")}
    if sorted(cfg) != sorted(compiled_cfg):
        fail(f"configuration words {sorted(cfg)} against {sorted(compiled_cfg)}")
    for word, value in cfg.items():
        if compiled_cfg.get(word) != value:
            fail(f"configuration word {word}: compiled {compiled_cfg.get(word)} document {value}")

    total = 0
    logs = sorted(build.glob("run*/outer_ticks.log"))
    if not logs:
        fail("no tick logs")
    for path in logs:
        ticks = replay(path, table)
        print(f"outer: {path.parent.name} replayed {ticks} outer ticks bit for bit")
        if ticks == 0 and "helper" not in (path.parent / "sim.log").read_text()[:80]:
            fail(f"{path.parent.name}: no complete tick")
        total += ticks

    print(f"outer: {total} ticks, {failures} mismatches, {time.time() - started:.1f} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
