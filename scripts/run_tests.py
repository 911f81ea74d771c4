#!/usr/bin/env python3
"""Build and run the test list, and print one line per test and a closing count."""

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("LMK_BUILD") or os.path.join(ROOT, "build", "test")
COVERAGE = os.path.join(BUILD, "coverage")
TOP_PREFIXES = ("sys_", "track_", "loop_", "acq_", "target_", "aid_")
# Verilator's default -Os keeps the compiler on the top's largest generated file for over half an
# hour with coverage on, where -O1 builds the whole top in about three minutes.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-MAKEFLAGS", "OPT_FAST=-O1",
]
UNIT_BENCHES = {
    "unit_corr": ("dv/unit/corr/corr.f", "tb"),
    "unit_arb": ("dv/unit/corr/arb.f", "arb_tb"),
    "unit_sched": ("dv/unit/sched/sched.f", "tb"),
    "unit_dfe": ("dv/unit/dfe/dfe.f", "tb_dfe"),
    "unit_notch": ("dv/unit/notch/notch.f", "tb_notch"),
    "unit_cgen": ("dv/unit/cgen/cgen.f", "tb_cgen"),
    "unit_bsync": ("dv/unit/bsync/bsync.f", "tb"),
    "unit_acq": ("dv/unit/acq/acq.f", "tb_acq"),
    "unit_loop": ("dv/unit/loop/loop.f", "tb_loop"),
    "unit_loop_closed": ("dv/unit/loop_closed/loop_closed.f", "tb_loop_closed"),
    "unit_acq_design": ("dv/unit/acq_design/acq_design.f", "tb_acq_design"),
    "unit_acq_budget": ("dv/unit/acq_design/acq_budget.f", "tb_acq_design"),
    "unit_acq_wrap": ("dv/unit/acq_design/acq_wrap.f", "tb_acq_design"),
    "unit_loop_mutants": ("dv/unit/loop_mutants/loop_mutants.f", "tb_loop_mutants"),
    "unit_rec_mutants": ("dv/unit/rec_mutants/rec_mutants.f", "tb_rec_mutants"),
    "unit_att": ("dv/unit/att/att.f", "tb_att"),
    "unit_aid": ("dv/unit/aid/aid.f", "tb_aid"),
}
# The top's build and the tests with a limit of an hour or more are the longest chains of the run,
# so the other tests and the unit benches' builds run this much below them and take what they leave.
BESIDE_NICE = 5
LONG_LIMIT = 3600
# Verilator stops at the first $error by default, which skips the coverage write of a failing test,
# so a run goes on to its own end and the error lines in its log fail it.
ERROR_LIMIT = "+verilator+error+limit+1000000"
FAIL_PATTERNS = re.compile(r"(%Error|%Fatal|Assertion failed|assertion .* failed|\bFATAL\b)", re.IGNORECASE)


def read_list(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 2:
                sys.exit(f"{path}:{number}: expected '<name> <seed> [timeout_s]'")
            timeout = int(fields[2]) if len(fields) > 2 else 600
            entries.append((fields[0], int(fields[1]), timeout))
    return entries


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if not line.strip() or line.startswith("#"):
                    continue
                name, _, reason = line.partition(":")
                if not reason.strip():
                    sys.exit(f"{path}:{number}: every known issue needs a reason")
                known[name.strip()] = reason.strip()
    return known


def run(cmd, log, timeout, cwd=ROOT, nice=0):
    start = time.time()
    if nice and shutil.which("nice"):
        cmd = f"nice -n {nice} {cmd}" if isinstance(cmd, str) else ["nice", "-n", str(nice), *cmd]
    # Each run leads its own process group, so a time-out stops the simulator under the shell too.
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                shell=isinstance(cmd, str), start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write(f"\nwall-clock time-out after {timeout} s\n")
            code = -1
    return code, time.time() - start


def cores():
    """Cores this process may run on, which can be fewer than the machine has."""
    if hasattr(os, "sched_getaffinity"):
        return max(1, len(os.sched_getaffinity(0)))
    return max(1, os.cpu_count() or 1)


def verilate(name, filelists, top, defines=(), coverage=False, jobs=None, nice=0):
    mdir = os.path.join(BUILD, name + ("_cov" if coverage else ""))
    os.makedirs(mdir, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs or cores()), "--top-module", top, "--Mdir", mdir, "-o", "sim"]
    # Every bench compiles the same runtime library, so a compiler cache saves all but the first.
    if shutil.which("ccache"):
        cmd += ["-MAKEFLAGS", "OBJCACHE=ccache"]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    for item in defines:
        cmd.append("+define+" + item)
    for flist in filelists:
        cmd += ["-f", flist]
    log = os.path.join(mdir, "build.log")
    code, _ = run(cmd, log, 3600, nice=nice)
    return code == 0, os.path.join(mdir, "sim"), log


