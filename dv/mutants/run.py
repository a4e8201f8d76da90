#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a copy and runs its test
# ============================================================================

import argparse
import concurrent.futures
import os
import shlex
import signal
import subprocess
import sys
import threading
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import table as mutant_table

# The Makefile includes fragments from syn/ as well as dv/ and tools/.
COPIED = ("rtl", "dv", "syn", "Makefile", "tools")

KILLED = "killed"
SURVIVED = "survived"
NO_BUILD = "no build"
TIMEOUT = "timeout"
NO_APPLY = "no apply"
RETIRED = "retired"
NO_BASELINE = "no baseline"


# The copies run as if make had been started in them, with none of the
# caller's flags or command-line variables.
CLEAN_ENV = {name: value for name, value in os.environ.items()
             if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}


# ----------------------------------------------------------------------------
# Job slots
# ----------------------------------------------------------------------------

class JobSlots:
    """Slots of the jobserver of the make that started this script, if any.

    The slot that make gave this script runs one job; each further job waits
    for a token from the jobserver and returns it when done. Without a
    jobserver only the pool size limits the jobs.
    """

    def __init__(self):
        self.read_fd = None
        self.write_fd = None
        self.own_free = True
        self.lock = threading.Lock()
        for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
            if not flag.startswith("--jobserver-auth="):
                continue
            value = flag.split("=", 1)[1]
            try:
                if value.startswith("fifo:"):
                    self.read_fd = self.write_fd = os.open(value[len("fifo:"):], os.O_RDWR)
                else:
                    read_fd, write_fd = (int(part) for part in value.split(","))
                    os.fstat(read_fd)
                    os.fstat(write_fd)
                    self.read_fd, self.write_fd = read_fd, write_fd
            except (OSError, ValueError):
                self.read_fd = self.write_fd = None

    def acquire(self):
        if self.read_fd is None:
            return None
        with self.lock:
            if self.own_free:
                self.own_free = False
                return b""
        while True:
            try:
                token = os.read(self.read_fd, 1)
            except InterruptedError:
                continue
            if token:
                return token

    def release(self, token):
        if token is None:
            return
        if token == b"":
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)


SLOTS = JobSlots()


def in_slot(function):
    """Runs function(*arguments) while holding a job slot."""
    def wrapped(*arguments):
        token = SLOTS.acquire()
        try:
            return function(*arguments)
        finally:
            SLOTS.release(token)
    return wrapped


def run_logged(command, cwd, log, limit):
    """Runs command in its own process group; returns the exit code, or None past limit."""
    with open(log, "a", encoding="utf-8") as handle:
        handle.write(f"$ {command if isinstance(command, str) else shlex.join(command)}\n")
        handle.flush()
        arguments = ["bash", "-c", command] if isinstance(command, str) else command
        process = subprocess.Popen(arguments, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, env=CLEAN_ENV,
                                   start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            # the test's own children share the group, so the whole group goes
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=10)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            handle.write(f"wall-clock limit of {limit} s reached\n")
            return None


def make_copy(root, target, log):
    os.makedirs(target, exist_ok=True)
    sources = [name for name in COPIED if os.path.exists(os.path.join(root, name))]
    command = ["rsync", "-a", "--delete", "--exclude", "__pycache__"] + sources + [os.path.abspath(target) + "/"]
    return run_logged(command, root, log, 300) == 0


