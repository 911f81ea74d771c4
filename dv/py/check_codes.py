#!/usr/bin/env python3
import argparse
import contextlib
import io
import os
import random
import re
import subprocess
import sys
import tempfile

import galois
import numpy as np

GPS_LEN = 1023
GLO_LEN = 511
WINDOW = 16
CHIP_RANGE = 1024  # ten-bit chip field, taken modulo the code length
GPS_PRN_MAX = 37

# G2 phase selector taps, IS-GPS-200 Table 3-Ia
G2_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8),
    8: (2, 9), 9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7),
    14: (7, 8), 15: (8, 9), 16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6),
    20: (4, 7), 21: (5, 8), 22: (6, 9), 23: (1, 3), 24: (4, 6), 25: (5, 7),
    26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6), 30: (2, 7), 31: (3, 8),
    32: (4, 9), 33: (5, 10), 34: (4, 10), 35: (1, 7), 36: (2, 8), 37: (4, 10),
}

# First 10 chips in octal, IS-GPS-200 Table 3-Ia
GPS_FIRST_CHIPS = {
    1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455, 7: 0o1131,
    8: 0o1454, 9: 0o1626, 10: 0o1504, 11: 0o1642, 12: 0o1750, 13: 0o1764,
    14: 0o1772, 15: 0o1775, 16: 0o1776, 17: 0o1156, 18: 0o1467, 19: 0o1633,
    20: 0o1715, 21: 0o1746, 22: 0o1763, 23: 0o1063, 24: 0o1706, 25: 0o1743,
    26: 0o1761, 27: 0o1770, 28: 0o1774, 29: 0o1127, 30: 0o1453, 31: 0o1625,
    32: 0o1712, 33: 0o1745, 34: 0o1713, 35: 0o1134, 36: 0o1456, 37: 0o1713,
}

# GLONASS ICD: nine stages from all ones, output of the seventh stage
GLO_FIRST_CHIPS = "111111100"

LINE_RE = re.compile(
    r"CODE\s+(?P<sys>\S+)\s+(?P<prn>\d+)\s+(?P<chip>\d+)\s+(?:0[xX])?(?P<win>[0-9a-fA-F]{1,4})\s*$")
SYSTEM_NAMES = {"gps": "GPS", "0": "GPS", "glo": "GLO", "glonass": "GLO", "1": "GLO"}


# REFERENCE CODES
def galois_sequence(degrees, length):
    """Output of a Fibonacci LFSR with feedback polynomial sum x^d, started from all ones."""
    lfsr = galois.FLFSR(galois.Poly.Degrees(degrees), state=[1] * max(degrees))
    return np.array(lfsr.step(length), dtype=np.uint8)


def build_codes():
    """GPS PRN 1..37 and the GLONASS code, keyed ("GPS", prn) and ("GLO", 0)."""
    # The LFSR output is the last stage, so stage i at chip t holds output t + (order - i).
    g1 = galois_sequence([10, 3, 0], GPS_LEN)
    g2 = galois_sequence([10, 9, 8, 6, 3, 2, 0], GPS_LEN)
    chips = np.arange(GPS_LEN)
    codes = {}
    for prn, (tap_a, tap_b) in G2_TAPS.items():
        stage_a = g2[(chips + 10 - tap_a) % GPS_LEN]
        stage_b = g2[(chips + 10 - tap_b) % GPS_LEN]
        codes[("GPS", prn)] = g1 ^ stage_a ^ stage_b
    glo = galois_sequence([9, 5, 0], GLO_LEN)
    codes[("GLO", 0)] = glo[(np.arange(GLO_LEN) + 9 - 7) % GLO_LEN]
    return codes


