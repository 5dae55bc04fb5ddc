#!/usr/bin/env python3
"""Check sw/imb_regs.h against the register package."""
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
PKG_DIR = os.path.join(ROOT, "rtl", "pkg")
HEADER = os.path.join(ROOT, "sw", "imb_regs.h")

CFG_UNITS = ["seq", "sdm", "pwm", "prot", "outer", "rec"]
BANK_UNITS = ["sync", "cc", "mod", "outer"]
REC_WORDS = ["REC_INDEX", "REC_DATA_LO", "REC_DATA_HI"]


def cfg_base(unit):
    """Name of the base constant of a configuration region."""
    return "OUTER_CFG_BASE" if unit == "outer" else f"{unit.upper()}_BASE"
GLB_REGS = ["ID", "VERSION", "CTRL", "COMMIT", "STATUS", "IRQ_EN", "STAT"]

# struct, macro prefix, word-index constant of its first word (or an expression)
GLB_STRUCTS = [
    ("glb_cfg_t", "GLB_CTRL", "GLB_CTRL_WORD", True),
    ("glb_commit_t", "GLB_COMMIT", "GLB_COMMIT_WORD", False),
    ("evt_t", "GLB_STATUS", "GLB_STATUS_WORD", False),
    ("glb_stat_t", "GLB_STAT", "GLB_STAT_WORD", False),
]


def log(text):
    print(f"[reg_header] {text}", flush=True)


def run(cmd, cwd=None):
    result = subprocess.run(cmd, cwd=cwd, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout + result.stderr)
        raise SystemExit(f"[reg_header] FAIL: {' '.join(cmd[:2])} exited with {result.returncode}")
    return result.stdout


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def parse_structs(text):
    """Return {struct name: [field names, first field first]}."""
    structs = {}
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, flags=re.S):
        fields = []
        for decl in body.split(";"):
            decl = decl.strip()
            if not decl:
                continue
            decl = re.sub(r"\[[^\]]*\]", " ", decl)
            names = [part.split()[-1] for part in decl.split(",")]
            fields.extend(names)
        structs[name] = fields
    return structs


def skip_field(name):
    return "reserved" in name or "spare" in name


def package_text():
    text = ""
    for name in sorted(os.listdir(PKG_DIR)):
        if name.startswith("imb_reg_") and name.endswith(".svh"):
            with open(os.path.join(PKG_DIR, name)) as handle:
                text += strip_comments(handle.read()) + "\n"
    return text


