# ------------------------------------------------------------------------------
# memorder.py
# Outcome enumeration by global memory order search
# ------------------------------------------------------------------------------

from execution import INIT


def enumerate_outcomes(test, model):
    outcomes = set()
    for scenario in test.scenarios():
        _Placement(scenario, model, outcomes).run()
    return outcomes


def _between(events, first, second):
    return [event for event in events
            if event.core == first.core and first.po < event.po < second.po]


def preserved(events, first, second, model):
    """Whether program order from first to second is preserved, pair by pair."""
    if model == "tso":
        if first.reads or (first.writes and second.writes):
            return True
        if first.atomic or second.atomic:
            return True
        for middle in _between(events, first, second):
            if middle.atomic:
                return True
            if middle.kind == "fence" and "w" in middle.pred and "r" in middle.succ:
                return True
        return False

    overlap = bool(set(first.cells) & set(second.cells))
    if second.writes and overlap:
        return True
    for middle in _between(events, first, second):
        if middle.kind == "fence":
            before = (first.reads and "r" in middle.pred) or (
                first.writes and "w" in middle.pred)
            after = (second.reads and "r" in middle.succ) or (
                second.writes and "w" in middle.succ)
            if before and after:
                return True
        if middle.kind == "fence.tso":
            if first.reads or (first.writes and second.writes):
                return True
        if second.writes and first.ident in middle.addr_dep:
            return True
    if first.aq or second.rl or (first.rcsc and second.rcsc):
        return True
    if second.kind == "sc" and second.pair == first.ident:
        return True
    if first.ident in second.addr_dep:
        return True
    if second.writes and (first.ident in second.data_dep or first.ident in second.ctrl_dep):
        return True
    return False


class _Placement:
    """Builds the global memory order one operation at a time.

    An operation may be placed once every operation that program order
    preserves before it is placed. A load takes its value from the latest
    earlier own store to its address that is not yet placed, else from the
    latest placed store. The RVWMO rules that depend on the values read are
    checked when the later of the two operations is placed.
    """

    def __init__(self, scenario, model, outcomes):
        self.scenario = scenario
        self.model = model
        self.outcomes = outcomes
        events = scenario.events
        self.events = events
        self.memory = [event for event in events if event.reads or event.writes]
        self.bit = {event.ident: 1 << index for index, event in enumerate(self.memory)}
        self.full = (1 << len(self.memory)) - 1
        self.before = {}
        for second in self.memory:
            mask = 0
            for first in self.memory:
                if first.core == second.core and first.po < second.po and preserved(
                        events, first, second, model):
                    mask |= self.bit[first.ident]
            self.before[second.ident] = mask
        self.reads = [event.ident for event in self.memory if event.reads]
        self.cells = list(scenario.cells)
        self.placed = 0
        self.order = {cell: () for cell in self.cells}
        self.source = {}
        self.seen = set()
        self.branch_sources = scenario.branch_sources

    def run(self):
        self._step()

    def _is_placed(self, ident):
        return bool(self.placed & self.bit[ident])

    def _step(self):
        key = (self.placed, tuple(self.order[cell] for cell in self.cells),
               tuple(self.source.get(ident) for ident in self.reads))
        if key in self.seen:
            return
        self.seen.add(key)
        if self.placed == self.full:
            self._leaf()
            return
        for event in self.memory:
            ident = event.ident
            if self._is_placed(ident) or self.before[ident] & ~self.placed:
                continue
            source = self._source(event)
            if source is False:
                continue
            cell = event.cells[0]
            self.placed |= self.bit[ident]
            if event.reads:
                self.source[ident] = source
            if event.writes:
                self.order[cell] = self.order[cell] + (ident,)
            if ident not in self.branch_sources or self.scenario.evaluate(
                    self.source) is not None:
                self._step()
            if event.writes:
                self.order[cell] = self.order[cell][:-1]
            if event.reads:
                del self.source[ident]
            self.placed &= ~self.bit[ident]

    def _source(self, event):
        cell = event.cells[0]
        order = self.order[cell]
        latest = order[-1] if order else INIT
        if event.kind == "sc":
            return None if self._atomic(event, cell) else False
        if not event.reads:
            return None
        if event.kind == "amo":
            return latest
        own = [other for other in self.memory if other.core == event.core
               and other.po < event.po and other.writes and cell in other.cells]
        source = latest
        if own and not self._is_placed(own[-1].ident):
            forwarded = own[-1]
            if self.model == "rvwmo":
                if forwarded.kind in ("amo", "sc"):
                    return False
                for origin in forwarded.addr_dep + forwarded.data_dep:
                    if not self._is_placed(origin):
                        return False
            source = forwarded.ident
        if self.model == "rvwmo":
            for later in self.memory:
                if later.core != event.core or later.po <= event.po:
                    continue
                if cell not in later.cells:
                    continue
                if later.writes:
                    break
                if self._is_placed(later.ident) and self.source[later.ident] != source:
                    return False
        return source

    def _atomic(self, event, cell):
        reserved = self.source[event.pair]
        order = self.order[cell]
        if reserved != INIT and reserved not in order:
            return False
        start = order.index(reserved) + 1 if reserved != INIT else 0
        return all(self.events[store].core == event.core for store in order[start:])

    def _leaf(self):
        result = self.scenario.evaluate(self.source)
        if result is None:
            return
        stores, loads, registers = result
        if len(loads) != len(self.reads):
            return
        if len(stores) != sum(event.writes for event in self.memory):
            return
        last = {cell: order[-1] for cell, order in self.order.items() if order}
        outcome = self.scenario.outcome(stores, registers, last)
        if outcome is not None:
            self.outcomes.add(outcome)
