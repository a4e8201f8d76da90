# ------------------------------------------------------------------------------
# test_litmus.py
# Litmus outcomes against published results and engine agreement
# ------------------------------------------------------------------------------

import os
import random
import unittest

import candidates
import litmus
import memorder

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "tests", "cases", "litmus")

# Whether the outcome named by each file's condition is allowed. The plain
# shapes follow the x86-TSO model (Sewell et al., "x86-TSO: A Rigorous and
# Usable Programmer's Model for x86 Multiprocessors") and the RVWMO chapter of
# the RISC-V unprivileged specification with its litmus suite. The atomic
# shapes follow from the atomicity axiom of both models.
PUBLISHED = {
    "sb.lit": ("allowed", "allowed"),
    "sb_fences.lit": ("forbidden", "forbidden"),
    "mp.lit": ("forbidden", "allowed"),
    "mp_fences.lit": ("forbidden", "forbidden"),
    "mp_fence_tso.lit": ("forbidden", "forbidden"),
    "iriw.lit": ("forbidden", "allowed"),
    "iriw_fences.lit": ("forbidden", "forbidden"),
    "lb.lit": ("forbidden", "allowed"),
    "lb_data.lit": ("forbidden", "forbidden"),
    "2plus2w.lit": ("forbidden", "allowed"),
    "corr.lit": ("forbidden", "forbidden"),
    "dr4_store_amo.lit": ("forbidden", "forbidden"),
    "lrsc_increment.lit": ("forbidden", "forbidden"),
    "lock2.lit": ("forbidden", "forbidden"),
    "lock4.lit": ("forbidden", "forbidden"),
}

# Number of distinct final states, counted by hand.
COUNTS = {
    ("sb.lit", "tso"): 4, ("sb.lit", "rvwmo"): 4,
    ("mp.lit", "tso"): 3, ("mp.lit", "rvwmo"): 4,
    ("iriw.lit", "tso"): 15, ("iriw.lit", "rvwmo"): 16,
    ("corr.lit", "tso"): 3, ("2plus2w.lit", "rvwmo"): 4,
    ("dr4_store_amo.lit", "tso"): 3,
}

VARIANTS = {
    # without acquire and release ordering, RVWMO lets the critical sections overlap
    "lock-plain": ("""
litmus lock-plain
init lock=0 count=0
core 0
    amoswap r1, lock, 1
    bne     r1, 0, leave
    ld      r2, count
    add     r2, r2, 1
    st      count, r2
    li      r3, 1
    st      lock, 0
leave:
core 1
    amoswap r1, lock, 1
    bne     r1, 0, leave
    ld      r2, count
    add     r2, r2, 1
    st      count, r2
    li      r3, 1
    st      lock, 0
leave:
exists count != 0:r3 + 1:r3
""", "forbidden", "allowed"),
    "sb-amo": ("""
litmus SB+amos
init x=0 y=0
core 0
    amoswap r2, x, 1
    ld      r1, y
core 1
    amoswap r2, y, 1
    ld      r1, x
exists 0:r1=0 /\\ 1:r1=0
""", "forbidden", "allowed"),
    "sb-amo-aqrl": ("""
litmus SB+amos.aqrl
init x=0 y=0
core 0
    amoswap.aqrl r2, x, 1
    ld      r1, y
core 1
    amoswap.aqrl r2, y, 1
    ld      r1, x
exists 0:r1=0 /\\ 1:r1=0
""", "forbidden", "forbidden"),
    "mp-release-acquire": ("""
litmus MP+rl+aq
init x=0 y=0
core 0
    st      x, 1
    amoswap.rl r3, y, 1
core 1
    amoor.aq r1, y, 0
    ld      r2, x
exists 1:r1=1 /\\ 1:r2=0
""", "forbidden", "forbidden"),
    "lb-addr": ("""
litmus LB+addrs
init x=0 y=0
core 0
    ld      r1, x
    st      y@r1, 1
core 1
    ld      r1, y
    st      x@r1, 1
exists 0:r1=1 /\\ 1:r1=1
""", "forbidden", "forbidden"),
    "lb-ctrl": ("""
litmus LB+ctrls
init x=0 y=0
core 0
    ld      r1, x
    bne     r1, 5, next
next:
    st      y, 1
core 1
    ld      r1, y
    bne     r1, 5, next
next:
    st      x, 1
exists 0:r1=1 /\\ 1:r1=1
""", "forbidden", "forbidden"),
    "mp-fence-addr": ("""
litmus MP+fence+addr
init x=0 y=0
core 0
    st      x, 1
    fence   w,w
    st      y, 1
core 1
    ld      r1, y
    ld      r2, x@r1
exists 1:r1=1 /\\ 1:r2=0
""", "forbidden", "forbidden"),
    "mp-fence-ctrl-load": ("""
litmus MP+fence+ctrl
init x=0 y=0
core 0
    st      x, 1
    fence   w,w
    st      y, 1
core 1
    ld      r1, y
    bne     r1, 5, next
next:
    ld      r2, x
exists 1:r1=1 /\\ 1:r2=0
""", "forbidden", "allowed"),
    "rsw": ("""
litmus MP+fence+rsw
init x=0 y=0 z=0
core 0
    st      x, 1
    fence   w,w
    st      y, 1
core 1
    ld      r1, y
    ld      r2, z@r1
    ld      r3, z
    ld      r4, x@r3
exists 1:r1=1 /\\ 1:r4=0
""", "forbidden", "allowed"),
    "pipeline-rfi": ("""
litmus MP+fence+data-rfi-addr
init x=0 y=0 z=0
core 0
    st      x, 1
    fence   w,w
    st      y, 1
core 1
    ld      r1, y
    st      z, r1
    ld      r2, z
    ld      r3, x@r2
exists 1:r1=1 /\\ 1:r2=1 /\\ 1:r3=0
""", "forbidden", "forbidden"),
    "pipeline-addr": ("""
litmus LB+fence+addr-po
init x=0 y=0 z=0
core 0
    ld      r1, x
    fence   r,w
    st      y, 1
core 1
    ld      r1, y
    ld      r2, z@r1
    st      x, 1
exists 0:r1=1 /\\ 1:r1=1
""", "forbidden", "forbidden"),
    "amo-rfi": ("""
litmus MP+fence+amo-rfi
init x=0 y=0 z=0
core 0
    st      x, 1
    fence   w,w
    st      y, 1
core 1
    ld      r1, y
    amoswap r5, z, r1
    ld      r2, z
    ld      r3, x@r2
exists 1:r1=1 /\\ 1:r2=1 /\\ 1:r3=0
""", "forbidden", "forbidden"),
    "forwarding": ("""
litmus SB+rfi
init x=0 y=0
core 0
    st      x, 1
    ld      r1, x
    ld      r2, y
core 1
    st      y, 1
    ld      r1, y
    ld      r2, x
exists 0:r1=1 /\\ 0:r2=0 /\\ 1:r1=1 /\\ 1:r2=0
""", "allowed", "allowed"),
    "sc-fails-alone": ("""
litmus SC-spurious
init x=0
core 0
    lr      r1, x
    sc      r2, x, 7
exists 0:r2=1 /\\ x=0
""", "allowed", "allowed"),
}


