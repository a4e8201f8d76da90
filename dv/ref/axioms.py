# ------------------------------------------------------------------------------
# axioms.py
# Coherence, atomicity and ordering axioms for TSO and RVWMO
# ------------------------------------------------------------------------------

from collections import deque

from execution import INIT

MODELS = ("tso", "rvwmo")
TRANSITIVE = ("co", "po", "po-loc")
CYCLE_STARTS = 100


class Violation:
    def __init__(self, axiom, message, cycle=None):
        self.axiom = axiom
        self.message = message
        self.cycle = cycle or []

    def describe(self, events):
        lines = ["%s violation: %s" % (self.axiom, self.message)]
        if self.cycle:
            width = max(len(events[ident].text) for ident, _ in self.cycle)
            for ident, label in self.cycle:
                lines.append("    %-*s  --%s-->" % (width, events[ident].text, label))
            lines.append("    %s" % events[self.cycle[0][0]].text)
        return "\n".join(lines)


# ------------------------------------------------------------------------------
# Graph with auxiliary nodes
# ------------------------------------------------------------------------------

class Graph:
    def __init__(self, real):
        self.real = real
        self.edges = [[] for _ in range(real)]

    def copy(self):
        other = Graph(self.real)
        other.edges = [list(targets) for targets in self.edges]
        return other

    def auxiliary(self):
        self.edges.append([])
        return len(self.edges) - 1

    def edge(self, source, target, label):
        self.edges[source].append((target, label))

    def join(self, node, member, label):
        # A join node is reached from the old node and the new member, so that
        # one edge from it stands for edges from every member so far.
        joined = self.auxiliary()
        self.edges[member].append((joined, label))
        if node is not None:
            self.edges[node].append((joined, None))
        return joined

    def acyclic(self):
        return self._sort()[0] == len(self.edges)

    def find_cycle(self):
        removed, indegree = self._sort()
        if removed == len(self.edges):
            return None
        alive = [degree > 0 for degree in indegree]
        component = self._first_component(alive)
        return self._shortest_cycle(component)

    def _sort(self):
        count = len(self.edges)
        indegree = [0] * count
        for targets in self.edges:
            for target, _ in targets:
                indegree[target] += 1
        ready = [node for node in range(count) if indegree[node] == 0]
        removed = 0
        while ready:
            node = ready.pop()
            removed += 1
            for target, _ in self.edges[node]:
                indegree[target] -= 1
                if indegree[target] == 0:
                    ready.append(target)
        return removed, indegree

    def _first_component(self, alive):
        count = len(self.edges)
        index = [-1] * count
        low = [0] * count
        on_stack = [False] * count
        stack = []
        counter = 0
        best = None
        for root in range(count):
            if not alive[root] or index[root] >= 0:
                continue
            index[root] = low[root] = counter
            counter += 1
            stack.append(root)
            on_stack[root] = True
            work = [(root, 0)]
            while work:
                node, position = work[-1]
                targets = self.edges[node]
                if position < len(targets):
                    work[-1] = (node, position + 1)
                    target = targets[position][0]
                    if not alive[target]:
                        continue
                    if index[target] < 0:
                        index[target] = low[target] = counter
                        counter += 1
                        stack.append(target)
                        on_stack[target] = True
                        work.append((target, 0))
                    elif on_stack[target]:
                        low[node] = min(low[node], index[target])
                    continue
                work.pop()
                if work:
                    parent = work[-1][0]
                    low[parent] = min(low[parent], low[node])
                if low[node] != index[node]:
                    continue
                members = []
                while True:
                    member = stack.pop()
                    on_stack[member] = False
                    members.append(member)
                    if member == node:
                        break
                looped = len(members) > 1 or any(
                    target == node for target, _ in self.edges[node])
                if not looped:
                    continue
                real = [member for member in members if member < self.real]
                key = min(real) if real else self.real + min(members)
                if best is None or key < best[0]:
                    best = (key, set(members))
        return best

    def _shortest_cycle(self, found):
        # Try several starting events and keep the cycle that reads shortest
        # once runs of a transitive relation are folded into one step.
        key, members = found
        real = sorted(member for member in members if member < self.real)
        if not real:
            real = [min(members)]
        if len(real) > 2 * CYCLE_STARTS:
            real = real[:CYCLE_STARTS] + real[-CYCLE_STARTS:]
        best = None
        for start in real:
            cycle = self._fold(self._compress(self._cycle_through(start, members)))
            if best is None or len(cycle) < len(best):
                best = cycle
        return best

    def _cycle_through(self, start, members):
        # Breadth-first search in which a step along the same transitive
        # relation, or inside a program-order chain, costs nothing.
        origin = (start, None)
        distance = {origin: 0}
        parent = {origin: None}
        queue = deque([origin])
        closing = None
        while queue:
            state = queue.popleft()
            node, relation = state
            for target, label in self.edges[node]:
                if label is None or (label == relation and label in TRANSITIVE):
                    cost, following = 0, relation
                else:
                    cost, following = 1, label
                total = distance[state] + cost
                if target == start:
                    if closing is None or total < closing[0]:
                        closing = (total, state, label)
                    continue
                if target not in members:
                    continue
                reached = (target, following)
                if reached not in distance or total < distance[reached]:
                    distance[reached] = total
                    parent[reached] = (state, label)
                    if cost:
                        queue.append(reached)
                    else:
                        queue.appendleft(reached)
        _, state, label = closing
        hops = [(state[0], label)]
        while parent[state] is not None:
            previous, previous_label = parent[state]
            hops.append((previous[0], previous_label))
            state = previous
        hops.reverse()
        return hops

    def _compress(self, hops):
        # hops holds (node, label of its edge to the next node) around the cycle
        while hops[0][0] >= self.real:
            hops.append(hops.pop(0))
        cycle = []
        for node, label in hops:
            if node < self.real:
                cycle.append([node, None])
            if label is not None:
                cycle[-1][1] = label
        return [(node, label or "ppo") for node, label in cycle]

    @staticmethod
    def _fold(cycle):
        while len(cycle) > 1 and cycle[-1][1] == cycle[0][1] and cycle[0][1] in TRANSITIVE:
            cycle = [cycle[-1]] + cycle[:-1]
            if all(label == cycle[0][1] for _, label in cycle):
                break
        folded = []
        for node, label in cycle:
            if folded and folded[-1][1].rstrip("+") == label and label in TRANSITIVE:
                folded[-1] = (folded[-1][0], label + "+")
            else:
                folded.append((node, label))
        return folded


