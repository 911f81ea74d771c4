#!/usr/bin/env python3
import argparse
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join("dv", "mutants", "table.csv")
WAIVERS = os.path.join("dv", "mutants", "waivers.csv")
EQUIVALENT = os.path.join("dv", "mutants", "equivalent.csv")
TEST_LIST = os.path.join("dv", "tests", "tests.txt")
UNITS = ["dfe", "sched", "corr", "cgen", "tbase", "rec", "csr", "loop", "bsync", "snap", "acq", "att", "aid"]
TOTAL = 30
MINIMUM_SHARE = 2
SEED = "limerick-mutants-1"
MAX_WAIVED = 2
FIELDS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test"]
TABLE_NOTE = ("# Deliberate test bugs for mutation testing. Each row is applied to a copy of the "
              "repository, never to the design itself.\n")

# OPERATORS
# The list is fixed. Row n tries the operators starting at position n modulo the list length,
# so the table uses the whole list instead of the first entry for most lines.
NBA = re.compile(r"^(\s*[A-Za-z_][\w.]*(?:\[[^\]]*\])*\s*)<=")
SHIFT_CONST = re.compile(r"(<<<|>>>|<<|>>)(\s*)(\d+)\b")
SHIFT_SIGNAL = re.compile(r"(<<<|>>>|<<|>>)(\s*)([A-Za-z_][\w.]*(?:\[[^\]]*\])?)")
TERNARY = re.compile(r"\?([^?:;()\[\]{},]+):([^?:;()\[\]{},]+?)(;|\)|,|$)")
BASED = re.compile(r"(\d*)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)")
DECIMAL = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")


def masked(text):
    """Blank out the non-blocking assignment arrow, strings and bracketed selects."""
    chars = list(text)
    match = NBA.match(text)
    if match:
        start = match.end() - 2
        chars[start] = chars[start + 1] = " "
    depth = 0
    for position, char in enumerate(text):
        if char == "[":
            depth += 1
        if depth > 0 or char == '"':
            chars[position] = " "
        if char == "]" and depth > 0:
            depth -= 1
    return "".join(chars)


def binary_operator(symbol, replacement, exclude_before="", exclude_after=""):
    pattern = re.compile(
        (f"(?<![{re.escape(exclude_before)}])" if exclude_before else "") + re.escape(symbol)
        + (f"(?![{re.escape(exclude_after)}])" if exclude_after else ""))

    def apply(text):
        for match in pattern.finditer(masked(text)):
            return text[:match.start()] + replacement + text[match.end():]
        return None
    return apply


def swap_ternary(text):
    view = masked(text)
    match = TERNARY.search(view)
    if not match:
        return None
    first = text[match.start(1):match.end(1)].strip()
    second = text[match.start(2):match.end(2)].strip()
    if first == second:
        return None
    return text[:match.start()] + "? " + second + " : " + first + text[match.start(3):]


def invert_condition(text):
    view = masked(text)
    match = re.search(r"\b(if)\s*\(", view)
    if not match:
        return None
    open_at = match.end() - 1
    depth = 0
    for position in range(open_at, len(view)):
        if view[position] == "(":
            depth += 1
        elif view[position] == ")":
            depth -= 1
            if depth == 0:
                inner = text[open_at + 1:position]
                return text[:open_at + 1] + "!(" + inner + ")" + text[position:]
    return None


def constant_plus_one(text):
    view = masked(text)
    for match in BASED.finditer(view):
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix) + 1
        if width and value >= 1 << int(width):
            value = 0
        formatted = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
        return text[:match.start()] + f"{width}'{signed}{base}{formatted}" + text[match.end():]
    match = re.search(r"(?<![\w])'([01])(?![\w'])", view)
    if match:
        flipped = "1" if match.group(1) == "0" else "0"
        return text[:match.start(1)] + flipped + text[match.end(1):]
    for match in DECIMAL.finditer(view):
        return text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]
    return None


