# ------------------------------------------------------------------------------
# test_trace.py
# Trace checker on known shapes, random TSO runs and the command line
# ------------------------------------------------------------------------------

import os
import subprocess
import sys
import time
import unittest

import litmus
import memorder
import tracecheck
import tso_machine

HERE = os.path.dirname(os.path.abspath(__file__))
TOOL = os.path.join(HERE, "grf_ref.py")
CASES = os.path.join(HERE, "..", "tests", "cases", "litmus")
BUILD = os.environ.get("REF_BUILD", os.path.join(HERE, "..", "..", "build", "ref"))

X = "addr=0x1000 size=8"
Y = "addr=0x1040 size=8"


def run(text, model):
    return tracecheck.check(tracecheck.parse("inline", text), model)


def line(addr, value):
    return "line addr=0x%x data=0x%x\n" % (addr, value)


# Each shape gives the expected result under TSO and RVWMO: None for legal,
# otherwise the axiom named in the report.
SHAPES = {
    "SB": ("""
st core=0 po=0 %(x)s wdata=1
ld core=0 po=1 %(y)s rdata=0
st core=1 po=0 %(y)s wdata=1
ld core=1 po=1 %(x)s rdata=0
""", None, None),
    "SB+fences": ("""
st core=0 po=0 %(x)s wdata=1
fence core=0 po=1 pred=w succ=r
ld core=0 po=2 %(y)s rdata=0
st core=1 po=0 %(y)s wdata=1
fence core=1 po=1 pred=w succ=r
ld core=1 po=2 %(x)s rdata=0
""", "tso", "rvwmo"),
    "MP": ("""
st core=0 po=0 %(x)s wdata=1
st core=0 po=1 %(y)s wdata=1
ld core=1 po=0 %(y)s rdata=1
ld core=1 po=1 %(x)s rdata=0
""", "tso", None),
    "MP+fences": ("""
st core=0 po=0 %(x)s wdata=1
fence core=0 po=1 pred=w succ=w
st core=0 po=2 %(y)s wdata=1
ld core=1 po=0 %(y)s rdata=1
fence core=1 po=1 pred=r succ=r
ld core=1 po=2 %(x)s rdata=0
""", "tso", "rvwmo"),
    "MP+fence+addr": ("""
st core=0 po=0 %(x)s wdata=1
fence core=0 po=1 pred=w succ=w
st core=0 po=2 %(y)s wdata=1
ld core=1 po=0 %(y)s rdata=1
ld core=1 po=1 %(x)s rdata=0 addr_dep=0
""", "tso", "rvwmo"),
    "IRIW": ("""
st core=0 po=0 %(x)s wdata=1
st core=1 po=0 %(y)s wdata=1
ld core=2 po=0 %(x)s rdata=1
ld core=2 po=1 %(y)s rdata=0
ld core=3 po=0 %(y)s rdata=1
ld core=3 po=1 %(x)s rdata=0
""", "tso", None),
    "IRIW+fences": ("""
st core=0 po=0 %(x)s wdata=1
st core=1 po=0 %(y)s wdata=1
ld core=2 po=0 %(x)s rdata=1
fence core=2 po=1 pred=r succ=r
ld core=2 po=2 %(y)s rdata=0
ld core=3 po=0 %(y)s rdata=1
fence core=3 po=1 pred=r succ=r
ld core=3 po=2 %(x)s rdata=0
""", "tso", "rvwmo"),
    "LB": ("""
ld core=0 po=0 %(x)s rdata=1
st core=0 po=1 %(y)s wdata=1
ld core=1 po=0 %(y)s rdata=1
st core=1 po=1 %(x)s wdata=1
""", "tso", None),
    "LB+datas": ("""
ld core=0 po=0 %(x)s rdata=1
st core=0 po=1 %(y)s wdata=1 data_dep=0
ld core=1 po=0 %(y)s rdata=1
st core=1 po=1 %(x)s wdata=1 data_dep=0
""", "tso", "rvwmo"),
    "2+2W": ("""
st core=0 po=0 %(x)s wdata=1
st core=0 po=1 %(y)s wdata=2
st core=1 po=0 %(y)s wdata=1
st core=1 po=1 %(x)s wdata=2
""" + line(0x1000, 1) + line(0x1040, 1), "tso", None),
    "CoRR": ("""
st core=0 po=0 %(x)s wdata=1
ld core=1 po=0 %(x)s rdata=1
ld core=1 po=1 %(x)s rdata=0
""", "coherence", "coherence"),
    "CoWR": ("""
st core=0 po=0 %(x)s wdata=1
st core=1 po=0 %(x)s wdata=2
ld core=1 po=1 %(x)s rdata=1
""" + line(0x1000, 1) + line(0x1000, 2), "coherence", "coherence"),
    "AMO lost update": ("""
amo core=0 po=0 %(x)s op=add rdata=0 wdata=1
amo core=1 po=0 %(x)s op=add rdata=0 wdata=2
""" + line(0x1000, 1) + line(0x1000, 2), "atomicity", "atomicity"),
    "AMO lost update, final value only": ("""
amo core=0 po=0 %(x)s op=add rdata=0 wdata=1
amo core=1 po=0 %(x)s op=add rdata=0 wdata=2
""" + line(0x1000, 2), "atomicity", "atomicity"),
    "AMO chain": ("""
amo core=0 po=0 %(x)s op=add rdata=0 wdata=1
amo core=1 po=0 %(x)s op=add rdata=1 wdata=2
ld core=1 po=1 %(x)s rdata=3
""" + line(0x1000, 1) + line(0x1000, 3), None, None),
    "SC without LR": ("""
sc core=0 po=0 %(x)s wdata=1 ok=1
""", "lr/sc", "lr/sc"),
    "SC on another line": ("""
lr core=0 po=0 %(x)s rdata=0
sc core=0 po=1 %(y)s wdata=1 ok=1
""", "lr/sc", "lr/sc"),
    "SC after a foreign store": ("""
lr core=0 po=0 %(x)s rdata=0
st core=1 po=0 %(x)s wdata=5
sc core=0 po=1 %(x)s wdata=1 ok=1
""" + line(0x1000, 5) + line(0x1000, 1), "atomicity", "atomicity"),
    "SC fails": ("""
lr core=0 po=0 %(x)s rdata=0
st core=1 po=0 %(x)s wdata=5
sc core=0 po=1 %(x)s wdata=1 ok=0
ld core=0 po=2 %(x)s rdata=5
""" + line(0x1000, 5), None, None),
    "value never written": ("""
st core=0 po=0 %(x)s wdata=1
ld core=1 po=0 %(x)s rdata=0x77
""", "value", "value"),
    "log reverts": ("""
st core=0 po=0 %(x)s wdata=1
st core=1 po=0 %(x)s wdata=2
""" + line(0x1000, 1) + line(0x1000, 2) + line(0x1000, 1), "write order", "write order"),
    "log loses a store": ("""
st core=0 po=0 %(x)s wdata=1
""" + line(0x1000, 0), "write order", "write order"),
    "torn doubleword": ("""
st core=0 po=0 addr=0x1000 size=4 wdata=0x11
st core=0 po=1 addr=0x1004 size=4 wdata=0x22
ld core=1 po=0 addr=0x1000 size=8 rdata=0x2200000000
""", "tso", None),
    "whole doubleword": ("""
st core=0 po=0 addr=0x1000 size=4 wdata=0x11
st core=0 po=1 addr=0x1004 size=4 wdata=0x22
ld core=1 po=0 addr=0x1000 size=8 rdata=0x2200000011
ld core=1 po=1 addr=0x1004 size=2 rdata=0x22
""", None, None),
    "device access": ("""
st core=0 po=0 addr=0x40000000 size=4 wdata=0x5 io=1
ld core=0 po=1 addr=0x40000000 size=4 rdata=0x9 io=1
st core=0 po=2 %(x)s wdata=1
""", None, None),
    "lock by AMO swap": ("""
amo core=0 po=0 %(x)s op=swap rdata=0 wdata=1
st core=0 po=1 %(y)s wdata=7
fence core=0 po=2 pred=rw succ=w
st core=0 po=3 %(x)s wdata=0
amo core=1 po=0 %(x)s op=swap rdata=1 wdata=1
amo core=1 po=1 %(x)s op=swap rdata=0 wdata=1 aq=1
ld core=1 po=2 %(y)s rdata=7
""", None, None),
    "lock broken": ("""
amo core=0 po=0 %(x)s op=swap rdata=0 wdata=1 aq=1
st core=0 po=1 %(y)s wdata=7
fence core=0 po=2 pred=rw succ=w
st core=0 po=3 %(x)s wdata=0
amo core=1 po=0 %(x)s op=swap rdata=0 wdata=1 aq=1
ld core=1 po=1 %(y)s rdata=0
""", "tso", "rvwmo"),
}