def literal_register_codes():
    """The same codes from plain shift registers, as the ICDs draw them."""
    codes = {}
    for prn, (tap_a, tap_b) in G2_TAPS.items():
        g1 = [1] * 10
        g2 = [1] * 10
        out = []
        for _ in range(GPS_LEN):
            out.append(g1[9] ^ g2[tap_a - 1] ^ g2[tap_b - 1])
            g1 = [g1[2] ^ g1[9]] + g1[:9]
            g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
        codes[("GPS", prn)] = np.array(out, dtype=np.uint8)
    reg = [1] * 9
    out = []
    for _ in range(GLO_LEN):
        out.append(reg[6])
        reg = [reg[4] ^ reg[8]] + reg[:8]
    codes[("GLO", 0)] = np.array(out, dtype=np.uint8)
    return codes


def reference_errors(codes):
    """Known first chips, balance and agreement with the literal registers."""
    errors = []
    for prn, octal in GPS_FIRST_CHIPS.items():
        first = int("".join(str(bit) for bit in codes[("GPS", prn)][:10]), 2)
        if first != octal:
            errors.append(f"GPS PRN {prn}: first chips {first:04o}, ICD {octal:04o}")
    glo = codes[("GLO", 0)]
    if "".join(str(bit) for bit in glo[:9]) != GLO_FIRST_CHIPS:
        errors.append(f"GLO: first chips {glo[:9]}, ICD {GLO_FIRST_CHIPS}")
    if int(glo.sum()) != 256:
        errors.append(f"GLO: {int(glo.sum())} ones, an m-sequence of 511 has 256")
    literal = literal_register_codes()
    for key, code in codes.items():
        if not np.array_equal(code, literal[key]):
            errors.append(f"{key}: galois and literal shift register disagree")
    return errors


def window_value(code, chip):
    length = len(code)
    return sum(int(code[(chip + bit) % length]) << bit for bit in range(WINDOW))


# CHECK
def check(lines, codes, log_mode=False, every_start=False):
    keys = sorted(codes)
    windows = {key: [0, 0] for key in keys}
    covered = {key: np.zeros(len(codes[key]), dtype=bool) for key in keys}
    starts = {key: np.zeros(len(codes[key]), dtype=bool) for key in keys}
    unparsed = 0
    reported = 0

    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        if not line:
            continue
        position = line.find("CODE")
        if position < 0:
            if log_mode and not re.search(r"\b(error|fatal)\b", line, re.IGNORECASE):
                continue
            unparsed += 1
            print(f"line {number}: not a code line: {line}")
            continue
        match = LINE_RE.fullmatch(line[position:])
        system = SYSTEM_NAMES.get(match.group("sys").lower()) if match else None
        if match is None or system is None:
            unparsed += 1
            print(f"line {number}: unparsed: {line}")
            continue
        prn = int(match.group("prn"))
        chip = int(match.group("chip"))
        key = (system, prn if system == "GPS" else 0)
        if key not in codes or chip >= CHIP_RANGE:
            unparsed += 1
            print(f"line {number}: no such code or chip: {line}")
            continue

        code = codes[key]
        chip %= len(code)
        got = int(match.group("win"), 16)
        expected = window_value(code, chip)
        if got == expected:
            windows[key][0] += 1
        else:
            windows[key][1] += 1
            if reported < 20:
                wrong = [(chip + bit) % len(code) for bit in range(WINDOW) if (got ^ expected) >> bit & 1]
                print(f"line {number}: {key[0]} PRN {key[1]} chip {chip}: got {got:04x}, "
                      f"expected {expected:04x}, wrong chips {wrong}")
            reported += 1
        covered[key][(chip + np.arange(WINDOW)) % len(code)] = True
        starts[key][chip] = True

    passed_codes = 0
    failed_codes = 0
    for key in keys:
        good, bad = windows[key]
        missing = int((~covered[key]).sum())
        missing_starts = int((~starts[key]).sum()) if every_start else 0
        name = f"GPS PRN {key[1]:2d}" if key[0] == "GPS" else "GLO       "
        failed = bad + missing + missing_starts
        print(f"{name}: {good} passed, {failed} failed "
              f"({bad} wrong windows, {missing} chips not covered"
              + (f", {missing_starts} start chips not requested)" if every_start else ")"))
        if failed == 0:
            passed_codes += 1
        else:
            failed_codes += 1
    if unparsed:
        print(f"{unparsed} unparsed lines")
    return passed_codes, failed_codes + unparsed


