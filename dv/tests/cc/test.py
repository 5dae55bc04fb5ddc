#!/usr/bin/env python3
"""Current control: document check and bit-exact replay of the logged ticks"""
import math
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from imb_model import engine  # noqa: E402

N_FLAGS = 8
Q_W = 32
COEF_W = 18
OMEGA_SHIFT = 6
TRIG_PAD = 4
GAIN_ONE = 1 << 14

# step_t fields from the most significant bit down
STEP_LAYOUT = (
    ("mac", 1), ("start", 1), ("a_src", 2), ("a_idx", 6), ("b_src", 2),
    ("b_idx", 6), ("b_imm", 18), ("shift_ext", 1), ("shift", 5), ("wb", 1),
    ("wb_idx", 6), ("lim", 4), ("pred_en", 1), ("pred_pol", 1),
    ("pred_idx", 4), ("flag_mode", 2), ("flag_idx", 3),
)
STEP_W = sum(width for _, width in STEP_LAYOUT)

# bank words read by the side logic
K_FF = 15
K_INT_MAX = 17
K_OUT_MAX = 18
K_REFS = (19, 20, 23, 24)
K_R_SS = 29
K_R_G = 30
K_X_G = 31
K_CUT_LAG = 35

# helper operations of the cut as (start step, operation, operand register,
# denominator register), the root and divide clock counts, and the registers
# and steps of the cut. The admittance divide takes 2^18 over r8.
HELPER = ((9, "divide", None, 8), (26, "root", 11, None), (53, "divide", 11, None),
          (73, "root", 16, None), (100, "root", 11, None), (127, "divide", 6, None))
ADM_NUM = 1 << 18
HELPER_CLOCKS = {"root": 26, "divide": 16}
SCALE_ONE = 1 << 16
LAG_ONE = 1 << 17
LAG_SPAN = 1 << 20
STEP_VOLT = 71
STEP_LAG_FLAG = 84
R_LAG = (25, 26)
HOLD_BAND = 1 << 15
Q_MAX = (1 << 31) - 1

# condition numbers of the side logic, with the error and output flags of
# the axis that each integrator condition compares
C_RUN = 0
C_AXES = {1: (0, 2), 2: (1, 3), 3: (4, 6), 4: (5, 7)}
C_TICKED = 5
C_STOPPED = 6
C_LAGGING = 7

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
    key, value = operand_kind(text)
    if sources.get(key) is None:
        raise ValueError(f"operand {text} not allowed here")
    return sources[key], value


def operand_kind(text):
    if text == "one":
        return "one", 0
    match = re.fullmatch(r"r(\d+)|ext (\d+)|bank (\d+)|imm (-?\d+)|reg r(\d+)", text)
    if not match:
        raise ValueError(f"bad operand {text}")
    if match.group(1):
        return "reg", int(match.group(1))
    if match.group(2):
        return "ext", int(match.group(2))
    if match.group(3):
        return "bank", int(match.group(3))
    if match.group(5):
        return "breg", int(match.group(5))
    return "imm", int(match.group(4))


def doc_schedule(text, label):
    """A schedule of doc/cc.rst as engine step dictionaries."""
    a_sources = {"reg": 0, "ext": 1, "bank": 2, "one": 3, "breg": None}
    b_sources = {"imm": 0, "bank": 1, "breg": 2, "ext": 3, "reg": None, "one": None}
    steps = {}
    for cells in simple_table(text, label):
        number, operation, a_text, b_text, shift, dest, clamp, predicate, flag = cells[:9]
        first, _, last = number.partition("-")
        numbers = range(int(first), int(last or first) + 1)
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
            if shift == "frame":
                step["shift_ext"] = 1
            else:
                step["shift"] = int(shift)
            if dest != "-":
                step["wb"] = 1
                step["wb_idx"] = int(dest.lstrip("r"))
            if clamp != "-":
                step["lim"] = int(clamp)
            if predicate != "-":
                match = re.fullmatch(r"c(\d) = ([01])", predicate)
                step["pred_en"] = 1
                step["pred_pol"] = int(match.group(2))
                step["pred_idx"] = N_FLAGS + int(match.group(1))
            if flag != "-":
                match = re.fullmatch(r"sign f(\d)", flag)
                step["flag_mode"] = engine.FLAG_MODE["FL_SIGN"]
                step["flag_idx"] = int(match.group(1))
        for index in numbers:
            if index in steps:
                raise ValueError(f"step {index} listed twice")
            steps[index] = dict(step)
    count = max(steps) + 1
    if sorted(steps) != list(range(count)):
        raise ValueError("schedule has gaps")
    return [steps[index] for index in range(count)]