def drop_shift_bit(text):
    view = masked(text)
    match = SHIFT_CONST.search(view)
    if match and int(match.group(3)) > 0:
        amount = int(match.group(3))
        return text[:match.start(3)] + str(amount & (amount - 1)) + text[match.end(3):]
    match = SHIFT_SIGNAL.search(view)
    if match:
        return text[:match.start(3)] + "(" + text[match.start(3):match.end(3)] + " >> 1)" + text[match.end(3):]
    return None


def remove_negation(text):
    view = masked(text)
    match = re.search(r"!(?!=)", view)
    if match:
        return text[:match.start()] + text[match.end():]
    match = re.search(r"~(?![&|^])", view)
    if match:
        return text[:match.start()] + text[match.end():]
    return None


OPERATORS = [
    ("eq-to-ne", binary_operator("==", "!=", "=!<>", "=")),
    ("ne-to-eq", binary_operator("!=", "==", "", "=")),
    ("lt-to-le", binary_operator("<", "<=", "<", "<=")),
    ("le-to-lt", binary_operator("<=", "<", "<", "")),
    ("gt-to-ge", binary_operator(">", ">=", ">-=", ">=")),
    ("ge-to-gt", binary_operator(">=", ">", ">", "")),
    ("plus-to-minus", binary_operator("+", "-", "+", "+:=")),
    ("minus-to-plus", binary_operator("-", "+", "-", "-:>=")),
    ("and-to-or", binary_operator("&&", "||")),
    ("or-to-and", binary_operator("||", "&&")),
    ("bitand-to-bitor", binary_operator("&", "|", "&~", "&=")),
    ("bitor-to-bitand", binary_operator("|", "&", "|~", "|=")),
    ("xor-to-xnor", binary_operator("^", "~^", "~", "~=")),
    ("swap-ternary-arms", swap_ternary),
    ("invert-if-condition", invert_condition),
    ("remove-negation", remove_negation),
    ("constant-plus-one", constant_plus_one),
    ("shift-amount-drops-bit", drop_shift_bit),
]


# CANDIDATE LINES
SKIP_START = re.compile(
    r"^\s*(`|module\b|endmodule\b|import\b|localparam\b|parameter\b|typedef\b|input\b|output\b|inout\b|"
    r"logic\b|wire\b|reg\b|bit\b|int\b|integer\b|genvar\b|function\b|endfunction\b|task\b|endtask\b|"
    r"always_ff\b|always_comb\b|always_latch\b|always\b|initial\b|final\b|begin\b|end\b|endcase\b|"
    r"endgenerate\b|generate\b|else\s*(begin)?\s*$|default\s*:\s*(begin)?\s*$|assert\b|assume\b|cover\b|"
    r"property\b|endproperty\b|sequence\b|endsequence\b|\)\s*;|\.\s*[A-Z][A-Z0-9_]*\s*\(|#\s*\()")
DECLARATION = re.compile(r"^\s*(?!(assign|if|else|return|case|casez|unique|priority|for|while|repeat)\b)[A-Za-z_]\w*(::\w+)?\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(;|,|=)")
ENUM_ITEM = re.compile(r"^\s*[A-Z][A-Z0-9_]*\s*(=|,|$)")
CONTROL_NAME = re.compile(
    r"(state|valid|ready|gnt|grant|req|request|done|busy|pending|start|stop|enable|_en\b|ack|irq|error|"
    r"full|empty|stall|first|last|running|armed|flag|sel|select|fault|clear|kill|drop|wait|hold|lock|"
    r"tic|strobe|wrap|hit|match|mode|late|miss|skip|overrun|owner|take|fire|accept|issue)", re.IGNORECASE)


def code_lines(path):
    """Line number and text of every line outside comments, with comments removed."""
    lines = []
    in_block = False
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            visible = ""
            position = 0
            while position < len(text):
                if in_block:
                    end = text.find("*/", position)
                    if end < 0:
                        position = len(text)
                    else:
                        in_block = False
                        position = end + 2
                    continue
                if text.startswith("//", position):
                    break
                if text.startswith("/*", position):
                    in_block = True
                    position += 2
                    continue
                visible += text[position]
                position += 1
            lines.append((number, raw.rstrip("\n"), visible))
    return lines