# ------------------------------------------------------------------------------
# Shared relations
# ------------------------------------------------------------------------------

def _known(done):
    if done is None:
        return lambda cell: True
    return done.__contains__


def _classes(event):
    classes = ""
    if event.reads:
        classes += "r"
    if event.writes:
        classes += "w"
    return classes


def _fr_target(execution, ident, cell, source):
    order = execution.co.get(cell, ())
    index = 0 if source == INIT else execution.position[cell][source] + 1
    if index < len(order) and order[index] == ident:
        index += 1
    return order[index] if index < len(order) else None


def _communication(graph, execution, known, external_only):
    events = execution.events
    for cell, order in execution.co.items():
        if not known(cell):
            continue
        for index in range(1, len(order)):
            graph.edge(order[index - 1], order[index], "co")
    for (ident, cell), source in execution.rf.items():
        if not known(cell):
            continue
        if source != INIT:
            if not external_only:
                graph.edge(source, ident, "rf")
            elif events[source].core != events[ident].core:
                graph.edge(source, ident, "rfe")
        target = _fr_target(execution, ident, cell, source)
        if target is not None:
            graph.edge(ident, target, "fr")


# ------------------------------------------------------------------------------
# Preserved program order
# ------------------------------------------------------------------------------

def _window_read(graph, windows, cell, ident, source):
    # Loads of one cell between two own stores form runs of equal source.
    # Every load of a run is ordered before every load of a later run.
    window = windows.get(cell)
    if window is None:
        windows[cell] = [None, source, [ident]]
        return
    boundary, run_source, members = window
    if run_source == source:
        if boundary is not None:
            graph.edge(boundary, ident, None)
        members.append(ident)
        return
    closing = graph.auxiliary()
    for member in members:
        graph.edge(member, closing, "po-loc-rr")
    if boundary is not None:
        graph.edge(boundary, closing, None)
    graph.edge(closing, ident, None)
    windows[cell] = [closing, source, [ident]]