def random_program(seed):
    """A small random litmus test of loads, stores, fences and atomics."""
    chooser = random.Random(seed)
    locations = ["x", "y"][:chooser.randint(1, 2)]
    lines = ["litmus random-%d" % seed,
             "init " + " ".join("%s=0" % name for name in locations)]
    serial = 0
    for core in range(2 + (seed % 4 == 0)):
        lines.append("core %d" % core)
        loaded = []
        for _ in range(chooser.randint(2, 4)):
            serial += 1
            pick = chooser.random()
            location = chooser.choice(locations)
            if loaded and chooser.random() < 0.25:
                location += "@" + chooser.choice(loaded)
            suffix = chooser.choice(["", "", ".aq", ".rl", ".aqrl"])
            register = "r%d" % serial
            if pick < 0.30:
                lines.append("ld %s, %s" % (register, location))
                loaded.append(register)
            elif pick < 0.55:
                source = chooser.choice(loaded) if loaded and chooser.random() < 0.3 else serial
                lines.append("st %s, %s" % (location, source))
            elif pick < 0.65:
                lines.append("fence %s,%s" % (chooser.choice(["r", "w", "rw"]),
                                              chooser.choice(["r", "w", "rw"])))
            elif pick < 0.70:
                lines.append("fence.tso")
            elif pick < 0.85:
                lines.append("amo%s%s %s, %s, %d" % (chooser.choice(["swap", "add"]), suffix,
                                                     register, location, serial))
                loaded.append(register)
            else:
                address = location.split("@")[0]
                lines.append("lr%s %s, %s" % (suffix, register, address))
                lines.append("sc%s r%d, %s, %d" % (chooser.choice(["", ".rl"]), serial + 100,
                                                   address, serial))
                loaded.append(register)
    lines.append("exists true")
    return "\n".join(lines) + "\n"


def verdict(test, outcomes):
    return "allowed" if any(test.matches(outcome) for outcome in outcomes) else "forbidden"