def doc_bank(text):
    """Reset values and write masks of doc/regs_cc.rst."""
    words = []
    for cells in simple_table(text, "cc-bank"):
        number, _, form, reset = cells[:4]
        if int(number) != len(words):
            raise ValueError(f"bank word {number} out of order")
        mask = 0xFFFFFFFF if form == "Q12.20" else 0x3FFFF
        words.append((int(reset.replace("_", ""), 16), mask))
    return words


class SideState:
    """Side-logic registers that cross ticks: run_last_r, k_ff_last_r, k_ff_seen_r."""

    def __init__(self):
        self.run_r = 0
        self.run_last = 0
        self.k_ff_last = 0
        self.k_ff_seen = 0
        self.help = 0
        self.lag = 0
        self.apex = None


class TickEnv:
    """Engine inputs and side logic of one tick, as doc/cc.rst gives them."""

    def __init__(self, eng, pending, state):
        self.eng = eng
        frame = pending["frame"]
        raw = [signed(word, 26) for word in frame[:12]]
        norm = frame[12]
        self.shift = (norm >> 27) & 0x1F
        mant = (norm >> 9) & 0x3FFFF
        omega, sin_cur, cos_cur, vp_d, vp_q, vn_d, vn_q, dv_d, dv_q, backstop, sat = \
            pending["side"]
        sin_cur = signed(sin_cur, COEF_W)
        cos_cur = signed(cos_cur, COEF_W)
        self.run = pending["run"]
        self.host = pending["host"]
        self.bank = pending["bank"]
        if self.host:
            refs = [signed(self.bank[word], Q_W) for word in K_REFS]
        else:
            refs = [signed(word, Q_W) for word in pending["outer"]]

        # feedback of the modulator, taken only after a running tick
        state.run_last, state.run_r = state.run_r, self.run
        if not state.run_last:
            dv_d = dv_q = backstop = sat = 0
        self.a_words = raw[3:9] + [signed(word, Q_W) for word in (vp_d, vp_q, vn_d, vn_q)]
        self.a_words += [sin_cur << TRIG_PAD] + refs + [signed(dv_d, Q_W), signed(dv_q, Q_W)]
        self.a_words += [signed(word, Q_W) for word in pending["sequences"]]
        omega = signed(omega, Q_W)
        omega_b = engine.sat((omega + (1 << (OMEGA_SHIFT - 1))) >> OMEGA_SHIFT, COEF_W)
        omega_neg = engine.sat(-omega_b, COEF_W)

        # preset while stopped, gain move while running
        k_ff = signed(self.bank[K_FF], COEF_W)
        if not self.run:
            keep, move = 0, engine.sat(GAIN_ONE - k_ff, COEF_W)
        else:
            keep = GAIN_ONE
            move = engine.sat(state.k_ff_last - k_ff, COEF_W) if state.k_ff_seen else 0
        state.k_ff_last, state.k_ff_seen = k_ff, 1
        self.b_words = [mant, cos_cur, sin_cur, omega_b, omega_neg, keep, move, -sin_cur]
        self.sat = sat
        self.backstop = backstop

    def coef(self, index):
        return self.bank[index]

    def a_ext(self, index, number):
        return self.a_words[index] if index < len(self.a_words) else 0

    def b_ext(self, index, number):
        return self.b_words[index] if index < len(self.b_words) else 0

    def shift_ext(self, number):
        return self.shift

    def limit(self, pair):
        if pair == 1:
            high = self.bank[K_INT_MAX]
        elif pair == 2:
            high = self.bank[K_OUT_MAX]
        elif pair == 3:
            return 0, 0x7FFFFFFF
        else:
            return 0, 0
        return (~high) & 0xFFFFFFFF, high

    def cond(self, index, number):
        flags = self.eng.flags
        if index == C_RUN:
            return self.run
        if index in C_AXES:
            error, output = C_AXES[index]
            held = self.sat and flags[error] == flags[output]
            if index >= 3:
                held = held or self.backstop
            return int(self.run and not held)
        return 0


