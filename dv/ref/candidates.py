# ------------------------------------------------------------------------------
# candidates.py
# Outcome enumeration over candidate executions
# ------------------------------------------------------------------------------

import axioms
from execution import INIT, Execution


def enumerate_outcomes(test, model):
    outcomes = set()
    for scenario in test.scenarios():
        _Search(scenario, model, outcomes).run()
    return outcomes


class _Search:
    """Depth-first search over write orders and reads-from choices.

    Cells are assigned one at a time: first the write order of the cell, in
    which every AMO reads the write just before it, then the source of every
    plain load and LR. Each choice is checked against the axioms on what is
    known so far. Later choices only add edges, so a failed check prunes every
    extension.
    """

    def __init__(self, scenario, model, outcomes):
        self.scenario = scenario
        self.model = model
        self.outcomes = outcomes
        self.events = scenario.events
        self.rf = {}
        self.co = {}
        self.execution = Execution(self.events, self.rf, self.co)
        self.done = set()
        atomic_cells = [cell for cell in scenario.cells if any(
            event.atomic and cell in event.cells for event in self.events)]
        self.cells = atomic_cells + [cell for cell in scenario.cells
                                     if cell not in atomic_cells]
        self.chains = {}
        self.reads = {}
        self.accesses = {}
        for cell in self.cells:
            chains = {}
            reads = []
            accesses = {}
            for event in self.events:
                if cell not in event.cells:
                    continue
                accesses.setdefault(event.core, []).append(event.ident)
                if event.writes:
                    chains.setdefault(event.core, []).append(event.ident)
                if event.kind in ("ld", "lr"):
                    reads.append(event.ident)
            self.chains[cell] = list(chains.values())
            self.reads[cell] = reads
            self.accesses[cell] = accesses

    def run(self):
        self._cell(0)

    # --------------------------------------------------------------------------
    # Write order
    # --------------------------------------------------------------------------

    def _cell(self, step):
        if step == len(self.cells):
            self._leaf()
            return
        cell = self.cells[step]
        chains = self.chains[cell]
        total = sum(len(chain) for chain in chains)
        self._interleave(step, cell, chains, [0] * len(chains), [], total)

    def _interleave(self, step, cell, chains, taken, order, total):
        if len(order) == total:
            self.co[cell] = list(order)
            self.execution.update_order(cell)
            self.done.add(cell)
            if self._ordered():
                self._read(step, cell, 0)
            self.done.discard(cell)
            del self.co[cell]
            del self.execution.position[cell]
            return
        for index, chain in enumerate(chains):
            if taken[index] == len(chain):
                continue
            store = chain[taken[index]]
            amo = self.events[store].kind == "amo"
            if amo:
                self.rf[(store, cell)] = order[-1] if order else INIT
                if not self._branches_agree(store):
                    del self.rf[(store, cell)]
                    continue
            order.append(store)
            taken[index] += 1
            self._interleave(step, cell, chains, taken, order, total)
            order.pop()
            taken[index] -= 1
            if amo:
                del self.rf[(store, cell)]

    # --------------------------------------------------------------------------
    # Reads-from
    # --------------------------------------------------------------------------

    def _read(self, step, cell, index):
        reads = self.reads[cell]
        if index == len(reads):
            self._cell(step + 1)
            return
        ident = reads[index]
        low, high = self._bounds(cell, ident)
        order = self.co[cell]
        for position in range(low, high):
            self.rf[(ident, cell)] = INIT if position < 0 else order[position]
            if self._branches_agree(ident) and self._ordered():
                self._read(step, cell, index + 1)
        self.rf.pop((ident, cell), None)

    def _bounds(self, cell, ident):
        # Coherence limits the source to writes no older than the last own
        # write or own earlier read, and older than the next own write.
        event = self.events[ident]
        position = self.execution.position[cell]
        low = -1
        high = len(self.co[cell])
        for other in self.accesses[cell][event.core]:
            if other == ident:
                continue
            access = self.events[other]
            if access.po < event.po:
                if access.writes:
                    low = max(low, position[other])
                if access.reads:
                    source = self.rf.get((other, cell))
                    if source is not None and source != INIT:
                        low = max(low, position[source])
            elif access.writes:
                high = min(high, position[other])
        return low, high

    def _sources(self):
        return {ident: source for (ident, _), source in self.rf.items()}

    def _branches_agree(self, ident):
        if ident not in self.scenario.branch_sources:
            return True
        return self.scenario.evaluate(self._sources()) is not None

    def _ordered(self):
        # Coherence within a cell holds by construction of the bounds and is
        # checked in full on complete executions only.
        if axioms.check_atomicity(self.execution, self.done) is not None:
            return False
        return axioms.model_graph(self.execution, self.model, self.done).acyclic()

    # --------------------------------------------------------------------------
    # Complete executions
    # --------------------------------------------------------------------------

    def _leaf(self):
        result = self.scenario.evaluate(self._sources())
        if result is None:
            return
        stores, loads, registers = result
        if len(stores) != sum(event.writes for event in self.events):
            return
        if len(loads) != sum(event.reads for event in self.events):
            return
        if axioms.check(self.execution, self.model) is not None:
            return
        last = {cell: order[-1] for cell, order in self.co.items() if order}
        outcome = self.scenario.outcome(stores, registers, last)
        if outcome is not None:
            self.outcomes.add(outcome)