BAD_RECORDS = [
    "frob core=0 po=0",
    "ld core=0 po=0 addr=0x1000 size=8",
    "ld core=0 po=0 addr=0x1000 size=8 rdata=1 color=2",
    "ld core=0 po=0 addr=0x1000 size=8 rdata=1 rdata=1",
    "ld core=0 po=0 addr=0x1000 size=3 rdata=1",
    "ld core=0 po=0 addr=0x1004 size=8 rdata=1",
    "st core=0 po=0 addr=0x1000 size=1 wdata=0x100",
    "amo core=0 po=0 addr=0x1002 size=4 op=add rdata=0 wdata=1",
    "amo core=0 po=0 addr=0x1000 size=8 op=nand rdata=0 wdata=1",
    "fence core=0 po=0 pred=x succ=r",
    "ld core=0 po=0 addr=0x1000 size=8 rdata=zz",
    "line addr=0x1008 data=0",
    "st core=0 po=0 addr=0x1000 size=8 wdata=1 data_dep=0",
    "sc core=0 po=0 addr=0x1000 size=8 wdata=1 ok=2",
    "ld core=0 po=0 addr=0x1000 size=8 rdata=1 io=1 aq=1",
    "ld core=0 po=0 addr=0x1000",
]


class Shapes(unittest.TestCase):
    def test_shapes(self):
        for name, (text, tso, rvwmo) in SHAPES.items():
            text = text % {"x": X, "y": Y}
            for model, expected in (("tso", tso), ("rvwmo", rvwmo)):
                with self.subTest(shape=name, model=model):
                    violation = run(text, model)
                    if expected is None:
                        self.assertIsNone(violation, violation and violation.message)
                    else:
                        self.assertIsNotNone(violation)
                        self.assertEqual(violation.axiom, expected, violation.message)

    def test_bad_records(self):
        for record in BAD_RECORDS:
            with self.subTest(record=record):
                with self.assertRaises(tracecheck.TraceError):
                    tracecheck.parse("inline", record + "\n")

    def test_program_order_must_increase(self):
        with self.assertRaises(tracecheck.TraceError):
            tracecheck.parse("inline", "st core=0 po=4 %s wdata=1\nld core=0 po=4 %s rdata=1\n"
                             % (X, X))

    def test_report_is_a_short_cycle(self):
        violation = run(SHAPES["MP"][0] % {"x": X, "y": Y}, "tso")
        self.assertEqual([label for _, label in violation.cycle], ["po", "rfe", "po", "fr"])


