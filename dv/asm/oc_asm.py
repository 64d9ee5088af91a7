#!/usr/bin/env python3
# ============================================================================
# oc_asm.py : assembler for the Ocotea-SM instruction set
# ============================================================================

import argparse
import re
import sys

# ---- opcodes ----
OPCODES = {
    "NOP": 0x00, "EXIT": 0x01, "BRA": 0x02, "BAR": 0x03, "FENCE": 0x04,
    "MOV": 0x08, "MOVI": 0x09, "S2R": 0x0A, "SEL": 0x0B,
    "IADD": 0x10, "ISUB": 0x11, "IMUL": 0x12, "IMAD": 0x13,
    "SHL": 0x14, "SHR": 0x15, "SRA": 0x16,
    "AND": 0x17, "OR": 0x18, "XOR": 0x19,
    "IMIN": 0x1B, "IMAX": 0x1C, "ISETP": 0x1D,
    "FADD": 0x20, "FMUL": 0x21, "FFMA": 0x22, "FMIN": 0x23, "FMAX": 0x24,
    "FSETP": 0x25, "F2I": 0x26, "I2F": 0x27,
    "HADD2": 0x30, "HMUL2": 0x31, "HFMA2": 0x32,
    "MUFU": 0x38,
    "DADD": 0x40, "DMUL": 0x41, "DFMA": 0x42,
    "IDP4A": 0x48,
    "LD": 0x50, "ST": 0x51, "ATOM": 0x52,
}

# ---- modifier tables ----
CONDITIONS = {"EQ": 0, "NE": 1, "LT": 2, "LE": 3, "GT": 4, "GE": 5}
SFU_FUNCTIONS = {"RCP": 0, "RSQ": 1, "SQRT": 2, "LG2": 3, "EX2": 4,
                 "SIN": 5, "COS": 6}
ATOM_OPS = {"ADD": 0, "MIN": 1, "MAX": 2, "AND": 3, "OR": 4, "XOR": 5,
            "EXCH": 6, "CAS": 7}
SPACES = {"G0": 0, "G1": 1, "G2": 2, "G3": 3, "S": 4}
SPECIAL_REGS = {"SR_TID": 0, "SR_LANEID": 1, "SR_WARPID": 2,
                "SR_CTAID_X": 3, "SR_CTAID_Y": 4, "SR_CTAID_Z": 5,
                "SR_NTID": 6}

# ---- operand forms ----
# Each form lists the operands in source order: d (rd), p (rd as predicate),
# a (ra), b (rb), c (rc), m (memory [ra+imm20]), s (select predicate in sub),
# i (imm32), r (special register), t (branch target and reconvergence).
FORMS = {
    "NOP": "", "EXIT": "", "FENCE": "",
    "BRA": "t", "BAR": "bar",
    "MOV": "da", "MOVI": "di", "S2R": "dr", "SEL": "dabs",
    "IADD": "dab", "ISUB": "dab", "IMUL": "dab", "IMAD": "dabc",
    "SHL": "dab", "SHR": "dab", "SRA": "dab",
    "AND": "dab", "OR": "dab", "XOR": "dab",
    "IMIN": "dab", "IMAX": "dab", "ISETP": "pab",
    "FADD": "dab", "FMUL": "dab", "FFMA": "dabc", "FMIN": "dab",
    "FMAX": "dab", "FSETP": "pab", "F2I": "da", "I2F": "da",
    "HADD2": "dab", "HMUL2": "dab", "HFMA2": "dabc",
    "MUFU": "da",
    "DADD": "dab", "DMUL": "dab", "DFMA": "dabc",
    "IDP4A": "dabc",
    "LD": "dm", "ST": "mb", "ATOM": "dmb",
}


class AsmError(Exception):
    pass


def parse_int(text):
    text = text.strip().replace("_", "")
    try:
        return int(text, 0)
    except ValueError:
        raise AsmError("bad number '%s'" % text) from None


def parse_reg(text, prefix="R", limit=64):
    m = re.fullmatch(prefix + r"(\d+)", text.strip().upper())
    if not m or int(m.group(1)) >= limit:
        raise AsmError("bad %s register '%s'" % (prefix, text))
    return int(m.group(1))


def parse_mem(text):
    m = re.fullmatch(r"\[\s*(R\d+)\s*(?:([+-])\s*([0-9A-Fa-fxX_]+))?\s*\]",
                     text.strip(), re.IGNORECASE)
    if not m:
        raise AsmError("bad memory operand '%s'" % text)
    reg = parse_reg(m.group(1))
    offset = 0
    if m.group(2):
        offset = parse_int(m.group(3))
        if m.group(2) == "-":
            offset = -offset
    if not -(1 << 19) <= offset < (1 << 19):
        raise AsmError("offset %d does not fit in 20 bits" % offset)
    return reg, offset & 0xFFFFF


def split_operands(text):
    parts, depth, current = [], 0, ""
    for ch in text:
        if ch == "[":
            depth += 1
        elif ch == "]":
            depth -= 1
        if ch == "," and depth == 0:
            parts.append(current.strip())
            current = ""
        else:
            current += ch
    if current.strip():
        parts.append(current.strip())
    return parts


