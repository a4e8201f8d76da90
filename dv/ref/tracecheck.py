# ------------------------------------------------------------------------------
# tracecheck.py
# Run trace parser and legal global order check
# ------------------------------------------------------------------------------

import axioms
from execution import INIT, AMO_OPS, Event, Execution, amo_result

LINE_BYTES = 64
DWORD_BYTES = 8
SEARCH_EVENT_LIMIT = 400
SEARCH_WORK = 4000000

ACCESS = ("core", "po", "addr", "size")
DEPENDENCIES = ("addr_dep", "data_dep", "ctrl_dep")
RECORDS = {
    "ld": (ACCESS + ("rdata",), DEPENDENCIES + ("io",)),
    "st": (ACCESS + ("wdata",), DEPENDENCIES + ("io",)),
    "amo": (ACCESS + ("op", "rdata", "wdata"), DEPENDENCIES + ("aq", "rl")),
    "lr": (ACCESS + ("rdata",), DEPENDENCIES + ("aq", "rl")),
    "sc": (ACCESS + ("wdata", "ok"), DEPENDENCIES + ("aq", "rl")),
    "fence": (("core", "po", "pred", "succ"), ()),
    "fence.tso": (("core", "po"), ()),
    "init": (("addr", "size", "value"), ()),
    "line": (("addr", "data"), ("core",)),
}
TEXT_FIELDS = ("op", "pred", "succ")


class TraceError(Exception):
    pass


class _Found(Exception):
    def __init__(self, violation):
        super().__init__(violation.message)
        self.violation = violation


class _Legal(Exception):
    pass


class Access:
    __slots__ = ("addr", "size", "rdata", "wdata", "written", "offset", "mask")

    def __init__(self):
        self.addr = self.size = self.offset = self.mask = None
        self.rdata = self.wdata = self.written = None


# ------------------------------------------------------------------------------
# Parser
# ------------------------------------------------------------------------------

class Trace:
    def __init__(self):
        self.events = []
        self.accesses = []
        self.init = {}
        self.lines = {}
        self.skipped = 0