class CutEnv:
    """Engine inputs and side logic of the cut at the apex, as doc/cc.rst gives them.

    The run state, the reference in use and the lag flag are those that the
    tick before left.
    """

    def __init__(self, eng, apex, bank, state):
        self.eng = eng
        self.bank = bank
        self.state = state
        host, vp_d, vp_q, vlim, imax, vn_mag, damp_share, *outer = apex
        if host:
            refs = [signed(self.bank[word], Q_W) for word in K_REFS]
        else:
            refs = [signed(word, Q_W) for word in outer]
        self.a_words = {6: vp_d, 7: vp_q, 21: vlim, 22: imax, 24: vn_mag, 25: damp_share}
        self.a_words = {index: signed(word, Q_W) for index, word in self.a_words.items()}
        self.a_words.update({11 + axis: refs[axis] for axis in range(4)})
        self.vlim = self.a_words[21]
        self.negated = {8: K_R_SS, 9: K_X_G, 13: K_R_G}
        self.help_ops = [(0, state.help)]
        self.volt_cut = False
        self.lag_before = state.lag

    # root and divide helper: an operation started at step P reads its
    # operand as the register file holds it after step P - 3 and is read by
    # steps P + N + 1 and later. The voltage flag is the quotient read by
    # the first target step, and the lag flag is taken once both lag
    # products are written.
    def hook(self, number, eng):
        if number == STEP_VOLT:
            self.volt_cut = self.help(STEP_VOLT) < SCALE_ONE
        if number == STEP_LAG_FLAG - 3:
            self.state.lag = int(self.lagging())
        for start, operation, register, den in HELPER:
            if number == start - 3:
                if operation == "root":
                    operand = eng.regs[register] & 0xFFFFFFFF
                    value = 0 if operand >> 31 else math.isqrt(operand << 20)
                else:
                    operand = ADM_NUM if den is not None else eng.regs[register] & 0xFFFFFFFF
                    divisor = (eng.regs[den] & 0xFFFFFFFF) if den is not None else self.help(start)
                    value = SCALE_ONE if operand >= divisor else (operand << 16) // divisor
                self.help_ops.append((start + HELPER_CLOCKS[operation] + 1, value))

    def help(self, number):
        return [value for ready, value in self.help_ops if ready <= number][-1]

    def lagging(self):
        far = any(abs(signed(self.eng.regs[index], Q_W)) > LAG_SPAN for index in R_LAG)
        return self.volt_cut or far

    def coef(self, index):
        return self.bank[index]

    def a_ext(self, index, number):
        if index == 23:
            return self.help(number)
        return self.a_words.get(index, 0)

    def keep_lag(self):
        """One minus the lag gain, 0 after a stopped tick or when neither the cut nor the lag of
        the last cut acts."""
        if not self.state.run_r or not (self.volt_cut or self.lag_before):
            return 0
        return engine.sat(LAG_ONE - signed(self.bank[K_CUT_LAG], COEF_W), COEF_W)

    def b_ext(self, index, number):
        if index in (10, 11):
            return (self.help(number) & 0x3FFFF) - (SCALE_ONE if index == 11 else 0)
        if index == 12:
            return self.keep_lag()
        if index in self.negated:
            return engine.sat(-signed(self.bank[self.negated[index]], COEF_W), COEF_W)
        return 0

    def shift_ext(self, number):
        return 0

    def limit(self, pair):
        if pair == 3:
            return 0, 0x7FFFFFFF
        if pair == 4:
            return self.vlim - HOLD_BAND, self.vlim
        return 0, 0

    def cond(self, index, number):
        if index == C_TICKED:
            return self.state.k_ff_seen
        if index == C_STOPPED:
            return int(self.state.k_ff_seen and not self.state.run_r)
        if index == C_LAGGING:
            return int(self.lagging())
        return 0