def check_log(log, name, need_line):
    text = open(log, errors="replace").read()
    if FAIL_PATTERNS.search(text):
        return False
    if need_line and f"TEST PASSED: {name}" not in text:
        return False
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
    parser.add_argument("--only", help="run this test alone")
    parser.add_argument("--sim-run", default="", help="simulator command line prefix")
    parser.add_argument("--sim-random-start", default="", help="simulator options for a random start state")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("LMK_JOBS", cores())),
                        help="tests run at once, each on one thread, beside the builds")
    parser.add_argument("--simulator", action="store_true",
                        help="run the unit and top-level tests in the simulator instead of Verilator")
    args = parser.parse_args()
    jobs = max(1, args.jobs)

    started = time.time()
    os.makedirs(BUILD, exist_ok=True)
    if args.coverage:
        os.makedirs(COVERAGE, exist_ok=True)
    entries = read_list(args.list)
    known = read_known(args.known)
    if args.only:
        entries = [entry for entry in entries if entry[0] == args.only] or [(args.only, 1, 900)]

    def bench_of(name):
        if args.simulator and (name in UNIT_BENCHES or name.startswith(TOP_PREFIXES)):
            return None
        if name in UNIT_BENCHES:
            return name
        if name.startswith(TOP_PREFIXES):
            return "top"
        return None

    # BUILDS
    # One build at a time on every core, the top first, because its tests are the longest. Tests
    # that need no build run beside them, and every other test starts once its own build is done.
    benches = []
    for name, _, _ in entries:
        bench = bench_of(name)
        if bench is not None and bench not in benches:
            benches.append(bench)
    benches.sort(key=lambda bench: bench != "top")
    built = {}
    lock = threading.Condition()
    build_seconds = [0.0]

    def build_all():
        try:
            for bench in benches:
                began = time.time()
                if bench == "top":
                    result = verilate("top", ["rtl/lmk_top.f", "dv/tb/lmk_tb.f"], "tb_top", coverage=args.coverage,
                                      jobs=jobs)
                else:
                    flist, top = UNIT_BENCHES[bench]
                    result = verilate(bench, [flist], top, coverage=args.coverage, jobs=jobs, nice=BESIDE_NICE)
                build_seconds[0] += time.time() - began
                with lock:
                    built[bench] = result
                    lock.notify_all()
        finally:
            # A crash of the build thread fails the benches it left, so no test waits for them.
            with lock:
                for bench in benches:
                    if bench not in built:
                        log = os.path.join(BUILD, f"{bench}_not_built.log")
                        with open(log, "w") as out:
                            out.write(f"bench {bench} was not built\n")
                        built[bench] = (False, "", log)
                lock.notify_all()

    def one(entry):
        name, seed, timeout = entry
        began = time.time()
        nice = 0 if timeout >= LONG_LIMIT else BESIDE_NICE
        log = os.path.join(BUILD, f"{name}_{seed}.log")
        ok = False
        cover = []
        if args.coverage:
            cover = [f"+verilator+coverage+file+{os.path.join(COVERAGE, f'{name}_{seed}.dat')}"]
        if args.simulator and (name in UNIT_BENCHES or name.startswith(TOP_PREFIXES)):
            if name in UNIT_BENCHES:
                flist, top = UNIT_BENCHES[name]
                lists = f"-f {flist}"
            else:
                lists, top = "-f rtl/lmk_top.f -f dv/tb/lmk_tb.f", "tb_top"
            # Elaborate first, so a design that does not build is told apart from a failing test.
            blog = os.path.join(BUILD, f"{name}_sim", "build.log")
            os.makedirs(os.path.dirname(blog), exist_ok=True)
            code, _ = run(f"{args.sim_run} {lists} --top {top} --lint-only", blog, timeout, nice=nice)
            if code != 0:
                log = blog
            else:
                cmd = (f"{args.sim_run} {lists} --top {top} --seed {seed} "
                       f"+SEED={seed} +seed={seed} +TEST={name}")
                code, _ = run(cmd, log, timeout, nice=nice)
                ok = code == 0 and check_log(log, name, name not in UNIT_BENCHES)
        elif name in UNIT_BENCHES:
            good, binary, blog = built[name]
            if good:
                code, _ = run([binary, f"+verilator+seed+{seed}", ERROR_LIMIT, f"+SEED={seed}", f"+seed={seed}", *cover], log, timeout,
                              nice=nice)
                ok = code == 0 and check_log(log, name, False)
            else:
                log = blog
        elif name.startswith(TOP_PREFIXES):
            good, binary, blog = built["top"]
            if good:
                code, _ = run([binary, f"+verilator+seed+{seed}", ERROR_LIMIT, f"+SEED={seed}", f"+TEST={name}", *cover], log, timeout,
                              nice=nice)
                ok = code == 0 and check_log(log, name, True)
            else:
                log = blog
        elif name.startswith("sim_"):
            test = name[len("sim_"):]
            if not args.sim_run:
                ok = False
                with open(log, "w") as out:
                    out.write("no simulator command given\n")
            else:
                extra = args.sim_random_start.replace("SEED", str(seed)) if "random" in test else ""
                cmd = (f"{args.sim_run} -f rtl/lmk_top.f -f dv/tb/lmk_tb.f --top tb_top --seed {seed} "
                       f"{extra} +SEED={seed} +TEST={test}")
                code, _ = run(cmd, log, timeout, nice=nice)
                ok = code == 0 and check_log(log, test, True)
        elif name.startswith("py_"):
            script = {
                "py_regs": "python3 dv/tests/regs/check_header.py",
                "py_regs_faults": "python3 dv/tests/regs/check_header_faults.py",
                "py_bounds": "python3 dv/py/fixed_point_bounds.py",
                "py_notch": "python3 dv/py/notch_float.py",
                "py_loop_bounds": "python3 dv/py/loop_bounds.py",
                "py_codes": "bash dv/py/run_code_check.sh",
            }.get(name)
            if script is None:
                with open(log, "w") as out:
                    out.write(f"unknown test {name}\n")
            else:
                code, _ = run(script, log, timeout, nice=nice)
                ok = code == 0
        else:
            with open(log, "w") as out:
                out.write(f"unknown test kind {name}\n")
        return name, ok, log, time.time() - began

    # SCHEDULE
    # The tests with the longest wall-clock limits start first, so the last ones to finish are
    # short. Every test is one thread, so as many run at once as there are jobs.
    waiting = sorted(range(len(entries)), key=lambda index: (-entries[index][2], index))
    results = {}

    def report(name, ok, log, seconds):
        if ok:
            status = "PASS"
        elif name in known:
            status = "KNOWN"
        else:
            status = "FAIL"
        reason = f"  ({known[name]})" if status == "KNOWN" else ""
        print(f"{status:5} {name}{reason}  log: {os.path.relpath(log, ROOT)}  ({seconds:.0f} s)", flush=True)

    def worker():
        while True:
            with lock:
                while True:
                    ready = [index for index in waiting
                             if bench_of(entries[index][0]) is None or bench_of(entries[index][0]) in built]
                    if ready or not waiting:
                        break
                    lock.wait()
                if not ready:
                    return
                index = ready[0]
                waiting.remove(index)
            try:
                outcome = one(entries[index])
            except Exception as error:
                name, seed, _ = entries[index]
                log = os.path.join(BUILD, f"{name}_{seed}.log")
                with open(log, "a") as out:
                    out.write(f"\nrunner error: {error!r}\n")
                outcome = (name, False, log, 0.0)
            with lock:
                results[index] = outcome
                report(*outcome)

    builder = threading.Thread(target=build_all)
    builder.start()
    workers = [threading.Thread(target=worker) for _ in range(min(jobs, len(entries)) or 1)]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    builder.join()

    outcomes = [results[index] for index in range(len(entries))]
    passed = sum(1 for _, ok, _, _ in outcomes if ok)
    known_failed = sum(1 for name, ok, _, _ in outcomes if not ok and name in known)
    failed = len(outcomes) - passed - known_failed
    if known_failed:
        print(f"{known_failed} listed known issues failed as expected")
    print(f"{passed} passed, {failed} failed")
    print(f"builds {build_seconds[0]:.0f} s beside the tests, whole run {time.time() - started:.0f} s "
          f"with up to {len(workers)} tests at once")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