class PublishedOutcomes(unittest.TestCase):
    def test_files_are_all_listed(self):
        found = sorted(name for name in os.listdir(CASES) if name.endswith(".lit"))
        self.assertEqual(found, sorted(PUBLISHED))

    def check_file(self, name):
        test = litmus.parse(os.path.join(CASES, name))
        for model, expected in zip(("tso", "rvwmo"), PUBLISHED[name]):
            outcomes = candidates.enumerate_outcomes(test, model)
            with self.subTest(model=model):
                self.assertEqual(verdict(test, outcomes), expected)
                if (name, model) in COUNTS:
                    self.assertEqual(len(outcomes), COUNTS[(name, model)])

    def test_plain_shapes(self):
        for name in ("sb.lit", "sb_fences.lit", "mp.lit", "mp_fences.lit",
                     "mp_fence_tso.lit", "iriw.lit", "iriw_fences.lit", "lb.lit",
                     "lb_data.lit", "2plus2w.lit", "corr.lit"):
            with self.subTest(name=name):
                self.check_file(name)

    def test_atomic_shapes(self):
        for name in ("dr4_store_amo.lit", "lrsc_increment.lit", "lock2.lit"):
            with self.subTest(name=name):
                self.check_file(name)

    def test_lock_four_cores(self):
        self.check_file("lock4.lit")

    def test_variants(self):
        for key, (text, tso, rvwmo) in VARIANTS.items():
            test = litmus.parse(key, text)
            for model, expected in (("tso", tso), ("rvwmo", rvwmo)):
                with self.subTest(variant=key, model=model):
                    outcomes = candidates.enumerate_outcomes(test, model)
                    self.assertEqual(verdict(test, outcomes), expected)


class EngineAgreement(unittest.TestCase):
    """Candidate executions and global-order search must give equal sets."""

    def test_files(self):
        for name in sorted(PUBLISHED):
            if name == "lock4.lit":
                continue
            test = litmus.parse(os.path.join(CASES, name))
            for model in ("tso", "rvwmo"):
                with self.subTest(name=name, model=model):
                    self.assertEqual(candidates.enumerate_outcomes(test, model),
                                     memorder.enumerate_outcomes(test, model))

    def test_variants(self):
        for key, (text, _, _) in VARIANTS.items():
            test = litmus.parse(key, text)
            for model in ("tso", "rvwmo"):
                with self.subTest(variant=key, model=model):
                    self.assertEqual(candidates.enumerate_outcomes(test, model),
                                     memorder.enumerate_outcomes(test, model))

    def test_random_programs(self):
        for seed in range(80):
            test = litmus.parse("random", random_program(seed))
            for model in ("tso", "rvwmo"):
                with self.subTest(seed=seed, model=model):
                    self.assertEqual(candidates.enumerate_outcomes(test, model),
                                     memorder.enumerate_outcomes(test, model))

    def test_tso_within_rvwmo(self):
        for name in sorted(PUBLISHED):
            if name == "lock4.lit":
                continue
            test = litmus.parse(os.path.join(CASES, name))
            with self.subTest(name=name):
                self.assertLessEqual(memorder.enumerate_outcomes(test, "tso"),
                                     memorder.enumerate_outcomes(test, "rvwmo"))


class Parser(unittest.TestCase):
    GOOD_HEAD = "litmus T\ninit x=0\ncore 0\n"

    def rejects(self, text):
        with self.assertRaises(litmus.LitmusError):
            litmus.parse("inline", text)

    def test_rejects(self):
        self.rejects("init x=0\ncore 0\n st x, 1\nexists x=1\n")
        self.rejects(self.GOOD_HEAD + " frob x, 1\nexists x=1\n")
        self.rejects(self.GOOD_HEAD + " st z, 1\nexists x=1\n")
        self.rejects(self.GOOD_HEAD + " st x, 1\n")
        self.rejects(self.GOOD_HEAD + " st x, 1\nexists 0:r9=1\n")
        self.rejects(self.GOOD_HEAD + "top:\n st x, 1\n j top\nexists x=1\n")
        self.rejects(self.GOOD_HEAD + " amofoo r1, x, 1\nexists x=1\n")
        self.rejects(self.GOOD_HEAD + " fence rq,w\nexists x=1\n")
        self.rejects(self.GOOD_HEAD + " st x, 1\nexists x=1 /\\\n")
        self.rejects("litmus T\ninit x=0\ncore 1\n st x, 1\nexists x=1\n")

    def test_keys_and_condition(self):
        test = litmus.parse("inline", self.GOOD_HEAD
                            + " ld r2, x\n li r1, 3\nexists 0:r1 + 0:r2 = 3 /\\ ~(x != 0)\n")
        self.assertEqual(test.keys, ["0:r1", "0:r2", "x"])
        self.assertTrue(test.matches((3, 0, 0)))
        self.assertFalse(test.matches((3, 1, 0)))


if __name__ == "__main__":
    unittest.main()