def replay(path, table, cut_table, reset):
    """Run every complete tick of a log through the engine model, the cut at each apex."""
    n_regs = len(reset)
    eng = engine.Engine(table, reset, name="cc")
    cut = engine.Engine(cut_table, reset, name="cc cut")
    state = SideState()
    ticks = 0
    pending = {}
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "Z":
            eng.reset()
            state = SideState()
            pending = {}
        elif kind == "A":
            state.apex = [int(fields[1])] + [int(word, 16) for word in fields[2:12]]
        elif kind == "P":
            bank = [int(word, 16) for word in fields[1:]]
            env = CutEnv(cut, state.apex, bank, state)
            cut.regs, cut.acc, cut.flags = eng.regs, eng.acc, eng.flags
            cut.run(env, env.hook)
            eng.acc, eng.flags = cut.acc, cut.flags
            state.help = env.help(len(cut_table))
        elif kind == "T":
            pending = {"run": int(fields[2]), "host": int(fields[3])}
        elif kind == "F":
            pending["frame"] = [int(word, 16) for word in fields[1:]]
        elif kind == "B":
            pending["bank"] = [int(word, 16) for word in fields[1:]]
        elif kind == "X":
            pending["side"] = [int(word, 16) for word in fields[1:10]] + [int(fields[10]),
                                                                          int(fields[11])]
        elif kind == "O":
            pending["outer"] = [int(word, 16) for word in fields[1:5]]
        elif kind == "V":
            pending["sequences"] = [int(word, 16) for word in fields[1:5]]
        elif kind == "R":
            env = TickEnv(eng, pending, state)
            eng.run(env)
            seen = [int(word, 16) for word in fields[1:1 + n_regs]]
            seen_flags = int(fields[1 + n_regs], 16)
            expected = eng.reg_words()
            for index in range(n_regs):
                if seen[index] != expected[index]:
                    fail(f"{path.parent.name} line {line_number}: r{index} seen "
                         f"{seen[index]:08x} expected {expected[index]:08x}")
            if seen_flags != eng.flag_word:
                fail(f"{path.parent.name} line {line_number}: flags seen {seen_flags:02x} "
                     f"expected {eng.flag_word:02x}")
            ticks += 1
            pending = {}
        else:
            fail(f"{path.name} line {line_number}: unknown record {kind}")
    return ticks


def main():
    build = Path(sys.argv[1])
    started = time.time()
    cc_doc = (ROOT / "doc" / "cc.rst").read_text()
    regs_doc = (ROOT / "doc" / "regs_cc.rst").read_text()

    dump = (build / "run1" / "cc_table.log").read_text().splitlines()
    tables = {}
    for kind, label, name in (("S", "cc-schedule", "frame"), ("U", "cc-cut-schedule", "cut")):
        print(f"cc: {name} schedule in doc/cc.rst against the compiled table")
        table = doc_schedule(cc_doc, label)
        compiled = [decode_step(int(line.split()[2], 16)) for line in dump
                    if line.startswith(kind + " ")]
        if len(compiled) != len(table):
            fail(f"{name} table has {len(compiled)} steps, document {len(table)}")
        for number, (seen, expected) in enumerate(zip(compiled, table)):
            for field, _ in STEP_LAYOUT:
                if seen[field] != expected[field]:
                    fail(f"{name} step {number} field {field}: table {seen[field]} "
                         f"document {expected[field]}")
        print(f"cc: three-step rule on the documented {name} schedule")
        try:
            engine.check_table(table)
        except engine.ScheduleError as error:
            fail(str(error))
        tables[name] = table
    table, cut_table = tables["frame"], tables["cut"]

    print("cc: bank in doc/regs_cc.rst against CC_BANK_RESET and CC_BANK_WMASK")
    bank = doc_bank(regs_doc)
    compiled_bank = [(int(line.split()[2], 16), int(line.split()[3], 16))
                     for line in dump if line.startswith("K ")]
    if len(compiled_bank) != len(bank):
        fail(f"bank has {len(compiled_bank)} words, document {len(bank)}")
    for number, (seen, expected) in enumerate(zip(compiled_bank, bank)):
        if seen != expected:
            fail(f"bank word {number}: compiled {seen[0]:08x}/{seen[1]:08x} "
                 f"document {expected[0]:08x}/{expected[1]:08x}")

    n_regs = [int(line.split()[1]) for line in dump if line.startswith("N ")][0]
    used = max(max(step.get("wb_idx", 0), step.get("a_idx", 0) if step["a_src"] == 0 else 0,
                   step["b_idx"] if step["b_src"] == 2 else 0)
               for step in table + cut_table if step["mac"])
    print(f"cc: register file of {n_regs} entries, highest register used r{used}")
    if n_regs != used + 1:
        fail(f"CC_N_REGS is {n_regs}, the schedules use up to r{used}")
    reset = [int(line.split()[2], 16) for line in dump if line.startswith("Z ")]
    expected_reset = [0x7FFFFFFF if index == 44 else 0 for index in range(n_regs)]
    if reset != expected_reset:
        fail("CC_REG_RESET differs from the reset values of doc/cc.rst")

    total = 0
    logs = sorted(build.glob("run*/cc_ticks.log"))
    if not logs:
        fail("no tick logs")
    for path in logs:
        ticks = replay(path, table, cut_table, expected_reset)
        print(f"cc: {path.parent.name} replayed {ticks} ticks bit for bit")
        if ticks == 0:
            fail(f"{path.parent.name}: no complete tick")
        total += ticks

    print(f"cc: {total} ticks, {failures} mismatches, {time.time() - started:.1f} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
