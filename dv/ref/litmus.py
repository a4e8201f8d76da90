# ------------------------------------------------------------------------------
# litmus.py
# Litmus test parser, program paths and interpreter
# ------------------------------------------------------------------------------

import itertools
import re

from execution import INIT, AMO_OPS, Event, amo_result

MASK = (1 << 64) - 1
ALU_OPS = ("add", "sub", "xor", "and", "or")
SUFFIXES = {"": (False, False), ".aq": (True, False), ".rl": (False, True),
            ".aqrl": (True, True)}

REGISTER = re.compile(r"r\d+$")
NAME = re.compile(r"[A-Za-z_]\w*$")
TEST_NAME = re.compile(r"[\w.+-]+$")
LABELLED = re.compile(r"([A-Za-z_]\w*)\s*:(.*)$")
ATOMIC = re.compile(r"(amo(\w+?)|lr|sc)(\.aq|\.rl|\.aqrl)?$")
CONDITION_TOKEN = re.compile(
    r"\s*(\\/|/\\|!=|\d+:r\d+|0[xX][0-9a-fA-F]+|-?\d+|[A-Za-z_]\w*|[~()=+])")


class LitmusError(Exception):
    def __init__(self, path, line, message):
        super().__init__("%s:%d: %s" % (path, line, message))


class Instruction:
    __slots__ = ("op", "line", "text", "rd", "loc", "addr_reg", "src", "a",
                 "b", "amo", "aq", "rl", "pred", "succ", "target", "label")

    def __init__(self, op, line, text):
        self.op = op
        self.line = line
        self.text = text
        self.rd = None
        self.loc = None
        self.addr_reg = None
        self.src = None
        self.a = None
        self.b = None
        self.amo = None
        self.aq = False
        self.rl = False
        self.pred = ""
        self.succ = ""
        self.target = None
        self.label = None


# ------------------------------------------------------------------------------
# Parser
# ------------------------------------------------------------------------------