class LitmusRuns(unittest.TestCase):
    """Every final state of a plain litmus test, written as a run trace, is
    legal exactly when the global-order engine allows it."""

    NAMES = ("sb.lit", "sb_fences.lit", "mp.lit", "mp_fences.lit", "mp_fence_tso.lit",
             "iriw.lit", "iriw_fences.lit", "lb.lit", "2plus2w.lit", "corr.lit")

    @staticmethod
    def trace(test, outcome):
        state = dict(zip(test.keys, outcome))
        address = {name: 0x1000 + 0x40 * index for index, name in enumerate(test.locations)}
        records = []
        for core, program in enumerate(test.cores):
            for po, instruction in enumerate(program):
                head = "core=%d po=%d" % (core, po)
                if instruction.op == "ld":
                    records.append("ld %s addr=0x%x size=8 rdata=%d" % (
                        head, address[instruction.loc], state["%d:%s" % (core, instruction.rd)]))
                elif instruction.op == "st":
                    records.append("st %s addr=0x%x size=8 wdata=%d" % (
                        head, address[instruction.loc], instruction.src))
                elif instruction.op == "fence":
                    records.append("fence %s pred=%s succ=%s" % (
                        head, instruction.pred or "i", instruction.succ or "i"))
                elif instruction.op == "fence.tso":
                    records.append("fence.tso " + head)
        for name in test.locations:
            records.append("line addr=0x%x data=%d" % (address[name], state[name]))
        return "\n".join(records) + "\n"

    def test_outcomes(self):
        for name in self.NAMES:
            test = litmus.parse(os.path.join(CASES, name))
            allowed = {model: memorder.enumerate_outcomes(test, model)
                       for model in ("tso", "rvwmo")}
            for outcome in sorted(allowed["rvwmo"]):
                text = self.trace(test, outcome)
                for model in ("tso", "rvwmo"):
                    with self.subTest(name=name, outcome=test.format(outcome), model=model):
                        violation = run(text, model)
                        self.assertEqual(violation is None, outcome in allowed[model])