# SELF TEST
def run_cli(path, extra=()):
    command = [sys.executable, os.path.abspath(__file__), *extra, path]
    result = subprocess.run(command, capture_output=True, text=True)
    return result.returncode, result.stdout


def check_lines(lines, codes, log_mode=False, every_start=False):
    passed, failed = check(lines, codes, log_mode, every_start)
    if not lines:
        print("no input lines")
        failed += 1
    return passed, failed


def self_test(codes):
    rng = random.Random(7)
    lines = []
    for (system, prn), code in sorted(codes.items()):
        token = rng.choice(["gps", "GPS", "0"]) if system == "GPS" else rng.choice(["glo", "GLO", "1"])
        for chip in range(len(code)):
            lines.append(f"CODE {token} {prn if system == 'GPS' else 3} {chip} {window_value(code, chip):04x}")
    rng.shuffle(lines)

    flipped = list(lines)
    index = next(i for i, line in enumerate(flipped) if line.split()[1].upper() == "GLO")
    fields = flipped[index].split()
    fields[4] = f"{int(fields[4], 16) ^ (1 << 9):04x}"
    flipped[index] = " ".join(fields)

    gap = [line for line in lines
           if not (line.split()[1:3] in (["gps", "17"], ["GPS", "17"], ["0", "17"])
                   and int(line.split()[3]) % 40 < 17)]

    cases = [
        ("clean", lines, [], 0),
        ("one wrong chip", flipped, [], 1),
        ("chips not covered", gap, [], 1),
        ("unparsed line", lines + ["CODE gps 1 5 zz"], [], 1),
        ("foreign line", lines + ["hello"], [], 1),
        ("log with foreign lines", ["# simulator banner"] + lines, ["--log"], 0),
        ("log with an error line", ["Error: watchdog"] + lines, ["--log"], 1),
        ("empty input", [], [], 1),
        ("every start, sparse windows", lines[::2], ["--every-start"], 1),
    ]
    passed = failed = 0
    for name, content, extra, want in cases:
        output = io.StringIO()
        with contextlib.redirect_stdout(output):
            good, bad = check_lines(content, codes, "--log" in extra, "--every-start" in extra)
        outcome = 0 if bad == 0 and good > 0 else 1
        ok = outcome == want
        print(f"self test {name}: {good} passed, {bad} failed, want {'pass' if want == 0 else 'fail'}: "
              f"{'ok' if ok else 'WRONG'}")
        passed += ok
        failed += not ok

    # one run through the command line, with the planted chip
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "code.log")
        with open(path, "w") as handle:
            handle.write("\n".join(flipped) + "\n")
        status, output = run_cli(path)
        ok = status != 0 and "wrong chips [" in output and output.rstrip().endswith("1 failed")
        print(f"self test command line, one wrong chip: exit {status}: {'ok' if ok else 'WRONG'}")
        passed += ok
        failed += not ok
    return passed, failed


def main():
    parser = argparse.ArgumentParser(
        description="Check code generator windows against galois LFSRs.")
    parser.add_argument("file", nargs="?", help="testbench output, stdin if omitted")
    parser.add_argument("--log", action="store_true",
                        help="ignore lines without CODE, but fail on error lines")
    parser.add_argument("--every-start", action="store_true",
                        help="also require a window starting at every chip")
    parser.add_argument("--self-test", action="store_true",
                        help="check the checker on generated lines with planted faults")
    args = parser.parse_args()

    codes = build_codes()
    errors = reference_errors(codes)
    for error in errors:
        print(f"reference: {error}")
    if errors:
        print(f"0 passed, {len(errors)} failed")
        return 1

    if args.self_test:
        passed, failed = self_test(codes)
    else:
        handle = open(args.file) if args.file else sys.stdin
        with handle:
            lines = handle.read().splitlines()
        passed, failed = check_lines(lines, codes, args.log, args.every_start)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