def classify(visible):
    if re.search(r"\b(if|case|casez|unique|priority)\b|\?", visible):
        return "control"
    target = re.match(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)", visible)
    if target and CONTROL_NAME.search(target.group(1)):
        return "control"
    return "datapath"


def candidates(unit):
    folder = os.path.join(ROOT, "rtl", unit)
    found = []
    if not os.path.isdir(folder):
        return found
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        path = os.path.join("rtl", unit, name)
        for number, raw, visible in code_lines(os.path.join(ROOT, path)):
            stripped = visible.strip()
            if not stripped or SKIP_START.match(visible) or DECLARATION.match(visible):
                continue
            if "LMK_" in visible or "rst_ni" in visible or ENUM_ITEM.match(visible) \
                    or re.match(r"^\s*assign\s+unused\b", visible):
                continue
            if visible.count('"'):
                continue
            found.append({"file": path, "line": number, "unit": unit, "kind": classify(visible),
                          "text": raw, "visible": visible})
    return found


def mutate(candidate, row_index):
    """First operator of the fixed list that changes the line, starting at the row's position."""
    comment_at = len(candidate["visible"])
    code, tail = candidate["text"][:comment_at], candidate["text"][comment_at:]
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(row_index + step) % len(OPERATORS)]
        changed = operator(code)
        if changed is not None and changed != code:
            return name, changed + tail
    return None


def unit_lines(unit):
    folder = os.path.join(ROOT, "rtl", unit)
    total = 0
    for name in os.listdir(folder) if os.path.isdir(folder) else []:
        if name.endswith(".sv") and not name.endswith("_pkg.sv"):
            total += sum(1 for _ in open(os.path.join(folder, name)))
    return total


def shares(units):
    """Split the total over the units in proportion to their lines, with a floor per unit."""
    lines = {unit: unit_lines(unit) for unit in units}
    present = [unit for unit in units if lines[unit] > 0]
    share = {unit: MINIMUM_SHARE for unit in present}
    left = TOTAL - MINIMUM_SHARE * len(present)
    weight = sum(lines[unit] for unit in present)
    exact = {unit: left * lines[unit] / weight for unit in present}
    for unit in present:
        share[unit] += int(exact[unit])
    remainder = TOTAL - sum(share.values())
    for unit in sorted(present, key=lambda u: exact[u] - int(exact[u]), reverse=True)[:remainder]:
        share[unit] += 1
    return share, lines


# TABLE
def read_table():
    path = os.path.join(ROOT, TABLE)
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    return rows