def write_printer(path, structs, word_names):
    lines = ["module reg_printer;", "  import imb_pkg::*;", "  import imb_reg_pkg::*;"]
    for struct in structs:
        lines.append(f"  {struct} v_{struct};")
    lines.append("  initial begin")

    def show(name, expr):
        lines.append(f'    $display("K {name} %0h", 64\'({expr}));')

    for base in ["GLB", "SEQ", "SDM", "PWM", "PROT", "OUTER_CFG", "REC", "SYNC_BANK", "CC_BANK",
                 "OUTER_BANK", "MOD_BANK"]:
        show(f"{base}_BASE", f"{base}_BASE")
    for name in ["ACTIVE_MIRROR_OFS", "REGION_WORDS", "BANK_WORDS", "GLB_WORDS", "GLB_ID_VALUE",
                 "GLB_VERSION_VALUE", "GLB_CTRL_PULSE", "GLB_STATUS_RESET", "GLB_IRQ_EN_RESET",
                 "GLB_IRQ_EN_WMASK", "SEQ_LAT_LIMIT_MAX", "GLB_CFG_WORDS", "GLB_STAT_WORDS",
                 "REC_CTRL_PULSE", "REC_DEPTH"]:
        show(name, name)
    for reg in GLB_REGS:
        show(f"GLB_{reg}_WORD", f"GLB_{reg}_WORD")
    for reg in REC_WORDS:
        show(f"{reg}_WORD", f"{reg}_WORD")
    show("GLB_CTRL_RESET", "GLB_CFG_RESET[0]")
    show("GLB_CTRL_WMASK", "GLB_CFG_WMASK[0]")
    for unit in CFG_UNITS:
        up = unit.upper()
        show(f"{up}_CFG_WORDS", f"{up}_CFG_WORDS")
        show(f"{up}_STAT_WORDS", f"{up}_STAT_WORDS")
        lines.append(f"    for (int w = 0; w < {up}_CFG_WORDS; w++) begin")
        lines.append(f'      $display("R {up}_CFG %0d %0h %0h", w, {up}_CFG_RESET[w], {up}_CFG_WMASK[w]);')
        lines.append("    end")
    for unit in BANK_UNITS:
        up = unit.upper()
        show(f"{up}_BANK_WORDS", f"{up}_BANK_WORDS")
        lines.append(f"    for (int w = 0; w < {up}_BANK_WORDS; w++) begin")
        lines.append(f'      $display("R {up}_BANK %0d %0h %0h", w, {up}_BANK_RESET[w], {up}_BANK_WMASK[w]);')
        lines.append("    end")
    for name in word_names:
        show(name, name)
    for struct, fields in structs.items():
        lines.append(f'    $display("T {struct} %0d", $bits({struct}));')
        for field in fields:
            lines.append(f'    $display("F {struct} {field} %0d", $bits(v_{struct}.{field}));')
    lines += ["    $finish;", "  end", "endmodule", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def word_fields(field, width, position, wmasks):
    """Split a packed field into the fields of the words it fills."""
    parts = [(field, width, position)]
    if width > 32:
        if width % 32 or position % 32:
            raise SystemExit(f"[reg_header] FAIL: {field} spans words but is not word aligned")
        parts = [(f"{field}{k}", 32, position + 32 * k) for k in reversed(range(width // 32))]
    if wmasks is None:
        return parts

    # A coefficient or count word declares 32 bits but stores only the low
    # bits that its write mask names, and the header gives those.
    narrowed = []
    for name, bits, lsb in parts:
        wmask = wmasks[lsb // 32]
        if bits == 32 and lsb % 32 == 0 and wmask and wmask & (wmask + 1) == 0:
            bits = wmask.bit_length()
        narrowed.append((name, bits, lsb))
    return narrowed


def field_macros(expected, prefix, struct_fields, widths, total, first_addr, resets, wmasks=None):
    flat = 0
    for index, value in enumerate(resets or []):
        flat |= value << (32 * index)
    position = total
    for field in struct_fields:
        position -= widths[field]
        if skip_field(field):
            continue
        for part, width, lsb in word_fields(field, widths[field], position, wmasks):
            word, shift = divmod(lsb, 32)
            name = f"{prefix}_{part.upper()}"
            expected[f"{name}_ADDR"] = first_addr + 4 * word
            expected[f"{name}_SHIFT"] = shift
            expected[f"{name}_WIDTH"] = width
            expected[f"{name}_MASK"] = (((1 << width) - 1) << shift) & 0xFFFFFFFF
            if resets is not None:
                expected[f"{name}_RESET"] = (flat >> lsb) & ((1 << width) - 1)


def expected_macros(build):
    text = package_text()
    structs = parse_structs(text)
    wanted = [s for s, _, _, _ in GLB_STRUCTS]
    for unit in CFG_UNITS:
        wanted += [f"{unit}_cfg_t", f"{unit}_stat_t"]
    for unit in BANK_UNITS:
        wanted.append(f"{unit}_coef_t")
    wanted.append("rec_index_t")
    missing = [s for s in wanted if s not in structs]
    if missing:
        raise SystemExit(f"[reg_header] FAIL: structs not found in the include files: {missing}")
    structs = {s: structs[s] for s in wanted}
    word_names = []
    for unit in BANK_UNITS:
        word_names += re.findall(rf"localparam\s+int\s+unsigned\s+({unit.upper()}_W_\w+)\s*=", text)

    printer = os.path.join(build, "reg_printer.sv")
    write_printer(printer, structs, word_names)
    log(f"printing the package: {len(structs)} structs, {len(word_names)} named bank words")
    obj = os.path.join(build, "printer_obj")
    run(["verilator", "--binary", "-Wno-fatal", "-Wno-lint", "-Wno-style", f"+incdir+{PKG_DIR}",
         "-Mdir", obj, "-o", "Vprinter", os.path.join(PKG_DIR, "imb_pkg.sv"),
         os.path.join(PKG_DIR, "imb_reg_pkg.sv"), printer, "--top-module", "reg_printer"])
    output = run([os.path.join(obj, "Vprinter")])

    const = {}
    resets = {}
    widths = {}
    totals = {}
    for line in output.splitlines():
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "K":
            const[parts[1]] = int(parts[2], 16)
        elif parts[0] == "R":
            resets.setdefault(parts[1], {})[int(parts[2])] = (int(parts[3], 16), int(parts[4], 16))
        elif parts[0] == "T":
            totals[parts[1]] = int(parts[2])
        elif parts[0] == "F":
            widths.setdefault(parts[1], {})[parts[2]] = int(parts[3])
        elif not line.startswith("- "):
            raise SystemExit(f"[reg_header] FAIL: unparsed printer line: {line}")

    expected = {}
    for base in ["GLB", "SEQ", "SDM", "PWM", "PROT", "OUTER_CFG", "REC", "SYNC_BANK", "CC_BANK",
                 "OUTER_BANK", "MOD_BANK"]:
        expected[f"{base}_BASE"] = const[f"{base}_BASE"]
    for name in ["ACTIVE_MIRROR_OFS", "REGION_WORDS", "BANK_WORDS", "SEQ_LAT_LIMIT_MAX",
                 "REC_CTRL_PULSE", "REC_DEPTH"]:
        expected[name] = const[name]
    for reg in REC_WORDS:
        expected[reg] = const["REC_BASE"] + 4 * const[f"{reg}_WORD"]
    field_macros(expected, "REC_INDEX", structs["rec_index_t"], widths["rec_index_t"], totals["rec_index_t"],
                 expected["REC_INDEX"], None)

    glb = const["GLB_BASE"]
    for reg in GLB_REGS:
        expected[f"GLB_{reg}"] = glb + 4 * const[f"GLB_{reg}_WORD"]
    expected["GLB_ID_VALUE"] = const["GLB_ID_VALUE"]
    expected["GLB_VERSION_VALUE"] = const["GLB_VERSION_VALUE"]
    expected["GLB_CTRL_RESET"] = const["GLB_CTRL_RESET"]
    expected["GLB_CTRL_WMASK"] = const["GLB_CTRL_WMASK"]
    expected["GLB_CTRL_PULSE"] = const["GLB_CTRL_PULSE"]
    expected["GLB_STATUS_RESET"] = const["GLB_STATUS_RESET"]
    expected["GLB_IRQ_EN_RESET"] = const["GLB_IRQ_EN_RESET"]
    expected["GLB_IRQ_EN_WMASK"] = const["GLB_IRQ_EN_WMASK"]
    for struct, prefix, word, has_reset in GLB_STRUCTS:
        field_macros(expected, prefix, structs[struct], widths[struct], totals[struct],
                     glb + 4 * const[word], [const["GLB_CTRL_RESET"]] if has_reset else None)

    for unit in CFG_UNITS:
        up = unit.upper()
        base = const[cfg_base(unit)]
        cfg_words = const[f"{up}_CFG_WORDS"]
        stat_words = const[f"{up}_STAT_WORDS"]
        expected[f"{up}_CFG_WORDS"] = cfg_words
        expected[f"{up}_STAT_WORDS"] = stat_words
        words = resets.get(f"{up}_CFG", {})
        for w in range(cfg_words):
            expected[f"{up}_CFG{w}"] = base + 4 * w
            expected[f"{up}_CFG{w}_RESET"] = words[w][0]
            expected[f"{up}_CFG{w}_WMASK"] = words[w][1]
        for w in range(stat_words):
            expected[f"{up}_STAT{w}"] = base + 4 * (cfg_words + w)
        field_macros(expected, f"{up}_CFG", structs[f"{unit}_cfg_t"], widths[f"{unit}_cfg_t"],
                     totals[f"{unit}_cfg_t"], base, [words[w][0] for w in range(cfg_words)],
                     [words[w][1] for w in range(cfg_words)])
        field_macros(expected, f"{up}_STAT", structs[f"{unit}_stat_t"], widths[f"{unit}_stat_t"],
                     totals[f"{unit}_stat_t"], base + 4 * cfg_words, None)

    for unit in BANK_UNITS:
        up = unit.upper()
        base = const[f"{up}_BANK_BASE"]
        count = const[f"{up}_BANK_WORDS"]
        expected[f"{up}_BANK_WORDS"] = count
        words = resets.get(f"{up}_BANK", {})
        for w in range(count):
            expected[f"{up}_BANK{w}"] = base + 4 * w
            expected[f"{up}_BANK{w}_RESET"] = words[w][0]
            expected[f"{up}_BANK{w}_WMASK"] = words[w][1]
        field_macros(expected, f"{up}_COEF", structs[f"{unit}_coef_t"], widths[f"{unit}_coef_t"],
                     totals[f"{unit}_coef_t"], base, [words[w][0] for w in range(count)],
                     [words[w][1] for w in range(count)])
    for name in word_names:
        expected[name] = const[f"{name.split('_W_')[0]}_BANK_BASE"] + 4 * const[name]

    return {f"IMB_{name}": value for name, value in expected.items()}


def header_macros():
    names = []
    with open(HEADER) as handle:
        for line in handle:
            match = re.match(r"\s*#\s*define\s+(IMB_\w+)(\(?)\s*(\S*)", line)
            if match and not match.group(2) and match.group(3):
                names.append(match.group(1))
    return names


def header_values(build, names):
    source = os.path.join(build, "header_printer.c")
    with open(source, "w") as handle:
        handle.write('#include <stdio.h>\n#include "imb_regs.h"\nint main(void) {\n')
        for name in names:
            handle.write(f'  printf("{name} %llx\\n", (unsigned long long)({name}));\n')
        handle.write("  return 0;\n}\n")
    binary = os.path.join(build, "header_printer")
    run(["gcc", "-std=c99", "-O2", "-Wall", "-Wextra", "-Werror", "-I", os.path.dirname(HEADER),
         "-o", binary, source])
    values = {}
    for line in run([binary]).splitlines():
        name, value = line.split()
        values[name] = int(value, 16)
    return values


def main():
    build = os.path.abspath(sys.argv[1] if len(sys.argv) > 1 else os.path.join(ROOT, "build", "reg_header"))
    os.makedirs(build, exist_ok=True)
    if not os.path.isfile(HEADER):
        raise SystemExit(f"[reg_header] FAIL: {HEADER} is missing")

    expected = expected_macros(build)
    log(f"package gives {len(expected)} constants")
    names = header_macros()
    log(f"header defines {len(names)} constants")
    values = header_values(build, names)

    failures = 0
    for name in sorted(set(expected) - set(values)):
        print(f"[reg_header] missing in the header: {name} (package value {expected[name]:#x})")
        failures += 1
    for name in sorted(set(values) - set(expected)):
        print(f"[reg_header] not in the package: {name}")
        failures += 1
    for name in sorted(set(expected) & set(values)):
        if expected[name] != values[name]:
            print(f"[reg_header] {name}: header {values[name]:#x}, package {expected[name]:#x}")
            failures += 1
    log(f"{len(set(expected) & set(values))} constants compared, {failures} differences")
    if failures:
        raise SystemExit("[reg_header] FAIL")
    log("PASS")


if __name__ == "__main__":
    main()