def apply_fault(copy, row):
    """Puts the new text on the row's line; returns None or the reason it cannot."""
    number, problem = mutant_table.locate(copy, row)
    if number is None:
        return problem
    path = os.path.join(copy, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None


def build_checks(copy, unit, checks, log, limit):
    names = {"{unit}": unit, "{rtl}": mutant_table.file_list(unit), "{bench}": mutant_table.bench(unit)}
    for check in checks:
        for name, value in names.items():
            check = check.replace(name, value)
        if run_logged(check, copy, log, limit) != 0:
            return False
    return True


def run_tests(copy, tests, log, limit, make):
    command = f"{make} --no-print-directory -C {shlex.quote(copy)} {tests}"
    code = run_logged(command, ".", log, limit)
    if code is None:
        return TIMEOUT
    return SURVIVED if code == 0 else KILLED


# ----------------------------------------------------------------------------
# Baseline and mutants
# ----------------------------------------------------------------------------

def baseline(options, tests, units):
    """Runs the unmutated tests once in a copy of their own, per testbench."""
    copy = os.path.join(options.work, "baseline")
    log = os.path.join(options.work, "baseline.log")
    open(log, "w", encoding="utf-8").close()
    if not make_copy(options.root, copy, log):
        return {unit: f"copy failed, log {log}" for unit in units}

    # Units that share a testbench and its tests run them once, because two
    # runs of one testbench in the same copy would build into the same place.
    first = {}
    for unit in units:
        first.setdefault((mutant_table.bench(unit), tests[unit]), unit)
    runs = list(first.values())

    def one(unit):
        unit_log = os.path.join(options.work, f"baseline-{unit}.log")
        open(unit_log, "w", encoding="utf-8").close()
        start = time.monotonic()
        if not build_checks(copy, unit, options.check, unit_log, options.timeout):
            return unit, f"build check failed, log {unit_log}", 0
        verdict = run_tests(copy, tests[unit], unit_log, options.timeout, options.make)
        seconds = time.monotonic() - start
        if verdict != SURVIVED:
            return unit, f"{tests[unit]} {'timed out' if verdict == TIMEOUT else 'failed'}, log {unit_log}", seconds
        return unit, None, seconds

    problems = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for unit, problem, seconds in pool.map(in_slot(one), runs):
            sharing = [other for other in units
                       if first[(mutant_table.bench(other), tests[other])] == unit]
            if problem:
                for other in sharing:
                    problems[other] = problem
                print(f"BASELINE FAIL {' '.join(sharing)}: {problem}", flush=True)
            else:
                print(f"baseline {' '.join(sharing)}: {tests[unit]} passed ({seconds:.0f} s)", flush=True)
    return problems


def mutant(options, row):
    copy = os.path.join(options.work, row["id"])
    log = os.path.join(options.work, f"{row['id']}.log")
    open(log, "w", encoding="utf-8").close()
    start = time.monotonic()

    if not make_copy(options.root, copy, log):
        return row, NO_APPLY, "copy failed", 0
    problem = apply_fault(copy, row)
    if problem:
        # a row whose line is gone leaves the table, so it is neither a kill nor a pass
        return row, RETIRED if problem.startswith("gone") else NO_APPLY, problem, 0
    with open(log, "a", encoding="utf-8") as handle:
        handle.write(f"{row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")
    if not build_checks(copy, row["unit"], options.check, log, options.timeout):
        return row, NO_BUILD, "build check failed", time.monotonic() - start
    verdict = run_tests(copy, row["test"], log, options.timeout, options.make)
    return row, verdict, "", time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the listed units against their tests.")
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="", help="run only these ids")
    parser.add_argument("--work", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per mutant")
    parser.add_argument("--check", action="append", default=[],
                        help="build check run in the copy, {unit} standing for the unit")
    parser.add_argument("--make", default="make")
    options = parser.parse_args()
    options.check = [check for check in options.check if check.strip()]

    try:
        table = mutant_table.read(options.table)
    except (OSError, mutant_table.TableError) as error:
        print(f"mutants: {error}")
        return 1

    units = options.units.replace(",", " ").split()
    unknown = [unit for unit in units if unit not in mutant_table.UNITS]
    if unknown:
        print(f"mutants: unknown unit(s) {' '.join(unknown)}")
        return 1
    rows = [row for row in table.rows if row["unit"] in units]
    if options.ids:
        wanted = options.ids.replace(",", " ").split()
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print(f"mutants: no row of {options.table} belongs to the units '{options.units}'")
        return 1
    if not options.check:
        print("mutants: no build check given")
        return 1

    os.makedirs(options.work, exist_ok=True)
    units = sorted({row["unit"] for row in rows}, key=mutant_table.UNITS.index)
    tests = {}
    for unit in units:
        targets = sorted({row["test"] for row in rows if row["unit"] == unit})
        tests[unit] = " ".join(dict.fromkeys(" ".join(targets).split()))
    print(f"mutants: {len(rows)} row(s) of {options.table} for {' '.join(units)}, {options.jobs} job(s)", flush=True)

    # an unmutated failure would make every mutant look killed
    broken = baseline(options, tests, units)

    results = []
    runnable = [row for row in rows if row["unit"] not in broken]

    # Rows that run a top-level test take minutes and the rest seconds, so
    # they start first
    runnable.sort(key=lambda row: "test-top-" not in row["test"])
    for row in rows:
        if row["unit"] in broken:
            results.append((row, NO_BASELINE, broken[row["unit"]], 0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for row, verdict, note, seconds in pool.map(in_slot(lambda row: mutant(options, row)), runnable):
            label = verdict.upper()
            print(f"{label:9} {row['id']} {row['unit']:5} {row['class']:8} {row['file']}:{row['line']} "
                  f"{row['operator']} ({seconds:.0f} s){', ' + note if note else ''}", flush=True)
            results.append((row, verdict, note, seconds))

    # results file and summary
    order = {row["id"]: position for position, row in enumerate(rows)}
    results.sort(key=lambda item: order[item[0]["id"]])
    with open(os.path.join(options.work, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("id\tunit\tclass\tresult\tseconds\twaiver\n")
        for row, verdict, note, seconds in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{verdict}\t{seconds:.1f}\t{row['waiver']}\n")

    killed = [item for item in results if item[1] == KILLED]
    survived = [item for item in results if item[1] == SURVIVED]
    retired = [item for item in results if item[1] == RETIRED]
    not_run = [item for item in results if item[1] not in (KILLED, SURVIVED, RETIRED)]
    for row, verdict, note, _ in survived:
        waiver = f" (waived: {row['waiver']})" if row["waiver"] != "-" else ""
        print(f"survivor {row['id']} {row['file']}:{row['line']}{waiver}\n"
              f"    - {row['old']}\n    + {row['new']}")
    for row, verdict, note, _ in not_run:
        print(f"not run {row['id']} {row['file']}:{row['line']}: {verdict}{', ' + note if note else ''}")
    for row, verdict, note, _ in retired:
        print(f"retired {row['id']} {row['file']}:{row['line']}: {note[len('gone: '):]}; "
              f"draw.py --retire removes the row")

    for unit in units:
        mine = [item for item in results if item[0]["unit"] == unit]
        counts = {verdict: sum(1 for item in mine if item[1] == verdict) for verdict in (KILLED, SURVIVED, RETIRED)}
        print(f"mutants {unit}: {counts[KILLED]} killed, {counts[SURVIVED]} survived, {counts[RETIRED]} retired, "
              f"{len(mine) - sum(counts.values())} not run")
    summary = (f"mutants: {len(killed)} killed, {len(survived)} survived, {len(retired)} retired, "
               f"{len(not_run)} not run")
    print(summary)
    with open(os.path.join(options.work, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(summary + "\n")

    unwaived = [item for item in survived if item[0]["waiver"] == "-"]
    return 1 if unwaived or not_run else 0


if __name__ == "__main__":
    sys.exit(main())