def append_rows(rows):
    path = os.path.join(ROOT, TABLE)
    new_file = not os.path.exists(path)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "a", newline="") as handle:
        if new_file:
            handle.write(TABLE_NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if new_file:
            writer.writeheader()
        for row in rows:
            writer.writerow(row)


def random_source(path):
    """A fixed byte stream for shuf, so every draw is reproducible."""
    with open(path, "wb") as handle:
        for counter in range(4096):
            handle.write(hashlib.sha256(f"{SEED}:{counter}".encode()).digest())


def shuffled(items, source):
    keys = [f"{item['file']}:{item['line']}" for item in items]
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    order = {key: index for index, key in enumerate(result.stdout.split())}
    return sorted(items, key=lambda item: order[f"{item['file']}:{item['line']}"])


# Units without a testbench of their own are caught by the top-level test of their function.
TEST_BY_FILE = {
    "lmk_tbase.sv": "sys_tic",
    "lmk_tbase_event.sv": "sys_events",
    "lmk_rec.sv": "sys_ring_full",
    "lmk_rec_intake.sv": "sys_ring_full",
    "lmk_rec_writer.sv": "sys_axi_backpressure",
    "lmk_csr.sv": "sys_reg_rw_random",
    "lmk_csr_regs.sv": "sys_reg_rw_random",
    "lmk_csr_irq.sv": "sys_irq_coalesce",
    "lmk_aid.sv": "aid_drops",
    "lmk_aid_fifo.sv": "aid_full_rate",
}


# The snapshot and the search share one design testbench.
TEST_BY_UNIT = {
    "snap": "unit_acq_design",
    "acq": "unit_acq_design",
}


def catching_test(unit, kind, path):
    if unit == "cgen" and kind == "datapath":
        return "py_codes"
    return TEST_BY_FILE.get(os.path.basename(path), TEST_BY_UNIT.get(unit, f"unit_{unit}"))


def draw(args):
    table = read_table()
    drawn_units = {row["unit"] for row in table}
    taken = {(row["file"], int(row["line"])) for row in table}
    next_id = max((int(row["id"]) for row in table), default=0) + 1

    if args.count:
        plan = {unit: args.count for unit in args.unit}
    else:
        share, lines = shares(UNITS)
        for unit in UNITS:
            print(f"{unit}: {lines[unit]} lines, share {share.get(unit, 0)}")
        wanted = args.unit or UNITS
        plan = {}
        for unit in wanted:
            if unit in drawn_units:
                print(f"{unit}: already drawn, no rows added")
            elif unit not in share:
                print(f"{unit}: no RTL yet, no rows added")
            else:
                plan[unit] = share[unit]

    # control and datapath alternate across the units, so the whole draw is half each
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random")
        random_source(source)
        rows = []
        control_first = True
        for unit in [unit for unit in UNITS if unit in plan]:
            pool = [item for item in candidates(unit) if (item["file"], item["line"]) not in taken
                    and (not args.file or os.path.basename(item["file"]) in args.file)]
            by_kind = {kind: shuffled([item for item in pool if item["kind"] == kind], source)
                       for kind in ("control", "datapath")}
            count = plan[unit]
            first = (count + 1) // 2 if control_first else count // 2
            if count % 2:
                control_first = not control_first
            want = {"control": first, "datapath": count - first}
            if args.kind:
                want = {kind: (count if kind == args.kind else 0) for kind in ("control", "datapath")}
            for kind in ("control", "datapath"):
                other = "datapath" if kind == "control" else "control"
                short = want[kind] - len(by_kind[kind])
                if short > 0:
                    print(f"{unit}: only {len(by_kind[kind])} {kind} lines, {short} taken as {other}")
                    want[kind] -= short
                    want[other] += short
            for kind in ("control", "datapath"):
                picked = 0
                for item in by_kind[kind]:
                    if picked == want[kind]:
                        break
                    mutation = mutate(item, next_id)
                    if mutation is None:
                        continue
                    operator, new_text = mutation
                    rows.append({"id": next_id, "file": item["file"], "line": item["line"], "unit": unit,
                                 "kind": kind, "operator": operator, "old": item["text"].strip(),
                                 "new": new_text.strip(), "test": catching_test(unit, kind, item["file"])})
                    taken.add((item["file"], item["line"]))
                    next_id += 1
                    picked += 1
                if picked < want[kind]:
                    print(f"{unit}: only {picked} of {want[kind]} {kind} rows found")

    if args.dry_run:
        writer = csv.DictWriter(sys.stdout, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    else:
        append_rows(rows)
    kinds = {kind: sum(1 for row in rows if row["kind"] == kind) for kind in ("control", "datapath")}
    print(f"{len(rows)} rows drawn ({kinds['control']} control, {kinds['datapath']} datapath)")
    return 0


# RELOCATE
def write_table(rows):
    path = os.path.join(ROOT, TABLE)
    with open(path, "w", newline="") as handle:
        handle.write(TABLE_NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def closest_by_context(row, places):
    """Keep the places whose neighbouring lines match those of the line when its row was drawn."""
    key = f"{row['id']},{row['file']},{row['line']},"
    found = subprocess.run(["git", "-C", ROOT, "log", "--format=%H", "-S", key, "--", TABLE],
                           capture_output=True, text=True)
    commits = found.stdout.split()
    if not commits:
        return places
    shown = subprocess.run(["git", "-C", ROOT, "show", f"{commits[-1]}:{row['file']}"],
                           capture_output=True, text=True)
    if shown.returncode != 0:
        return places
    before = shown.stdout.split("\n")
    index = int(row["line"]) - 1

    def around(lines, at):
        return [lines[at + step].strip() if 0 <= at + step < len(lines) else None
                for step in (-3, -2, -1, 1, 2, 3)]

    wanted = around(before, index)
    scored = []
    for path, number in places:
        lines = open(os.path.join(ROOT, path)).read().split("\n")
        scored.append((sum(a == b for a, b in zip(wanted, around(lines, number - 1))), path, number))
    best = max(score for score, _, _ in scored)
    return [(path, number) for score, path, number in scored if score == best and best > 0]


def not_seen_before(row, places):
    """Drop the places of a file that already held the text elsewhere when the row's place was
    last written, as many times as it holds it now, because those lines are other lines."""
    key = f"{row['id']},{row['file']},{row['line']},"
    found = subprocess.run(["git", "-C", ROOT, "log", "--format=%H", "-S", key, "--", TABLE],
                           capture_output=True, text=True)
    commits = found.stdout.split()
    if not commits:
        return places
    kept = []
    for path in sorted({path for path, _ in places}):
        shown = subprocess.run(["git", "-C", ROOT, "show", f"{commits[-1]}:{path}"],
                               capture_output=True, text=True)
        before = shown.stdout.split("\n") if shown.returncode == 0 else []
        others = sum(1 for number, line in enumerate(before, 1) if line.strip() == row["old"]
                     and not (path == row["file"] and number == int(row["line"])))
        here = [place for place in places if place[0] == path]
        if len(here) > others:
            kept += here
    return kept


def relocate(args):
    """Follow lines that moved. A line found once in its unit gets its new place, and a row whose
    line is gone leaves the table."""
    kept = []
    for row in read_table():
        path = os.path.join(ROOT, row["file"])
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            kept.append(row)
            continue
        places = []
        folder = os.path.join(ROOT, "rtl", row["unit"])
        for name in sorted(os.listdir(folder)) if os.path.isdir(folder) else []:
            if not name.endswith(".sv"):
                continue
            text = open(os.path.join(folder, name)).read().split("\n")
            places += [(os.path.join("rtl", row["unit"], name), number + 1)
                       for number, line in enumerate(text) if line.strip() == row["old"]]
        places = not_seen_before(row, places)
        if len(places) > 1:
            places = closest_by_context(row, places)
        if len(places) > 1:
            places = [place for place in places if place[0] == row["file"]] or places
        if len(places) == 1:
            print(f"row {row['id']}: {row['file']}:{row['line']} moved to {places[0][0]}:{places[0][1]}")
            row["file"], row["line"] = places[0][0], str(places[0][1])
            kept.append(row)
        elif places:
            print(f"row {row['id']}: line found {len(places)} times, kept at {row['file']}:{row['line']}")
            kept.append(row)
        else:
            print(f"row {row['id']}: line gone, row leaves the table")
    if not args.dry_run:
        write_table(kept)
    return 0


# RUN
def copy_tree(destination):
    def ignore(folder, names):
        if os.path.abspath(folder) == ROOT:
            return [name for name in names if name in ("build", ".git")]
        return [name for name in names if name == "__pycache__"]
    if os.path.exists(destination):
        shutil.rmtree(destination)
    # A clone holds the committed tree, so work in progress never leaks into a run.
    if os.path.isdir(os.path.join(ROOT, ".git")):
        os.makedirs(destination)
        archive = subprocess.run(["git", "-C", ROOT, "archive", "HEAD"], check=True, capture_output=True)
        subprocess.run(["tar", "-x", "-C", destination], input=archive.stdout, check=True)
    else:
        shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)


def apply_row(row, destination):
    path = os.path.realpath(os.path.join(destination, row["file"]))
    if not path.startswith(os.path.realpath(destination) + os.sep):
        raise RuntimeError(f"row {row['id']}: {row['file']} leaves the copy")
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def keep_one_seed(folder, test, seed):
    """Cut the copy's test list down to one listed seed of the test, with its time limit. Without a
    seed the first listed one runs."""
    path = os.path.join(folder, TEST_LIST)
    if not os.path.exists(path):
        return
    with open(path) as handle:
        entries = [line for line in handle if line.split("#", 1)[0].split()[:1] == [test]
                   and (seed is None or line.split("#", 1)[0].split()[1:2] == [seed])]
    if seed is not None and not entries:
        sys.exit(f"seed {seed} of {test} is not in the test list")
    with open(path, "w") as handle:
        handle.writelines(entries[:1])


def run_test(folder, entry, timeout):
    """Outcome of one make test in a copy: passed, failed, build-error or timeout. The entry is a
    test name, or a name and one of its listed seeds as name:seed."""
    test, _, seed = entry.partition(":")
    keep_one_seed(folder, test, seed or None)
    log_path = os.path.join(folder, "mutant.log")
    start = time.time()
    with open(log_path, "w") as log:
        # every copy builds in its own folder, whatever the caller's build folder
        environment = {name: value for name, value in os.environ.items() if name != "LMK_BUILD"}
        process = subprocess.Popen(["make", "--no-print-directory", "test-one", f"TEST={test}", "IN_SIMULATOR=1"], cwd=folder,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True, env=environment)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.time() - start
    elapsed = time.time() - start
    text = open(log_path, errors="replace").read()
    result = re.search(rf"^(PASS|FAIL|KNOWN)\s+{re.escape(test)}\b.*?log:\s*(\S+)", text, re.MULTILINE)
    if result is None:
        return ("build-error" if code else "no-result"), elapsed
    test_log = os.path.join(folder, result.group(2))
    test_text = open(test_log, errors="replace").read() if os.path.exists(test_log) else ""
    if result.group(1) == "PASS" and code == 0:
        return "passed", elapsed
    if os.path.basename(result.group(2)) == "build.log" or re.search(r"^BUILD FAILED", test_text, re.MULTILINE):
        return "build-error", elapsed
    if "wall-clock time-out" in test_text:
        return "timeout", elapsed
    return "failed", elapsed


def read_waivers():
    path = os.path.join(ROOT, WAIVERS)
    waived = {}
    if os.path.exists(path):
        with open(path, newline="") as handle:
            for row in csv.DictReader(line for line in handle if not line.startswith("#")):
                if not row.get("reason", "").strip():
                    sys.exit(f"waiver of mutant {row['id']} has no reason")
                waived[row["id"]] = row["reason"].strip()
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    return waived


def read_equivalent():
    """Survivors with a formal proof that the mutant equals the design, and the proof to run."""
    path = os.path.join(ROOT, EQUIVALENT)
    proofs = {}
    if os.path.exists(path):
        with open(path, newline="") as handle:
            for row in csv.DictReader(line for line in handle if not line.startswith("#")):
                if not row.get("proof", "").strip() or not row.get("reason", "").strip():
                    sys.exit(f"equivalence of mutant {row['id']} names no proof or no reason")
                proofs[row["id"]] = row["proof"].strip()
    return proofs


def run_proof(proof, work):
    """A survivor counts as equivalent only when its proof passes now."""
    folder = os.path.join(work, "proof_" + os.path.splitext(os.path.basename(proof))[0])
    result = subprocess.run(["sby", "-f", "-d", folder, proof], cwd=os.path.join(ROOT, "formal"),
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    status_file = os.path.join(folder, "status")
    status = open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"
    return result.returncode == 0 and status == "PASS"


def run(args):
    table = read_table()
    if not table:
        print("no mutant table")
        print("0 passed, 1 failed")
        return 1
    rows = [row for row in table if not args.unit or row["unit"] in args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        print("no rows for the given units")
        print("0 passed, 1 failed")
        return 1
    waived = read_waivers()
    equivalent = read_equivalent()
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)

    # unmutated copy first, so a kill means the mutant and nothing else
    def base(test):
        folder = os.path.join(work, "baseline", test.replace(":", "_"))
        copy_tree(folder)
        return run_test(folder, test, args.timeout)

    shutil.rmtree(os.path.join(work, "baseline"), ignore_errors=True)
    baseline = {}
    tests = sorted({row["test"] for row in rows})
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, (outcome, elapsed) in zip(tests, pool.map(base, tests)):
            baseline[test] = outcome
            print(f"baseline {test}: {outcome} ({elapsed:.0f} s)", flush=True)

    def one(row):
        folder = os.path.join(work, row["id"])
        copy_tree(folder)
        if baseline[row["test"]] != "passed":
            outcome, elapsed = "baseline-" + baseline[row["test"]], 0.0
        elif not apply_row(row, folder):
            outcome, elapsed = "gone", 0.0
        else:
            result, elapsed = run_test(folder, row["test"], args.timeout)
            outcome = {"failed": "killed", "passed": "survived"}.get(result, result)
        if outcome == "survived" and row["id"] in equivalent:
            outcome = "equivalent" if run_proof(equivalent[row["id"]], work) else "survived, proof failed"
        if outcome != "killed" and row["id"] in waived:
            outcome = "waived"
        print(f"{row['id']:>3} {row['unit']:6} {row['kind']:8} {row['test']:12} {outcome:12} {elapsed:6.0f} s",
              flush=True)
        if outcome in ("killed", "waived", "equivalent") and not args.keep:
            shutil.rmtree(folder)
        return row, outcome, elapsed

    # each mutant has its own copy, so they run side by side
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(one, rows))

    print()
    print(f"{'id':>3} {'unit':6} {'kind':8} {'operator':22} {'test':12} outcome")
    for row, outcome, _ in outcomes:
        note = f"  ({waived[row['id']]})" if outcome == "waived" else ""
        print(f"{row['id']:>3} {row['unit']:6} {row['kind']:8} {row['operator']:22} {row['test']:12} {outcome}{note}")
    passed = sum(1 for _, outcome, _ in outcomes if outcome in ("killed", "waived", "equivalent"))
    failed = len(outcomes) - passed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    global ROOT
    parser = argparse.ArgumentParser(description="Draw, apply and run the one-line RTL mutants.")
    parser.add_argument("--root", default=ROOT, help="repository to work on")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--unit", nargs="+", action="extend", choices=UNITS, default=[])
    draw_parser.add_argument("--count", type=int, help="add this many rows to each given unit")
    draw_parser.add_argument("--dry-run", action="store_true", help="print the rows instead of appending")
    draw_parser.add_argument("--kind", choices=("control", "datapath"), help="draw only lines of this kind")
    draw_parser.add_argument("--file", nargs="+", action="extend", default=[],
                             help="draw only from these files of the unit (base names)")
    relocate_parser = commands.add_parser("relocate", help="follow lines that moved, drop rows whose line is gone")
    relocate_parser.add_argument("--dry-run", action="store_true", help="report without writing")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--unit", nargs="+", action="extend", choices=UNITS, default=[])
    run_parser.add_argument("--id", nargs="+", action="extend", default=[])
    run_parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per test in seconds")
    run_parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("LMK_JOBS", len(os.sched_getaffinity(0)))),
                            help="mutants run side by side")
    args = parser.parse_args()
    ROOT = os.path.abspath(args.root)
    if args.command == "draw":
        if args.count and not args.unit:
            parser.error("--count needs --unit")
        return draw(args)
    if args.command == "relocate":
        return relocate(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
