#!/usr/bin/env python3
# ------------------------------------------------------------------------------
# tb_litmus.py
# Litmus programs for the testbench and judgement of their outcomes
# ------------------------------------------------------------------------------

"""Usage:
    tb_litmus.py pack OUT.prog FILE.lit...
    tb_litmus.py judge OUTCOMES --model tso|rvwmo FILE.lit...
    tb_litmus.py traces --model tso|rvwmo TRACE...
    tb_litmus.py select --max-cores N FILE.lit...
"""

import os
import subprocess
import sys
import tempfile
from collections import Counter

HERE = os.path.dirname(os.path.abspath(__file__))
REF = os.path.join(HERE, "..", "ref")
sys.path.insert(0, REF)

import litmus  # noqa: E402

AMO_CODES = {"swap": 0, "add": 1, "and": 2, "or": 3, "xor": 4,
             "min": 5, "max": 6, "minu": 7, "maxu": 8}
FENCE_BITS = {"w": 1, "r": 2, "o": 4, "i": 8}
SIZE_D = 3
MASK = (1 << 64) - 1


def register(name):
    return int(name[1:]) if isinstance(name, str) else -1


def operand(value):
    """Register index and immediate of an operand."""
    if value is None:
        return -1, 0
    if isinstance(value, str):
        return register(value), 0
    return -1, value & MASK


def fence_bits(text):
    return sum(FENCE_BITS[letter] for letter in set(text or ""))


def line_of(instr, locations):
    loc = locations.index(instr.loc) if instr.loc is not None else -1
    rd = register(instr.rd) if instr.rd is not None else -1
    areg = register(instr.addr_reg) if instr.addr_reg is not None else -1
    src_reg, src_imm = operand(instr.src)
    if instr.op == "li":
        a_reg, a_imm = -1, instr.a & MASK
    else:
        a_reg, a_imm = operand(instr.a)
    b_reg, b_imm = operand(instr.b)
    amo = AMO_CODES[instr.amo] if instr.amo else 0
    target = instr.target if instr.target is not None else -1
    size = SIZE_D if loc >= 0 else 0
    fields = [instr.op, rd, loc, areg, src_reg, "%x" % src_imm, a_reg, "%x" % a_imm,
              b_reg, "%x" % b_imm, amo, int(instr.aq), int(instr.rl),
              fence_bits(instr.pred), fence_bits(instr.succ), target, size, 0, 0]
    return " ".join(str(field) for field in fields)


def pack(out_path, paths):
    lines = []
    for path in paths:
        test = litmus.parse(path)
        lines.append("test %s %d" % (test.name, len(test.cores)))
        for name in test.locations:
            lines.append("loc %s %x %d" % (name, test.init[name], SIZE_D))
        for key in test.keys:
            lines.append("key %s" % key)
        for core, program in enumerate(test.cores):
            lines.append("core %d" % core)
            for instr in program:
                lines.append(line_of(instr, test.locations))
        lines.append("end")
    with open(out_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


# ------------------------------------------------------------------------------
# Judgement
# ------------------------------------------------------------------------------

def read_outcomes(path):
    runs = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if words[0] != "outcome" or len(words) < 3:
                raise SystemExit("%s:%d: not an outcome line" % (path, number))
            values = {}
            for item in words[3:]:
                key, _, value = item.partition("=")
                values[key] = int(value, 0)
            runs.append((words[1], values))
    return runs


def verdicts(lit_path, states, model):
    """Asks the reference model which final states are allowed."""
    with tempfile.NamedTemporaryFile("w", suffix=".state", delete=False) as handle:
        for state in states:
            handle.write(" ".join("%s=%d" % item for item in state) + "\n")
        state_path = handle.name
    try:
        result = subprocess.run(
            [sys.executable, os.path.join(REF, "grf_ref.py"), "outcome", lit_path, state_path,
             "--model", model], capture_output=True, text=True)
    finally:
        os.unlink(state_path)
    if result.returncode not in (0, 1):
        raise SystemExit("grf_ref.py outcome failed on %s:\n%s%s" % (lit_path, result.stdout,
                                                                    result.stderr))
    found = {}
    for line in result.stdout.splitlines():
        if line.startswith("line "):
            number = int(line.split()[1].rstrip(":"))
            found[number] = line.rstrip().endswith(": allowed")
    if sorted(found) != list(range(1, len(states) + 1)):
        raise SystemExit("grf_ref.py outcome gave no verdict for some states of %s" % lit_path)
    return [found[number] for number in range(1, len(states) + 1)]


def judge(outcome_path, model, paths):
    tests = {}
    for path in paths:
        tests[litmus.parse(path).name] = path
    runs = read_outcomes(outcome_path)
    if not runs:
        print("judge: no outcome in %s" % outcome_path)
        return 1
    seen = {}
    for name, values in runs:
        if name not in tests:
            print("judge: outcome of unknown test %s" % name)
            return 1
        seen.setdefault(name, Counter())[tuple(values.items())] += 1
    forbidden = 0
    for name in sorted(seen):
        states = sorted(seen[name])
        for state, verdict in zip(states, verdicts(tests[name], states, model)):
            text = " ".join("%s=%d" % item for item in state)
            print("%-20s %5d  %-9s %s" % (name, seen[name][state],
                                           "allowed" if verdict else "FORBIDDEN", text))
            forbidden += not verdict
    missing = sorted(set(tests) - set(seen))
    for name in missing:
        print("judge: no run of %s" % name)
    print("judge: %d runs, %d forbidden outcomes under %s" % (len(runs), forbidden, model))
    return 1 if forbidden or missing else 0


def traces(model, paths):
    """Runs the reference model's trace check on every trace of a run."""
    import grf_ref
    if not paths:
        print("traces: no trace")
        return 1
    failed = 0
    for path in paths:
        status = grf_ref.main(["check", path, "--model", model])
        failed += status != 0
    print("traces: %d checked, %d failed under %s" % (len(paths), failed, model))
    return 1 if failed else 0


def select(max_cores, paths):
    """Prints the tests that run on at most max_cores units."""
    for path in paths:
        if len(litmus.parse(path).cores) <= max_cores:
            print(path)
    return 0


def main(argv):
    if len(argv) >= 3 and argv[0] == "pack":
        return pack(argv[1], argv[2:])
    if len(argv) >= 5 and argv[0] == "judge" and argv[2] == "--model":
        return judge(argv[1], argv[3], argv[4:])
    if len(argv) >= 3 and argv[0] == "traces" and argv[1] == "--model":
        return traces(argv[2], argv[3:])
    if len(argv) >= 3 and argv[0] == "select" and argv[1] == "--max-cores":
        return select(int(argv[2]), argv[3:])
    print(__doc__.strip())
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
