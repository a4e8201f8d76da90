# ------------------------------------------------------------------------------
# tso_machine.py
# Store-buffer TSO machine that writes run traces
# ------------------------------------------------------------------------------

import random
from collections import deque

from execution import amo_result

LINE_BYTES = 64


class Machine:
    """Operational x86-TSO: one FIFO store buffer per core over one memory.

    Loads forward from the youngest own buffered store that covers each byte.
    AMO, LR, SC and FENCE W,R wait for an empty buffer. The home log records a
    line's data whenever a core other than its last writer writes it, and
    every written line once more at the end.
    """

    def __init__(self, programs, seed):
        self.programs = programs
        self.random = random.Random(seed)
        self.memory = {}
        self.buffers = [deque() for _ in programs]
        self.pc = [0] * len(programs)
        self.reservation = [None] * len(programs)
        self.version = {}
        self.writer = {}
        self.records = []

    # --------------------------------------------------------------------------
    # Memory
    # --------------------------------------------------------------------------

    def _read_memory(self, addr, size):
        return sum(self.memory.get(addr + byte, 0) << (8 * byte) for byte in range(size))

    def _read(self, core, addr, size):
        value = 0
        for byte in range(size):
            current = self.memory.get(addr + byte, 0)
            for store_addr, store_size, store_value in reversed(self.buffers[core]):
                if store_addr <= addr + byte < store_addr + store_size:
                    current = (store_value >> (8 * (addr + byte - store_addr))) & 0xFF
                    break
            value |= current << (8 * byte)
        return value

    def _write(self, core, addr, size, value):
        line = addr - addr % LINE_BYTES
        if self.writer.get(line, core) != core:
            self._log(line)
        self.writer[line] = core
        self.version[line] = self.version.get(line, 0) + 1
        for byte in range(size):
            self.memory[addr + byte] = (value >> (8 * byte)) & 0xFF

    def _log(self, line):
        data = self._read_memory(line, LINE_BYTES)
        self.records.append("line addr=0x%x data=0x%x" % (line, data))

    # --------------------------------------------------------------------------
    # Steps
    # --------------------------------------------------------------------------

    def _enabled(self):
        actions = []
        for core, program in enumerate(self.programs):
            if self.buffers[core]:
                actions.append(("drain", core))
            if self.pc[core] < len(program):
                op = program[self.pc[core]]
                waits = op["kind"] in ("amo", "lr", "sc") or (
                    op["kind"] == "fence" and "w" in op["pred"] and "r" in op["succ"])
                if not (waits and self.buffers[core]):
                    actions.append(("issue", core))
        return actions

    def run(self):
        while True:
            actions = self._enabled()
            if not actions:
                break
            action, core = self.random.choice(actions)
            if action == "drain":
                addr, size, value = self.buffers[core].popleft()
                self._write(core, addr, size, value)
            else:
                self._issue(core)
        for line in sorted(self.writer):
            self._log(line)
        return self.records

    def _issue(self, core):
        op = self.programs[core][self.pc[core]]
        po = self.pc[core]
        self.pc[core] += 1
        kind = op["kind"]
        head = "core=%d po=%d" % (core, po)
        if kind == "fence":
            self.records.append("fence %s pred=%s succ=%s" % (head, op["pred"], op["succ"]))
            return
        if kind == "fence.tso":
            self.records.append("fence.tso " + head)
            return
        addr, size = op["addr"], op["size"]
        where = "%s addr=0x%x size=%d" % (head, addr, size)
        line = addr - addr % LINE_BYTES
        if kind == "ld":
            value = self._read(core, addr, size)
            self.records.append("ld %s rdata=0x%x" % (where, value))
        elif kind == "st":
            self.buffers[core].append((addr, size, op["value"]))
            self.records.append("st %s wdata=0x%x" % (where, op["value"]))
        elif kind == "amo":
            old = self._read_memory(addr, size)
            self._write(core, addr, size, amo_result(op["op"], old, op["value"], 8 * size))
            self.records.append("amo %s op=%s rdata=0x%x wdata=0x%x" % (
                where, op["op"], old, op["value"]))
        elif kind == "lr":
            value = self._read_memory(addr, size)
            self.reservation[core] = (line, self.version.get(line, 0))
            self.records.append("lr %s rdata=0x%x" % (where, value))
        elif kind == "sc":
            valid = self.reservation[core] == (line, self.version.get(line, 0))
            success = valid and self.random.random() < 0.8
            self.reservation[core] = None
            if success:
                self._write(core, addr, size, op["value"])
            self.records.append("sc %s wdata=0x%x ok=%d" % (where, op["value"], success))


# ------------------------------------------------------------------------------
# Random programs with values unique per cell
# ------------------------------------------------------------------------------

def random_programs(seed, cores, length, lines=8, base=0x10000):
    """Dword cells take every kind of access, word cells plain loads and
    stores, and counter cells only AMO adds, so that every written value is
    unique in its cell."""
    chooser = random.Random(seed)
    dwords = [base + line * LINE_BYTES + 8 * slot for line in range(lines) for slot in (0, 1)]
    words = [base + line * LINE_BYTES + 16 + 4 * slot for line in range(lines) for slot in (0, 1)]
    counters = [base + line * LINE_BYTES + 24 for line in range(0, lines, 2)]
    serial = [0]

    def unique():
        serial[0] += 1
        return serial[0]

    programs = []
    for _ in range(cores):
        program = []
        while len(program) < length:
            pick = chooser.random()
            if pick < 0.30:
                program.append({"kind": "ld", "addr": chooser.choice(dwords), "size": 8})
            elif pick < 0.55:
                program.append({"kind": "st", "addr": chooser.choice(dwords), "size": 8,
                                "value": unique()})
            elif pick < 0.62:
                program.append({"kind": "ld", "addr": chooser.choice(words), "size": 4})
            elif pick < 0.69:
                program.append({"kind": "st", "addr": chooser.choice(words), "size": 4,
                                "value": unique()})
            elif pick < 0.72:
                addr = chooser.choice(words)
                program.append({"kind": "ld", "addr": addr - addr % 8, "size": 8})
            elif pick < 0.76:
                program.append({"kind": "amo", "addr": chooser.choice(dwords), "size": 8,
                                "op": "swap", "value": unique()})
            elif pick < 0.80:
                program.append({"kind": "amo", "addr": chooser.choice(counters), "size": 8,
                                "op": "add", "value": chooser.randint(1, 5)})
            elif pick < 0.83:
                program.append({"kind": "ld", "addr": chooser.choice(counters), "size": 8})
            elif pick < 0.88:
                addr = chooser.choice(dwords)
                program.append({"kind": "lr", "addr": addr, "size": 8})
                program.append({"kind": "sc", "addr": addr, "size": 8, "value": unique()})
            elif pick < 0.92:
                pred, succ = chooser.choice((("rw", "rw"), ("w", "r"), ("w", "w"), ("r", "rw")))
                program.append({"kind": "fence", "pred": pred, "succ": succ})
            elif pick < 0.94:
                program.append({"kind": "fence.tso"})
            else:
                program.append({"kind": "st", "addr": chooser.choice(dwords), "size": 8,
                                "value": unique()})
        programs.append(program[:length])
    return programs


def random_trace(seed, cores, length, lines=8):
    return "\n".join(Machine(random_programs(seed, cores, length, lines), seed).run()) + "\n"