def _read_order(graph, execution, idents, known):
    # RVWMO rules 2, 3 and 12, which depend on the reads-from choices
    events = execution.events
    rf = execution.rf
    windows = {}
    for ident in idents:
        event = events[ident]
        if event.reads:
            for cell in event.cells:
                if not known(cell):
                    continue
                source = rf.get((ident, cell))
                if source is None:
                    continue
                if source != INIT:
                    store = events[source]
                    if store.core == event.core and store.po < event.po:
                        if store.kind in ("amo", "sc"):
                            graph.edge(source, ident, "rfi-atomic")
                        for origin in store.addr_dep + store.data_dep:
                            graph.edge(origin, ident, "dep-rfi")
                _window_read(graph, windows, cell, ident, source)
        if event.writes:
            for cell in event.cells:
                windows.pop(cell, None)
                if event.reads and known(cell):
                    source = rf.get((ident, cell))
                    if source is not None:
                        windows[cell] = [None, source, [ident]]


def _core_order(graph, execution, idents, tso):
    # rules that depend on the events alone
    events = execution.events
    front = {"r": None, "w": None}
    collect = {"r": None, "w": None}
    pending = {}
    last_rcsc = None
    for ident in idents:
        event = events[ident]
        kind = event.kind
        classes = _classes(event)
        full = tso and event.atomic

        # ordering into the event
        for key in classes:
            if front[key] is not None:
                graph.edge(front[key], ident, None)
        if kind == "fence":
            for key in event.pred:
                if collect[key] is not None:
                    graph.edge(collect[key], ident, None)
        write_fence = None
        if kind == "fence.tso" and not tso:
            if collect["r"] is not None:
                graph.edge(collect["r"], ident, None)
            if collect["w"] is not None:
                write_fence = graph.auxiliary()
                graph.edge(collect["w"], write_fence, None)
        if full or (not tso and event.rl):
            label = "full-fence" if full else "rl"
            for key in "rw":
                if collect[key] is not None:
                    graph.edge(collect[key], ident, label)

        # RVWMO rules between pairs of events
        if not tso:
            if event.writes:
                for cell in event.cells:
                    for node in pending.get(cell, ()):
                        graph.edge(node, ident, "po-loc")
            if event.rcsc:
                if last_rcsc is not None:
                    graph.edge(last_rcsc, ident, "rcsc")
                last_rcsc = ident
            if kind == "sc" and event.pair is not None:
                graph.edge(event.pair, ident, "rmw")
            for source in event.addr_dep:
                graph.edge(source, ident, "addr")
            if event.writes:
                for source in event.data_dep:
                    graph.edge(source, ident, "data")
                for source in event.ctrl_dep:
                    graph.edge(source, ident, "ctrl")

        # ordering out of the event
        if tso:
            if "r" in classes:
                front["r"] = graph.join(front["r"], ident, "po")
                front["w"] = graph.join(front["w"], ident, "po")
            elif "w" in classes:
                front["w"] = graph.join(front["w"], ident, "po")
            if full:
                front["r"] = graph.join(front["r"], ident, "full-fence")
                front["w"] = graph.join(front["w"], ident, "full-fence")
        else:
            if kind == "fence.tso":
                front["r"] = graph.join(front["r"], ident, "fence.tso")
                front["w"] = graph.join(front["w"], ident, "fence.tso")
                if write_fence is not None:
                    front["w"] = graph.join(front["w"], write_fence, "fence.tso")
            if event.aq and classes:
                front["r"] = graph.join(front["r"], ident, "aq")
                front["w"] = graph.join(front["w"], ident, "aq")
            for source in event.addr_dep:
                front["w"] = graph.join(front["w"], source, "addr-po")
        if kind == "fence" and event.pred:
            for key in event.succ:
                front[key] = graph.join(front[key], ident, "fence")

        # collectors of earlier accesses
        for key in classes:
            collect[key] = graph.join(collect[key], ident, "po")
        if not tso:
            for cell in event.cells:
                if event.writes:
                    pending[cell] = [ident]
                elif event.reads:
                    pending.setdefault(cell, []).append(ident)