class _Parser:
    def __init__(self, path, text):
        self.path = path
        self.text = text
        self.test = LitmusTest()
        self.test.path = path

    def fail(self, line, message):
        raise LitmusError(self.path, line, message)

    def parse(self):
        test = self.test
        labels = None
        for number, raw in enumerate(self.text.splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            word, rest = _split(line)
            if test.name is None:
                if word != "litmus" or not TEST_NAME.match(rest):
                    self.fail(number, "expected 'litmus NAME' first")
                test.name = rest
                continue
            if test.quantifier is not None:
                self.fail(number, "nothing may follow the condition")
            if word == "init":
                if test.cores:
                    self.fail(number, "init must come before the first core")
                self._init(number, rest)
            elif word == "core":
                if labels is not None:
                    self._resolve(labels)
                if rest != str(len(test.cores)):
                    self.fail(number, "cores must be numbered 0, 1, ... in order")
                test.cores.append([])
                labels = {}
            elif word in ("exists", "~exists", "forall"):
                if labels is not None:
                    self._resolve(labels)
                    labels = None
                test.quantifier = word
                test.condition_text = rest
                test.condition = self._condition(number, rest)
            else:
                if labels is None:
                    self.fail(number, "instruction outside a core")
                self._instruction(number, line, labels)
        if test.name is None:
            self.fail(1, "empty litmus file")
        if not test.cores:
            self.fail(1, "no core")
        if test.quantifier is None:
            self.fail(len(self.text.splitlines()), "missing condition")
        test.finish()
        self._check_condition(test.condition)
        return test

    def _init(self, number, rest):
        for item in rest.split():
            name, equals, value = item.partition("=")
            if not equals or not NAME.match(name) or REGISTER.match(name):
                self.fail(number, "bad initial value '%s'" % item)
            if name in self.test.init:
                self.fail(number, "location '%s' given twice" % name)
            self.test.init[name] = self._number(number, value) & MASK
            self.test.locations.append(name)

    def _number(self, number, text):
        try:
            return int(text, 0)
        except ValueError:
            self.fail(number, "bad number '%s'" % text)

    def _register(self, number, text):
        if not REGISTER.match(text):
            self.fail(number, "expected a register, found '%s'" % text)
        return text

    def _operand(self, number, text):
        if REGISTER.match(text):
            return text
        return self._number(number, text) & MASK

    def _location(self, number, text, instruction):
        name, at, register = text.partition("@")
        if name not in self.test.init:
            self.fail(number, "location '%s' is not in init" % name)
        instruction.loc = name
        if at:
            instruction.addr_reg = self._register(number, register)

    def _instruction(self, number, line, labels):
        core = self.test.cores[-1]
        match = LABELLED.match(line)
        if match:
            label = match.group(1)
            line = match.group(2).strip()
            if label in labels:
                self.fail(number, "label '%s' defined twice" % label)
            labels[label] = len(core)
            if not line:
                return
        word, rest = _split(line)
        operands = [item.strip() for item in rest.split(",")] if rest else []
        instruction = Instruction(word, number, line)
        atomic = ATOMIC.match(word)

        def expect(count):
            if len(operands) != count:
                self.fail(number, "'%s' takes %d operands" % (word, count))

        if word == "ld":
            expect(2)
            instruction.rd = self._register(number, operands[0])
            self._location(number, operands[1], instruction)
        elif word == "st":
            expect(2)
            self._location(number, operands[0], instruction)
            instruction.src = self._operand(number, operands[1])
        elif word == "fence":
            if not operands:
                operands = ["rw", "rw"]
            expect(2)
            for text in operands:
                if not text or set(text) - set("iorw"):
                    self.fail(number, "bad fence set '%s'" % text)
            instruction.pred = "".join(k for k in "rw" if k in operands[0])
            instruction.succ = "".join(k for k in "rw" if k in operands[1])
        elif word == "fence.tso":
            expect(0)
        elif atomic:
            base = atomic.group(1)
            instruction.aq, instruction.rl = SUFFIXES[atomic.group(3) or ""]
            if base.startswith("amo"):
                if atomic.group(2) not in AMO_OPS:
                    self.fail(number, "unknown AMO '%s'" % word)
                instruction.op = "amo"
                instruction.amo = atomic.group(2)
                expect(3)
            else:
                instruction.op = base
                expect(2 if base == "lr" else 3)
            instruction.rd = self._register(number, operands[0])
            self._location(number, operands[1], instruction)
            if base != "lr":
                instruction.src = self._operand(number, operands[2])
        elif word == "li":
            expect(2)
            instruction.rd = self._register(number, operands[0])
            instruction.a = self._number(number, operands[1]) & MASK
        elif word == "mv":
            expect(2)
            instruction.rd = self._register(number, operands[0])
            instruction.a = self._register(number, operands[1])
        elif word in ALU_OPS:
            expect(3)
            instruction.rd = self._register(number, operands[0])
            instruction.a = self._operand(number, operands[1])
            instruction.b = self._operand(number, operands[2])
        elif word in ("beq", "bne"):
            expect(3)
            instruction.a = self._operand(number, operands[0])
            instruction.b = self._operand(number, operands[1])
            instruction.label = operands[2]
        elif word == "j":
            expect(1)
            instruction.label = operands[0]
        else:
            self.fail(number, "unknown instruction '%s'" % word)
        core.append(instruction)

    def _resolve(self, labels):
        core = self.test.cores[-1]
        for index, instruction in enumerate(core):
            if instruction.label is None:
                continue
            if instruction.label not in labels:
                self.fail(instruction.line, "unknown label '%s'" % instruction.label)
            instruction.target = labels[instruction.label]
            if instruction.target <= index:
                self.fail(instruction.line, "branches must go forward; unroll loops")

    def _condition(self, number, text):
        tokens = []
        position = 0
        text = text.rstrip()
        while position < len(text):
            match = CONDITION_TOKEN.match(text, position)
            if not match:
                self.fail(number, "bad condition near '%s'" % text[position:])
            tokens.append(match.group(1))
            position = match.end()
        self._tokens = tokens
        self._at = 0
        self._line = number
        tree = self._disjunction()
        if self._at != len(tokens):
            self.fail(number, "unexpected '%s' in condition" % tokens[self._at])
        return tree

    def _peek(self):
        return self._tokens[self._at] if self._at < len(self._tokens) else None

    def _take(self, expected=None):
        token = self._peek()
        if token is None or (expected is not None and token != expected):
            self.fail(self._line, "condition ends early or lacks '%s'" % expected)
        self._at += 1
        return token

    def _disjunction(self):
        tree = self._conjunction()
        while self._peek() == "\\/":
            self._take()
            tree = ("or", tree, self._conjunction())
        return tree

    def _conjunction(self):
        tree = self._unary()
        while self._peek() == "/\\":
            self._take()
            tree = ("and", tree, self._unary())
        return tree

    def _unary(self):
        token = self._peek()
        if token == "~":
            self._take()
            return ("not", self._unary())
        if token == "(":
            self._take()
            tree = self._disjunction()
            self._take(")")
            return tree
        if token == "true":
            self._take()
            return ("true",)
        left = self._sum()
        relation = self._take()
        if relation not in ("=", "!="):
            self.fail(self._line, "expected '=' or '!=' in condition")
        return ("cmp", relation, left, self._sum())

    def _sum(self):
        terms = [self._term()]
        while self._peek() == "+":
            self._take()
            terms.append(self._term())
        return terms

    def _term(self):
        token = self._take()
        if ":" in token:
            return ("key", token)
        if NAME.match(token):
            if token not in self.test.init:
                self.fail(self._line, "unknown location '%s' in condition" % token)
            return ("key", token)
        try:
            return ("int", int(token, 0) & MASK)
        except ValueError:
            self.fail(self._line, "bad term '%s' in condition" % token)

    def _check_condition(self, tree):
        if tree[0] in ("or", "and"):
            self._check_condition(tree[1])
            self._check_condition(tree[2])
        elif tree[0] == "not":
            self._check_condition(tree[1])
        elif tree[0] == "cmp":
            for term in tree[2] + tree[3]:
                if term[0] == "key" and term[1] not in self.test.keys:
                    self.fail(self._line, "'%s' is never written" % term[1])


def _split(line):
    parts = line.split(None, 1)
    return parts[0], parts[1].strip() if len(parts) > 1 else ""


def parse(path, text=None):
    if text is None:
        with open(path) as handle:
            text = handle.read()
    return _Parser(path, text).parse()


# ------------------------------------------------------------------------------
# Test, paths and scenarios
# ------------------------------------------------------------------------------

class LitmusTest:
    def __init__(self):
        self.path = None
        self.name = None
        self.init = {}
        self.locations = []
        self.cores = []
        self.quantifier = None
        self.condition = None
        self.condition_text = ""
        self.keys = []

    def finish(self):
        for core, program in enumerate(self.cores):
            registers = {instruction.rd for instruction in program if instruction.rd is not None}
            for register in sorted(registers, key=lambda name: int(name[1:])):
                self.keys.append("%d:%s" % (core, register))
        self.keys.extend(self.locations)

    def paths(self, core):
        program = self.cores[core]
        found = []

        def walk(pc, choices):
            while pc < len(program):
                instruction = program[pc]
                if instruction.op == "j":
                    choices = choices + [(pc, None)]
                    pc = instruction.target
                elif instruction.op in ("beq", "bne"):
                    walk(instruction.target, choices + [(pc, True)])
                    choices = choices + [(pc, False)]
                    pc += 1
                elif instruction.op == "sc":
                    walk(pc + 1, choices + [(pc, True)])
                    choices = choices + [(pc, False)]
                    pc += 1
                else:
                    choices = choices + [(pc, None)]
                    pc += 1
            found.append(tuple(choices))

        walk(0, [])
        return found

    def scenarios(self):
        per_core = [self.paths(core) for core in range(len(self.cores))]
        for combination in itertools.product(*per_core):
            scenario = Scenario(self, combination)
            if scenario.feasible:
                yield scenario

    def evaluate(self, tree, state):
        kind = tree[0]
        if kind == "or":
            return self.evaluate(tree[1], state) or self.evaluate(tree[2], state)
        if kind == "and":
            return self.evaluate(tree[1], state) and self.evaluate(tree[2], state)
        if kind == "not":
            return not self.evaluate(tree[1], state)
        if kind == "true":
            return True
        left = sum(_term(term, state) for term in tree[2]) & MASK
        right = sum(_term(term, state) for term in tree[3]) & MASK
        return (left == right) == (tree[1] == "=")

    def matches(self, outcome):
        return self.evaluate(self.condition, dict(zip(self.keys, outcome)))

    def format(self, outcome):
        return " ".join("%s=%d" % item for item in zip(self.keys, outcome))


def _term(term, state):
    return term[1] if term[0] == "int" else state[term[1]]


class Scenario:
    """One path through every core's program, with its memory events."""

    def __init__(self, test, paths):
        self.test = test
        self.events = []
        self.steps = []
        self.feasible = True
        self.branch_sources = set()
        for core, path in enumerate(paths):
            self.steps.append(self._build(core, path))
        self.cells = []
        for event in self.events:
            for cell in event.cells:
                if cell not in self.cells:
                    self.cells.append(cell)

    def _build(self, core, path):
        program = self.test.cores[core]
        taint = {}
        control = set()
        reservation = None
        steps = []
        po = 0
        for pc, choice in path:
            instruction = program[pc]
            op = instruction.op
            ident = None
            if op in ("ld", "st", "amo", "lr", "sc", "fence", "fence.tso"):
                kind = op
                if op == "sc" and not choice:
                    kind = "scfail"
                ident = len(self.events)
                event = Event(ident, core, po, kind, "P%d: %s" % (core, instruction.text))
                po += 1
                self.events.append(event)
                if kind in ("ld", "st", "amo", "lr", "sc"):
                    event.cells = (instruction.loc,)
                    event.aq = instruction.aq
                    event.rl = instruction.rl
                    event.amo = instruction.amo
                    if instruction.addr_reg is not None:
                        event.addr_dep = tuple(sorted(taint.get(instruction.addr_reg, ())))
                    if isinstance(instruction.src, str):
                        event.data_dep = tuple(sorted(taint.get(instruction.src, ())))
                    event.ctrl_dep = tuple(sorted(control))
                event.pred = instruction.pred
                event.succ = instruction.succ
                if kind == "lr":
                    reservation = ident
                elif op == "sc":
                    if choice:
                        if reservation is None or self.events[reservation].cells != event.cells:
                            self.feasible = False
                        event.pair = reservation
                    reservation = None
            if op in ("ld", "amo", "lr"):
                taint[instruction.rd] = {ident}
            elif op == "sc":
                taint[instruction.rd] = {ident} if choice else set()
            elif op == "li":
                taint[instruction.rd] = set()
            elif op == "mv":
                taint[instruction.rd] = set(taint.get(instruction.a, ()))
            elif op in ALU_OPS:
                taint[instruction.rd] = _taint(taint, instruction.a) | _taint(taint, instruction.b)
            elif op in ("beq", "bne"):
                control |= _taint(taint, instruction.a) | _taint(taint, instruction.b)
                self.branch_sources |= control
            steps.append((instruction, choice, ident))
        return steps

    # --------------------------------------------------------------------------
    # Interpreter
    # --------------------------------------------------------------------------

    def evaluate(self, source_of):
        """Values of every load and store given the reads-from choices.

        Returns None when a branch goes against the path, otherwise the store
        values, the load values and each core's registers. A value that is
        still unknown is missing from the maps.
        """
        stores = {}
        loads = {}
        while True:
            before = len(stores)
            registers = []
            for core in range(len(self.steps)):
                result = self._run(core, source_of, stores, loads)
                if result is None:
                    return None
                registers.append(result)
            if len(stores) == before:
                return stores, loads, registers

    def _load(self, ident, source_of, stores, loads):
        source = source_of.get(ident)
        if source is None:
            return None
        if source == INIT:
            value = self.test.init[self.events[ident].cells[0]]
        else:
            value = stores.get(source)
        if value is not None:
            loads[ident] = value
        return value

    def _run(self, core, source_of, stores, loads):
        registers = {}

        def read(operand):
            if isinstance(operand, int):
                return operand
            return registers.get(operand, 0)

        for instruction, choice, ident in self.steps[core]:
            op = instruction.op
            if op in ("ld", "lr"):
                registers[instruction.rd] = self._load(ident, source_of, stores, loads)
            elif op == "st":
                value = read(instruction.src)
                if value is not None:
                    stores[ident] = value
            elif op == "amo":
                old = self._load(ident, source_of, stores, loads)
                operand = read(instruction.src)
                registers[instruction.rd] = old
                if old is not None and operand is not None:
                    stores[ident] = amo_result(instruction.amo, old, operand, 64)
            elif op == "sc":
                registers[instruction.rd] = 0 if choice else 1
                value = read(instruction.src)
                if choice and value is not None:
                    stores[ident] = value
            elif op == "li":
                registers[instruction.rd] = instruction.a
            elif op == "mv":
                registers[instruction.rd] = read(instruction.a)
            elif op in ALU_OPS:
                registers[instruction.rd] = _alu(op, read(instruction.a), read(instruction.b))
            elif op in ("beq", "bne"):
                left = read(instruction.a)
                right = read(instruction.b)
                if left is not None and right is not None:
                    taken = (left == right) == (op == "beq")
                    if taken != choice:
                        return None
        return registers

    def outcome(self, stores, registers, last_store):
        values = []
        for key in self.test.keys:
            if ":" in key:
                core, register = key.split(":")
                values.append(registers[int(core)].get(register, 0))
            else:
                store = last_store.get(key, INIT)
                values.append(self.test.init[key] if store == INIT else stores[store])
        if any(value is None for value in values):
            return None
        return tuple(values)


def _taint(taint, operand):
    if isinstance(operand, str):
        return set(taint.get(operand, ()))
    return set()


def _alu(op, left, right):
    if left is None or right is None:
        return None
    if op == "add":
        return (left + right) & MASK
    if op == "sub":
        return (left - right) & MASK
    if op == "xor":
        return left ^ right
    if op == "and":
        return left & right
    return left | right