# ---- modifiers ----
def encode_modifier(name, mods):
    mod, sub = 0, 0
    mods = list(mods)

    def take(table, what, required=True):
        if mods and mods[0] in table:
            return table[mods.pop(0)]
        if required:
            raise AsmError("%s needs a %s modifier" % (name, what))
        return None

    if name in ("ISETP", "FSETP"):
        mod = take(CONDITIONS, "condition")
        if name == "ISETP" and mods and mods[0] == "U":
            mods.pop(0)
            mod |= 8
    elif name in ("IMIN", "IMAX", "F2I", "I2F"):
        if mods and mods[0] == "U":
            mods.pop(0)
            mod = 1
    elif name == "MUFU":
        mod = take(SFU_FUNCTIONS, "function")
    elif name == "IDP4A":
        if mods and re.fullmatch(r"[SU][SU]", mods[0]):
            sign = mods.pop(0)
            mod = (1 if sign[0] == "U" else 0) | (2 if sign[1] == "U" else 0)
    elif name in ("LD", "ST"):
        sub = take(SPACES, "memory space")
    elif name == "ATOM":
        sub = take(SPACES, "memory space")
        mod = take(ATOM_OPS, "operation")
        if mods and mods[0] == "U":
            mods.pop(0)
            mod |= 8
    if mods:
        raise AsmError("unknown modifier .%s for %s" % (".".join(mods), name))
    return mod, sub


# ---- one instruction ----
def encode(line, labels):
    guard_en, guard_neg, guard_pred = 0, 0, 0
    m = re.match(r"@(!?)P(\d)\s+", line, re.IGNORECASE)
    if m:
        guard_en, guard_neg, guard_pred = 1, int(m.group(1) == "!"), int(m.group(2))
        if guard_pred > 3:
            raise AsmError("bad guard predicate")
        line = line[m.end():]
    fields = line.split(None, 1)
    parts = fields[0].upper().split(".")
    name, mods = parts[0], parts[1:]
    if name not in OPCODES:
        raise AsmError("unknown mnemonic '%s'" % name)
    operands = split_operands(fields[1]) if len(fields) > 1 else []
    mod, sub = encode_modifier(name, mods)
    rd = ra = rb = rc = 0
    imm = 0
    form = FORMS[name]

    if name == "BAR":
        if len(operands) != 2:
            raise AsmError("BAR needs an ID and a thread count")
        mod = parse_int(operands[0])
        imm = parse_int(operands[1])
        if not 0 <= mod < 8 or not 0 <= imm < 2048:
            raise AsmError("BAR ID or count out of range")
        form = ""
        operands = []
    else:
        expected = 2 if form == "t" else len(form)
        if name == "ATOM" and mod & 7 == ATOM_OPS["CAS"]:
            form = "dmbc"
            expected = 4
        if len(operands) != expected:
            raise AsmError("%s takes %d operands" % (name, expected))

    for kind, text in zip(form, operands):
        if kind == "d":
            rd = parse_reg(text)
        elif kind == "p":
            rd = parse_reg(text, "P", 4)
        elif kind == "a":
            ra = parse_reg(text)
        elif kind == "b":
            rb = parse_reg(text)
        elif kind == "c":
            rc = parse_reg(text)
        elif kind == "s":
            sub = parse_reg(text, "P", 4)
        elif kind == "m":
            ra, imm = parse_mem(text)
        elif kind == "i":
            imm = parse_int(text) & 0xFFFFFFFF
        elif kind == "r":
            key = text.strip().upper()
            imm = SPECIAL_REGS[key] if key in SPECIAL_REGS else parse_int(text)
        elif kind == "t":
            if len(operands) != 2:
                raise AsmError("BRA needs a target and a reconvergence point")
            target = resolve(operands[0], labels)
            reconv = resolve(operands[1], labels)
            imm = (reconv << 16) | target
            break

    if "b" in form or "c" in form:
        imm |= (rb << 26) | (rc << 20)
    return ((OPCODES[name] << 56) | (guard_en << 55) | (guard_neg << 54) |
            (guard_pred << 52) | (mod << 48) | (rd << 42) | (ra << 36) |
            (sub << 32) | (imm & 0xFFFFFFFF))


def resolve(text, labels):
    text = text.strip()
    if text in labels:
        value = labels[text]
    else:
        value = parse_int(text)
    if not 0 <= value < (1 << 16):
        raise AsmError("PC %d out of range" % value)
    return value


# ---- source ----
def strip_comment(line):
    for marker in (";", "//"):
        pos = line.find(marker)
        if pos >= 0:
            line = line[:pos]
    return line.strip()


def first_pass(source, name="<source>"):
    """Instruction lines with their line numbers, and the PC of every label."""
    statements, labels = [], {}
    for number, raw in enumerate(source.splitlines(), 1):
        line = strip_comment(raw)
        while True:
            m = re.match(r"([A-Za-z_.$][\w.$]*)\s*:", line)
            if not m:
                break
            if m.group(1) in labels:
                raise AsmError("%s:%d: label '%s' defined twice" % (name, number, m.group(1)))
            labels[m.group(1)] = len(statements)
            line = line[m.end():].strip()
        if line:
            statements.append((number, line))
    return statements, labels


def assemble(source, name="<source>"):
    """Assemble source text into a list of 64-bit words."""
    statements, labels = first_pass(source, name)
    words = []
    for number, line in statements:
        try:
            if line.lower().startswith(".raw"):
                words.append(parse_int(line[4:]) & ((1 << 64) - 1))
            else:
                words.append(encode(line, labels))
        except (AsmError, KeyError) as err:
            raise AsmError("%s:%d: %s" % (name, number, err)) from None
    return words


def write_hex(words, path):
    with open(path, "w") as out:
        for word in words:
            out.write("%016x\n" % word)


def main():
    parser = argparse.ArgumentParser(description="Ocotea-SM assembler")
    parser.add_argument("source")
    parser.add_argument("-o", "--output", required=True, help="hex file")
    args = parser.parse_args()
    with open(args.source) as src:
        text = src.read()
    try:
        words = assemble(text, args.source)
    except AsmError as err:
        sys.exit("error: %s" % err)
    write_hex(words, args.output)


if __name__ == "__main__":
    main()