# ------------------------------------------------------------------------------
# Axioms
# ------------------------------------------------------------------------------

def _static(execution, key, build):
    cache = execution.static_graphs
    if key not in cache:
        cache[key] = build()
    return cache[key].copy()


def _program_order(execution, model):
    graph = Graph(len(execution.events))
    for idents in execution.by_core.values():
        _core_order(graph, execution, idents, model == "tso")
    return graph


def _same_cell_order(execution):
    graph = Graph(len(execution.events))
    for idents in execution.by_core.values():
        last = {}
        for ident in idents:
            for cell in execution.events[ident].cells:
                previous = last.get(cell)
                if previous is not None:
                    graph.edge(previous, ident, "po-loc")
                last[cell] = ident
    return graph


def model_graph(execution, model, done=None):
    known = _known(done)
    events = execution.events
    graph = _static(execution, model, lambda: _program_order(execution, model))
    if model == "rvwmo":
        for idents in execution.by_core.values():
            _read_order(graph, execution, idents, known)
    _communication(graph, execution, known, True)

    # an SC that does not write a byte its LR read must precede the first
    # write of that byte from another core after the one the LR read
    for event in events:
        if event.kind != "sc" or event.pair is None:
            continue
        reserved = events[event.pair]
        for cell in reserved.cells:
            if cell in event.cells or not known(cell):
                continue
            source = execution.rf.get((reserved.ident, cell))
            if source is None:
                continue
            order = execution.co.get(cell, ())
            start = 0 if source == INIT else execution.position[cell][source] + 1
            for store in order[start:]:
                if events[store].core != event.core:
                    graph.edge(event.ident, store, "atomic")
                    break
    return graph


def coherence_graph(execution, done=None):
    # po-loc edges of cells not yet known cannot close a cycle on their own
    graph = _static(execution, "po-loc", lambda: _same_cell_order(execution))
    _communication(graph, execution, _known(done), False)
    return graph


def check_atomicity(execution, done=None):
    known = _known(done)
    events = execution.events
    for event in events:
        if event.kind == "amo":
            for cell in event.cells:
                if not known(cell):
                    continue
                source = execution.rf.get((event.ident, cell))
                if source is None:
                    continue
                index = execution.position[cell][event.ident]
                before = execution.co[cell][index - 1] if index else INIT
                if before != source:
                    return Violation(
                        "atomicity", "%s read %s, but the write just before it is %s" % (
                            event.text, describe_source(events, source),
                            describe_source(events, before)))
        elif event.kind == "sc" and event.pair is not None:
            reserved = events[event.pair]
            for cell in reserved.cells:
                if cell not in event.cells or not known(cell):
                    continue
                source = execution.rf.get((reserved.ident, cell))
                if source is None:
                    continue
                start = -1 if source == INIT else execution.position[cell][source]
                end = execution.position[cell][event.ident]
                if start >= end:
                    return Violation(
                        "atomicity",
                        "%s is ordered before %s, which its LR read" % (
                            event.text, describe_source(events, source)))
                for store in execution.co[cell][start + 1:end]:
                    if events[store].core != event.core:
                        return Violation(
                            "atomicity", "%s succeeded although %s came between it and %s" % (
                                event.text, events[store].text,
                                describe_source(events, source)))
    return None


def check_coherence(execution, done=None):
    cycle = coherence_graph(execution, done).find_cycle()
    if cycle is None:
        return None
    return Violation("coherence", "cycle in po-loc, rf, co and fr", cycle)


def check_model(execution, model, done=None):
    cycle = model_graph(execution, model, done).find_cycle()
    if cycle is None:
        return None
    relations = "ppo, rfe, co and fr" if model == "rvwmo" else "po, rfe, co and fr"
    return Violation(model, "cycle in " + relations, cycle)


def consistent(execution, model, done=None):
    return (check_atomicity(execution, done) is None
            and coherence_graph(execution, done).acyclic()
            and model_graph(execution, model, done).acyclic())


def check(execution, model, done=None):
    return (check_atomicity(execution, done) or check_coherence(execution, done)
            or check_model(execution, model, done))


def describe_source(events, ident):
    return "the initial value" if ident == INIT else events[ident].text
