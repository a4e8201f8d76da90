# ------------------------------------------------------------------------------
# execution.py
# Memory events and candidate executions
# ------------------------------------------------------------------------------

INIT = -1

READ_KINDS = frozenset(("ld", "amo", "lr"))
WRITE_KINDS = frozenset(("st", "amo", "sc"))
ATOMIC_KINDS = frozenset(("amo", "lr", "sc", "scfail"))
AMO_OPS = ("swap", "add", "and", "or", "xor", "max", "min", "maxu", "minu")


def amo_result(op, old, operand, bits):
    mask = (1 << bits) - 1
    old &= mask
    operand &= mask
    if op == "swap":
        return operand
    if op == "add":
        return (old + operand) & mask
    if op == "and":
        return old & operand
    if op == "or":
        return old | operand
    if op == "xor":
        return old ^ operand
    if op in ("maxu", "minu"):
        pick = max if op == "maxu" else min
        return pick(old, operand)
    if op in ("max", "min"):
        sign = 1 << (bits - 1)
        signed_old = old - (1 << bits) if old & sign else old
        signed_operand = operand - (1 << bits) if operand & sign else operand
        pick = max if op == "max" else min
        return pick(signed_old, signed_operand) & mask
    raise ValueError("unknown AMO operation " + op)


class Event:
    __slots__ = ("ident", "core", "po", "kind", "cells", "aq", "rl", "pred",
                 "succ", "amo", "addr_dep", "data_dep", "ctrl_dep", "pair",
                 "text")

    def __init__(self, ident, core, po, kind, text):
        self.ident = ident
        self.core = core
        self.po = po
        self.kind = kind
        self.cells = ()
        self.aq = False
        self.rl = False
        self.pred = ""
        self.succ = ""
        self.amo = None
        self.addr_dep = ()
        self.data_dep = ()
        self.ctrl_dep = ()
        self.pair = None
        self.text = text

    @property
    def reads(self):
        return self.kind in READ_KINDS

    @property
    def writes(self):
        return self.kind in WRITE_KINDS

    @property
    def atomic(self):
        return self.kind in ATOMIC_KINDS

    @property
    def rcsc(self):
        return self.kind in ("amo", "lr", "sc") and (self.aq or self.rl)

    def __repr__(self):
        return "Event(%d, core %d, %s)" % (self.ident, self.core, self.text)


class Execution:
    """Events with a reads-from map and a per-cell write order.

    rf maps (read event, cell) to the store it reads, or INIT. co maps a cell
    to its stores in write order. A cell is the unit of memory that every
    access touching it covers whole.
    """

    def __init__(self, events, rf, co):
        self.events = events
        self.rf = rf
        self.co = co
        self.by_core = {}
        for event in events:
            self.by_core.setdefault(event.core, []).append(event.ident)
        for idents in self.by_core.values():
            idents.sort(key=lambda ident: events[ident].po)
        self.static_graphs = {}
        self.position = {}
        for cell, order in co.items():
            self.position[cell] = {store: index for index, store in enumerate(order)}

    def update_order(self, cell):
        order = self.co[cell]
        self.position[cell] = {store: index for index, store in enumerate(order)}