def parse(path, text=None):
    if text is None:
        with open(path) as handle:
            text = handle.read()
    trace = Trace()
    last_po = {}
    by_po = {}
    for number, raw in enumerate(text.splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        try:
            _record(trace, number, line, last_po, by_po)
        except TraceError as error:
            raise TraceError("%s:%d: %s" % (path, number, error)) from None
    return trace


def _fields(kind, tokens):
    if kind not in RECORDS:
        raise TraceError("unknown record '%s'" % kind)
    required, optional = RECORDS[kind]
    fields = {}
    for token in tokens:
        key, equals, value = token.partition("=")
        if not equals or not value:
            raise TraceError("expected key=value, found '%s'" % token)
        if key not in required and key not in optional:
            raise TraceError("'%s' takes no field '%s'" % (kind, key))
        if key in fields:
            raise TraceError("field '%s' given twice" % key)
        if key in TEXT_FIELDS:
            fields[key] = value
        elif key in DEPENDENCIES:
            try:
                fields[key] = [int(item, 0) for item in value.split(",")]
            except ValueError:
                raise TraceError("bad list '%s'" % value) from None
        else:
            try:
                fields[key] = int(value, 0)
            except ValueError:
                raise TraceError("bad number '%s'" % value) from None
    missing = [key for key in required if key not in fields]
    if missing:
        raise TraceError("'%s' lacks %s" % (kind, ", ".join(missing)))
    return fields


def _flag(fields, key):
    value = fields.get(key, 0)
    if value not in (0, 1):
        raise TraceError("'%s' must be 0 or 1" % key)
    return bool(value)


def _footprint(fields, atomic):
    addr = fields["addr"]
    size = fields["size"]
    if size not in (1, 2, 4, 8) or addr < 0:
        raise TraceError("bad size or address")
    if atomic and (size not in (4, 8) or addr % size):
        raise TraceError("atomics must be aligned words or doublewords")
    if addr % DWORD_BYTES + size > DWORD_BYTES:
        raise TraceError("access crosses a doubleword boundary")
    return addr, size


def _value(fields, key, size):
    value = fields[key]
    if value < 0 or value >> (8 * size):
        raise TraceError("'%s' does not fit in %d bytes" % (key, size))
    return value


def _record(trace, number, line, last_po, by_po):
    tokens = line.split()
    kind = tokens[0]
    fields = _fields(kind, tokens[1:])

    if kind == "init":
        addr, size = _footprint(fields, False)
        value = _value(fields, "value", size)
        for offset in range(size):
            if addr + offset in trace.init:
                raise TraceError("byte 0x%x initialised twice" % (addr + offset))
            trace.init[addr + offset] = (value >> (8 * offset)) & 0xFF
        return
    if kind == "line":
        addr = fields["addr"]
        if addr < 0 or addr % LINE_BYTES:
            raise TraceError("line address must be 64-byte aligned")
        data = fields["data"]
        if data < 0 or data >> (8 * LINE_BYTES):
            raise TraceError("line data exceeds 64 bytes")
        trace.lines.setdefault(addr, []).append((number, data))
        return

    core = fields["core"]
    po = fields["po"]
    if core < 0 or po < 0:
        raise TraceError("core and po must not be negative")
    if core in last_po and po <= last_po[core]:
        raise TraceError("po of core %d does not increase" % core)
    last_po[core] = po
    if kind in ("ld", "st") and _flag(fields, "io"):
        _footprint(fields, False)
        _value(fields, "rdata" if kind == "ld" else "wdata", fields["size"])
        trace.skipped += 1
        return

    atomic = kind in ("amo", "lr", "sc")
    if kind == "sc" and not _flag(fields, "ok"):
        kind = "scfail"
    ident = len(trace.events)
    event = Event(ident, core, po, kind, "line %d: %s" % (number, line))
    access = Access()
    if kind in ("fence", "fence.tso"):
        if kind == "fence":
            for key in ("pred", "succ"):
                if not fields[key] or set(fields[key]) - set("iorw"):
                    raise TraceError("bad fence set '%s'" % fields[key])
            event.pred = "".join(k for k in "rw" if k in fields["pred"])
            event.succ = "".join(k for k in "rw" if k in fields["succ"])
    else:
        access.addr, access.size = _footprint(fields, atomic)
        access.offset = access.addr % DWORD_BYTES
        access.mask = ((1 << access.size) - 1) << access.offset
        event.aq = _flag(fields, "aq")
        event.rl = _flag(fields, "rl")
        if kind in ("ld", "amo", "lr"):
            access.rdata = _value(fields, "rdata", access.size)
        if kind in ("st", "amo", "sc", "scfail"):
            access.wdata = _value(fields, "wdata", access.size)
        if kind == "amo":
            if fields["op"] not in AMO_OPS:
                raise TraceError("unknown AMO op '%s'" % fields["op"])
            event.amo = fields["op"]
            access.written = amo_result(event.amo, access.rdata, access.wdata,
                                        8 * access.size)
        elif kind in ("st", "sc"):
            access.written = access.wdata
        for key in DEPENDENCIES:
            sources = []
            for source_po in fields.get(key, ()):
                source = by_po.get((core, source_po))
                if source is None or not trace.events[source].reads or source_po >= po:
                    raise TraceError("%s names po %d, which is no earlier read of core %d"
                                     % (key, source_po, core))
                sources.append(source)
            setattr(event, key, tuple(sources))
        if kind == "scfail":
            event.aq = event.rl = False
    by_po[(core, po)] = ident
    trace.events.append(event)
    trace.accesses.append(access)


# ------------------------------------------------------------------------------
# Checker
# ------------------------------------------------------------------------------

class Checker:
    def __init__(self, trace, model):
        self.trace = trace
        self.model = model
        self.events = trace.events
        self.accesses = trace.accesses

    def run(self):
        try:
            self._cells()
            self._pairs()
            self._reads_from()
            self._write_orders()
            return self._decide()
        except _Found as found:
            return found.violation

    # --------------------------------------------------------------------------
    # Cells and values
    # --------------------------------------------------------------------------

    def _cells(self):
        # Bytes of a doubleword that the same set of footprints covers form
        # one cell, so that every access covers each of its cells whole.
        footprints = {}
        for event, access in zip(self.events, self.accesses):
            if not (event.reads or event.writes):
                continue
            dword = access.addr - access.offset
            footprints.setdefault(dword, set()).add(access.mask)
        cells_of = {}
        for dword, masks in footprints.items():
            groups = {}
            for byte in range(DWORD_BYTES):
                key = frozenset(mask for mask in masks if mask >> byte & 1)
                if key:
                    groups[key] = groups.get(key, 0) | 1 << byte
            cells_of[dword] = sorted(groups.values())
        self.cells_of = cells_of
        for event, access in zip(self.events, self.accesses):
            if event.kind in ("fence", "fence.tso", "scfail"):
                continue
            dword = access.addr - access.offset
            event.cells = tuple((dword, mask) for mask in cells_of[dword]
                                if mask & access.mask == mask)

    @staticmethod
    def _slice(value, base, mask):
        return bytes((value >> (8 * (byte - base))) & 0xFF
                     for byte in range(DWORD_BYTES) if mask >> byte & 1)

    def _initial(self, cell):
        dword, mask = cell
        return bytes(self.trace.init.get(dword + byte, 0)
                     for byte in range(DWORD_BYTES) if mask >> byte & 1)

    def _pairs(self):
        reservation = {}
        for event, access in zip(self.events, self.accesses):
            if event.kind == "lr":
                reservation[event.core] = event.ident
            elif event.kind in ("sc", "scfail"):
                paired = reservation.pop(event.core, None)
                if event.kind == "scfail":
                    continue
                lines = None
                if paired is not None:
                    lines = self.accesses[paired].addr // LINE_BYTES
                if lines is None or lines != access.addr // LINE_BYTES:
                    raise _Found(axioms.Violation(
                        "lr/sc", "%s succeeded without a reservation on its line"
                        % event.text))
                event.pair = paired

    def _reads_from(self):
        writers = {}
        for event, access in zip(self.events, self.accesses):
            if access.written is None:
                continue
            for cell in event.cells:
                key = (cell, self._slice(access.written, access.offset, cell[1]))
                writers.setdefault(key, []).append(event.ident)
        self.writers = writers
        self.candidates = {}
        for event, access in zip(self.events, self.accesses):
            if not event.reads:
                continue
            for cell in event.cells:
                found = self._writers_of(cell, access.rdata, access.offset, event.ident)
                if not found:
                    raise _Found(axioms.Violation(
                        "value", "%s read a value that no store wrote" % event.text))
                self.candidates[(event.ident, cell)] = found

    def _writers_of(self, cell, value, base, exclude=None):
        piece = self._slice(value, base, cell[1])
        found = [ident for ident in self.writers.get((cell, piece), ())
                 if ident != exclude]
        if piece == self._initial(cell):
            found.append(INIT)
        return found

    # --------------------------------------------------------------------------
    # Write order from the home log
    # --------------------------------------------------------------------------

    def _write_orders(self):
        chains = {}
        for event in self.events:
            if event.writes:
                for cell in event.cells:
                    chains.setdefault(cell, {}).setdefault(event.core, []).append(event.ident)
        self.chains = chains
        self.co = {}
        self.open_cells = []
        self.logged = {}
        for cell, per_core in chains.items():
            dword = cell[0]
            records = self.trace.lines.get(dword - dword % LINE_BYTES)
            order = self._logged_order(cell, per_core, records) if records else None
            if order is None:
                self.open_cells.append(cell)
            else:
                self.co[cell] = order
        for event in self.events:
            for cell in event.cells:
                if cell not in chains:
                    self.co[cell] = []

    def _logged_order(self, cell, per_core, records):
        dword, mask = cell
        line = dword - dword % LINE_BYTES
        taken = {core: 0 for core in per_core}
        order = []
        placed = set()
        for number, data in records:
            piece = (data >> (8 * (dword - line))) & ((1 << 64) - 1)
            found = self._writers_of(cell, piece, 0)
            if not found:
                raise _Found(axioms.Violation(
                    "write order", "line record at line %d holds a value for 0x%x that "
                    "no store wrote" % (number, dword)))
            if len(found) > 1:
                self.logged.pop(cell, None)
                return None
            store = found[0]
            if store == INIT:
                if order:
                    raise _Found(axioms.Violation(
                        "write order", "line record at line %d shows the initial value "
                        "of 0x%x after %s" % (number, dword, self.events[order[-1]].text)))
                continue
            if store in placed:
                if store != order[-1]:
                    raise _Found(axioms.Violation(
                        "write order", "line record at line %d shows %s after the later "
                        "%s" % (number, self.events[store].text,
                                self.events[order[-1]].text)))
                continue
            self.logged.setdefault(cell, []).append(store)
            core = self.events[store].core
            chain = per_core[core]
            end = chain.index(store) + 1
            order.extend(chain[taken[core]:end])
            placed.update(chain[taken[core]:end])
            taken[core] = end
        if store == INIT:
            raise _Found(axioms.Violation(
                "write order", "the last line record for 0x%x, at line %d, shows the "
                "initial value although %s wrote it" % (
                    dword, number, self.events[per_core[min(per_core)][0]].text)))
        if any(taken[core] < len(chain) for core, chain in per_core.items()):
            return None
        return order

    # --------------------------------------------------------------------------
    # Decision
    # --------------------------------------------------------------------------

    def _decide(self):
        positions = {}
        for (ident, cell), found in self.candidates.items():
            order = self.co.get(cell)
            if self.events[ident].kind != "amo" or order is None or len(found) < 2:
                continue
            if cell not in positions:
                positions[cell] = {store: index for index, store in enumerate(order)}
            index = positions[cell][ident]
            before = order[index - 1] if index else INIT
            if before in found:
                self.candidates[(ident, cell)] = [before]
        ambiguous = [key for key, found in self.candidates.items() if len(found) > 1]
        if not ambiguous and not self.open_cells:
            rf = {key: found[0] for key, found in self.candidates.items()}
            execution = Execution(self.events, rf, self.co)
            return axioms.check(execution, self.model)
        if len(self.events) > SEARCH_EVENT_LIMIT:
            raise TraceError(
                "%d reads have more than one possible source and %d cells have no "
                "complete write-order log; a trace of more than %d events needs "
                "unique store values and a line record at every change of writer"
                % (len(ambiguous), len(self.open_cells), SEARCH_EVENT_LIMIT))
        return _Search(self).run()


class _Search:
    """Search over write orders of unlogged cells and ambiguous read sources."""

    def __init__(self, checker):
        self.checker = checker
        self.events = checker.events
        self.model = checker.model
        self.rf = {}
        self.co = dict(checker.co)
        self.execution = Execution(self.events, self.rf, self.co)
        self.cells = list(checker.open_cells) + [
            cell for cell in checker.co if cell not in checker.open_cells]
        self.done = set()
        self.reads = {}
        self.accesses = {}
        for event in self.events:
            for cell in event.cells:
                self.accesses.setdefault((cell, event.core), []).append(event.ident)
                if event.kind in ("ld", "lr"):
                    self.reads.setdefault(cell, []).append(event.ident)
        self.nodes = 0
        self.limit = SEARCH_WORK // max(len(self.events), 10)
        self.first = None
        self.legal = False

    def run(self):
        try:
            self._cell(0)
        except _Legal:
            pass
        if self.legal:
            return None
        if self.first is None:
            return axioms.Violation(
                self.model, "no write order and reads-from choice fits the values read")
        self.first.message += " (no other candidate execution is legal either)"
        return self.first

    def _tick(self):
        self.nodes += 1
        if self.nodes > self.limit:
            raise TraceError("search gave up after %d steps; add line records or "
                             "make store values unique" % self.limit)

    def _cell(self, step):
        if step == len(self.cells):
            self._leaf()
            return
        cell = self.cells[step]
        if cell in self.checker.open_cells:
            chains = list(self.checker.chains[cell].values())
            total = sum(len(chain) for chain in chains)
            self._interleave(step, cell, chains, [0] * len(chains), [], total)
        else:
            self._fixed(step, cell)

    def _fixed(self, step, cell):
        assigned = self._assign_atomics(cell, self.co[cell])
        if assigned is not None:
            self.execution.update_order(cell)
            self.done.add(cell)
            self._read(step, cell, 0)
            self.done.discard(cell)
            for key in assigned:
                del self.rf[key]

    def _assign_atomics(self, cell, order):
        # An AMO reads the write just before it whenever its value allows.
        assigned = []
        for index, store in enumerate(order):
            if self.events[store].kind != "amo":
                continue
            before = order[index - 1] if index else INIT
            found = self.checker.candidates[(store, cell)]
            self.rf[(store, cell)] = before if before in found else found[0]
            assigned.append((store, cell))
        return assigned

    def _interleave(self, step, cell, chains, taken, order, total):
        self._tick()
        if len(order) == total:
            if not self._fits_log(cell, order):
                return
            self.co[cell] = list(order)
            self.execution.update_order(cell)
            self.done.add(cell)
            if self._ordered():
                self._read(step, cell, 0)
            self.done.discard(cell)
            del self.co[cell]
            return
        for index, chain in enumerate(chains):
            if taken[index] == len(chain):
                continue
            store = chain[taken[index]]
            amo = self.events[store].kind == "amo"
            if amo:
                before = order[-1] if order else INIT
                if before not in self.checker.candidates[(store, cell)]:
                    if self.first is None:
                        self.first = axioms.Violation(
                            "atomicity", "%s read a value other than that of the write "
                            "just before it, %s" % (self.events[store].text,
                                                    axioms.describe_source(self.events, before)))
                    continue
                self.rf[(store, cell)] = before
            order.append(store)
            taken[index] += 1
            self._interleave(step, cell, chains, taken, order, total)
            order.pop()
            taken[index] -= 1
            if amo:
                del self.rf[(store, cell)]

    def _fits_log(self, cell, order):
        # logged writes keep their order and the last record is the final value
        logged = self.checker.logged.get(cell)
        if not logged:
            return True
        if order[-1] != logged[-1]:
            return False
        position = {store: index for index, store in enumerate(order)}
        places = [position[store] for store in logged]
        return places == sorted(places)

    def _read(self, step, cell, index):
        reads = self.reads.get(cell, ())
        if index == len(reads):
            self._cell(step + 1)
            return
        ident = reads[index]
        event = self.events[ident]
        position = self.execution.position[cell]
        low, high = -1, len(self.co[cell])
        for other in self.accesses[(cell, event.core)]:
            access = self.events[other]
            if other == ident:
                continue
            if access.po < event.po:
                if access.writes:
                    low = max(low, position[other])
                if access.reads:
                    source = self.rf.get((other, cell))
                    if source is not None and source != INIT:
                        low = max(low, position[source])
            elif access.writes:
                high = min(high, position[other])
        found = self.checker.candidates[(ident, cell)]
        choices = [source for source in found if low <= (
            -1 if source == INIT else position[source]) < high]
        if not choices:
            choices = found[:1]
        for source in choices:
            self._tick()
            self.rf[(ident, cell)] = source
            if len(choices) == 1 or self._ordered():
                self._read(step, cell, index + 1)
        del self.rf[(ident, cell)]

    def _ordered(self):
        if axioms.check_atomicity(self.execution, self.done) is None and axioms.model_graph(
                self.execution, self.model, self.done).acyclic():
            return True
        if self.first is None:
            self.first = axioms.check(self.execution, self.model, self.done)
        return False

    def _leaf(self):
        violation = axioms.check(self.execution, self.model)
        if violation is None:
            self.legal = True
            raise _Legal()
        if self.first is None:
            self.first = violation


def check(trace, model):
    return Checker(trace, model).run()