class RandomRuns(unittest.TestCase):
    def test_small_runs_are_legal(self):
        for seed in range(40):
            text = tso_machine.random_trace(seed, 2 + seed % 3, 150, lines=2 + seed % 3)
            trace = tracecheck.parse("seed %d" % seed, text)
            for model in ("tso", "rvwmo"):
                with self.subTest(seed=seed, model=model):
                    violation = tracecheck.check(trace, model)
                    self.assertIsNone(violation, violation and violation.describe(trace.events))

    def test_large_run(self):
        text = tso_machine.random_trace(7, 4, 5000)
        trace = tracecheck.parse("large", text)
        self.assertEqual(len(trace.events), 20000)
        for model in ("tso", "rvwmo"):
            start = time.time()
            violation = tracecheck.check(tracecheck.parse("large", text), model)
            elapsed = time.time() - start
            with self.subTest(model=model):
                self.assertIsNone(violation)
                self.assertLess(elapsed, 10.0)

        # a load after its own store that reads the initial value breaks coherence
        lines = text.splitlines()
        stored = set()
        for index, record in enumerate(lines):
            fields = dict(item.split("=", 1) for item in record.split()[1:])
            key = (fields.get("core"), fields.get("addr"), fields.get("size"))
            if record.startswith("st ") and fields["size"] == "8":
                stored.add(key)
            elif record.startswith("ld ") and key in stored and index > len(lines) // 2:
                lines[index] = record.rsplit("rdata=", 1)[0] + "rdata=0x0"
                break
        broken = tracecheck.parse("broken", "\n".join(lines) + "\n")
        start = time.time()
        violation = tracecheck.check(broken, "tso")
        self.assertLess(time.time() - start, 10.0)
        self.assertEqual(violation.axiom, "coherence")
        self.assertLessEqual(len(violation.cycle), 4)

    def test_large_run_needs_unique_values(self):
        records = ["amo core=%d po=%d %s op=swap rdata=1 wdata=1" % (core, po, X)
                   for po in range(150) for core in range(3)]
        with self.assertRaises(tracecheck.TraceError):
            run("\n".join(records) + "\n", "tso")


class CommandLine(unittest.TestCase):
    def call(self, *arguments):
        return subprocess.run([sys.executable, TOOL] + list(arguments),
                              capture_output=True, text=True).returncode

    def write(self, name, text):
        os.makedirs(BUILD, exist_ok=True)
        path = os.path.join(BUILD, name)
        with open(path, "w") as handle:
            handle.write(text)
        return path

    def test_exit_status(self):
        sb = os.path.join(CASES, "sb.lit")
        mp = os.path.join(CASES, "mp.lit")
        self.assertEqual(self.call("enumerate", sb, "--model", "tso"), 0)
        self.assertEqual(self.call("enumerate", sb, "--model", "rvwmo", "--engine", "order"), 0)
        broken = self.write("broken.lit", "litmus broken\ninit x=0\ncore 0\n stx x, 1\n")
        self.assertEqual(self.call("enumerate", broken, "--model", "tso"), 2)

        legal = self.write("mp.trace", SHAPES["MP"][0] % {"x": X, "y": Y})
        self.assertEqual(self.call("check", legal, "--model", "rvwmo"), 0)
        self.assertEqual(self.call("check", legal, "--model", "tso"), 1)
        garbled = self.write("garbled.trace", "st core=0 po=0 %s wdata=1\nhello\n" % X)
        self.assertEqual(self.call("check", garbled, "--model", "tso"), 2)
        self.assertEqual(self.call("check", legal, "--model", "sc"), 2)

        runs = self.write("mp.final", "1:r1=1 1:r2=1\n1:r1=0 1:r2=0\n")
        self.assertEqual(self.call("outcome", mp, runs, "--model", "tso"), 0)
        runs = self.write("mp_bad.final", "1:r1=1 1:r2=1\n1:r1=1 1:r2=0\n")
        self.assertEqual(self.call("outcome", mp, runs, "--model", "tso"), 1)
        self.assertEqual(self.call("outcome", mp, runs, "--model", "rvwmo"), 0)
        runs = self.write("mp_unknown.final", "1:r7=1\n")
        self.assertEqual(self.call("outcome", mp, runs, "--model", "tso"), 2)


if __name__ == "__main__":
    unittest.main()
