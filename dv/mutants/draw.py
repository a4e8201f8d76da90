#!/usr/bin/env python3
# ============================================================================
# draw.py : draws one-line RTL faults into the mutant table
# ============================================================================

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import table as mutant_table

# ----------------------------------------------------------------------------
# Line filters
# ----------------------------------------------------------------------------

SKIP_START = re.compile(
    r"^(input|output|inout|reg|integer|genvar|localparam|parameter|function|endfunction|task|endtask|"
    r"module|endmodule|generate|endgenerate|always|initial|for|endcase|default\s*:\s*begin|real|time)\b")
BLOCK_ONLY = re.compile(r"^(end\b\s*)?(else\b\s*)?(begin\b\s*)?(:\s*\w+\s*)?$")
CASE_LABEL_ONLY = re.compile(r"^[\w', ]+:\s*(begin\b\s*(:\s*\w+\s*)?)?$")
INSTANCE_START = re.compile(r"^(?P<kind>\w+)\s+(#\s*\(|\w+\s*\()")
WIRE_NO_VALUE = re.compile(r"^wire\b[^=]*;$")
KEYWORDS = {
    "assign", "wire", "reg", "if", "else", "case", "casez", "casex", "begin", "end", "for", "default",
    "input", "output", "inout", "integer", "genvar", "localparam", "parameter", "function", "task",
    "module", "always", "initial", "generate",
}

# ----------------------------------------------------------------------------
# Control and datapath vocabulary
# ----------------------------------------------------------------------------

CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "en", "enable", "state", "phase", "fsm", "req", "ack", "grant",
    "busy", "live", "pending", "fire", "stall", "hit", "miss", "sel", "pick", "done", "full", "empty",
    "open", "closed", "close", "drop", "free", "alloc", "kill", "cancel", "flush", "block", "blocked",
    "hold", "want", "go", "ok", "lost", "allow", "stop", "start", "active", "retry", "wait", "take",
    "merge", "match", "same", "older", "first", "onehot", "vec", "flag", "flags", "mode", "kind",
    "gate", "clear", "issue", "release", "refused", "park", "keep", "kept", "upgrade", "unique",
    "error", "err", "found", "any", "last", "avail", "taken", "stale", "armed", "on", "off",
}
DATA_WORDS = {
    "data", "addr", "address", "line", "dword", "word", "byte", "bytes", "ssn", "ptr", "pointer", "idx",
    "index", "count", "cnt", "timer", "tag", "way", "mask", "offset", "size", "value", "sum", "result",
    "beat", "distance", "age", "credit", "credits", "num", "id", "wdata", "rdata", "operand", "payload",
    "be", "strobe", "shift", "inc", "delta", "stride", "level", "lat", "latency", "txn", "plru", "lru",
    "half", "low", "lower", "upper", "bits",
}
STAGE_SUFFIX = re.compile(r"^(q|d|r|w|n?xt|next|reg|[dmst]\d)$")
FLAG_VECTOR = re.compile(r"^\[\s*\w*(ENTRIES|PORTS|WAYS|MSHRS|BEATS|SLOTS|LANES|BANKS)\w*\s*-\s*1\s*:\s*0\s*\]$")

# ----------------------------------------------------------------------------
# Fault operators, in the order used for the seeded choice
# ----------------------------------------------------------------------------

OPERATORS = (
    "invert_condition", "invert_select", "eq_to_ne", "ne_to_eq", "and_to_or", "or_to_and",
    "bitand_to_or", "bitor_to_and", "add_to_sub", "sub_to_add", "constant_off_by_one",
    "index_off_by_one", "drop_or_term", "drop_negation", "stuck_at_0",
)

SIZED_LITERAL = re.compile(r"(?<![\w'$])(\d+)?'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)\b")
PLAIN_LITERAL = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")
ZERO_VALUE = re.compile(r"^(0|\d*'[sS]?[bdhoBDHO]0+|'0|\{\s*(\([^{}]*\)|\w+)\s*\{\s*\d*'[bdhoBDHO]0+\s*\}\s*\})$")
ASSIGNMENT = re.compile(
    r"^(?P<head>(assign\s+|wire\s+(\[[^\]]*\]\s*)?)?)(?P<lhs>\w+(\s*\[[^\]]*\])?)\s*(?P<op><=|=)(?!=)"
    r"\s*(?P<rhs>.*?);$")
CONSTANT_NAME = re.compile(r"^[A-Z][A-Z0-9_]*$")
RESET_BRANCH = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*\w*(rst|reset)\w*\s*\)\s*begin$")
LHS_START = re.compile(r"^(assign\s+|wire\s+(\[[^\]]*\]\s*)?)?(?P<name>\w+)(?P<index>\s*\[[^\]]*\])?\s*(<=|=)(?!=)")
CONDITION_START = re.compile(r"^(end\s+)?(else\s+)?(if|case[zx]?)\s*\(")


def split_comment(text):
    position = text.find("//")
    if position < 0:
        return text, ""
    return text[:position], text[position:]


def matching_paren(code, open_at):
    depth = 0
    for position in range(open_at, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return -1


def bracket_depths(code):
    depths = []
    depth = 0
    for char in code:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def operand_end(code, start):
    """End of a simple operand at start: negation, name with index, or a paren group."""
    position = start
    while position < len(code) and code[position] in "~!":
        position += 1
    if position < len(code) and code[position] == "(":
        close = matching_paren(code, position)
        return close + 1 if close > 0 else -1
    match = re.compile(r"[\w']+").match(code, position)
    if not match:
        return -1
    position = match.end()
    while position < len(code) and code[position] == "[":
        close = code.find("]", position)
        if close < 0:
            return -1
        position = close + 1
    return position


def operand_start(code, end):
    """Start of a simple operand that ends at end, found by scanning back."""
    position = end
    if position > 0 and code[position - 1] == ")":
        depth = 0
        while position > 0:
            position -= 1
            if code[position] == ")":
                depth += 1
            elif code[position] == "(":
                depth -= 1
                if depth == 0:
                    break
        else:
            return -1
    else:
        while position > 0 and code[position - 1] == "]":
            open_at = code.rfind("[", 0, position - 1)
            if open_at < 0:
                return -1
            position = open_at
        start = position
        while start > 0 and (code[start - 1].isalnum() or code[start - 1] in "_'"):
            start -= 1
        if start == position:
            return -1
        position = start
    while position > 0 and code[position - 1] in "~!":
        position -= 1
    return position


def sites_replace(code, pattern, replacement):
    return [(match.start(), match.end(), replacement) for match in re.finditer(pattern, code)]


def literal_sites(code):
    sites = []
    depths = bracket_depths(code)
    for match in SIZED_LITERAL.finditer(code):
        size_text, signed, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
        digits_clean = digits.replace("_", "")
        try:
            value = int(digits_clean, radix)
        except ValueError:
            continue
        size = int(size_text) if size_text else 32
        if size < 1:
            continue
        changed = value + 1 if value + 1 < (1 << size) else value - 1
        if radix == 2:
            text = format(changed, "b").zfill(len(digits_clean))
        elif radix == 16:
            text = format(changed, "x").zfill(len(digits_clean))
            if digits_clean.isupper():
                text = text.upper()
        elif radix == 8:
            text = format(changed, "o").zfill(len(digits_clean))
        else:
            text = str(changed)
        sites.append((match.start(), match.end(), f"{size_text or ''}'{signed}{base}{text}"))
    for match in PLAIN_LITERAL.finditer(code):
        if depths[match.start()] > 0:
            continue
        if any(start <= match.start() < end for start, end, _ in sites):
            continue
        sites.append((match.start(), match.end(), str(int(match.group(1)) + 1)))
    return sites


def index_sites(code):
    sites = []
    for match in re.finditer(r"\[(\d+)\]", code):
        value = int(match.group(1))
        sites.append((match.start(), match.end(), f"[{value + 1 if value == 0 else value - 1}]"))
    for match in re.finditer(r"\[(\d+):(\d+)\]", code):
        high, low = int(match.group(1)), int(match.group(2))
        step = 1 if low == 0 else -1
        sites.append((match.start(), match.end(), f"[{high + step}:{low + step}]"))
    for match in re.finditer(r"\[(\w+)\s*-\s*1\]", code):
        if not match.group(1).isdigit():
            sites.append((match.start(), match.end(), f"[{match.group(1)}-2]"))
    return sites


def or_term_sites(code):
    sites = []
    assign_end = assignment_end(code)
    for match in re.finditer(r" (\|\||\|) ", code):
        logical = match.group(1) == "||"

        # drop the right-hand term when nothing binds tighter after it
        term_end = operand_end(code, match.end())
        if term_end > 0:
            rest = code[term_end:].lstrip()
            closing = rest[:1] in (")", ";", ",", ":", "?", "}")
            if closing or rest.startswith("||") or (rest.startswith("|") and not logical):
                sites.append((match.start(), term_end, ""))
                continue

        # otherwise drop the left-hand term when nothing binds tighter before it
        term_start = operand_start(code, match.start())
        if term_start < 0:
            continue
        before = code[:term_start].rstrip()
        opening = before[-1:] in ("(", "?", ":", ",") or len(before) == assign_end
        if opening or before.endswith("||") or (before.endswith(("|", "&&")) and not logical):
            sites.append((term_start, match.end(), ""))
    return sites


def condition_sites(code):
    sites = []
    for match in re.finditer(r"\bif\s*\(", code):
        open_at = match.end() - 1
        close = matching_paren(code, open_at)
        if close > 0:
            inner = code[open_at + 1:close]
            sites.append((open_at, close + 1, f"(!({inner}))"))
    return sites


def assignment_end(code):
    """Position just after the statement's = or <=, or -1."""
    stripped = code.lstrip()
    match = LHS_START.match(stripped)
    return len(code) - len(stripped) + match.end() if match else -1


def select_sites(code):
    sites = []
    name = r"[A-Za-z_]\w*(\[[^\]]*\])?"
    start = assignment_end(code)
    if start >= 0:
        match = re.compile(rf"\s*(?P<name>{name}) \?").match(code, start)
        if match:
            sites.append((match.start("name"), match.end("name"), f"!{match.group('name')}"))
    for match in re.finditer(rf"\((?P<name>{name}) \?", code):
        sites.append((match.start("name"), match.end("name"), f"!{match.group('name')}"))
    return sites


def negation_sites(code):
    return [(match.start(), match.end(), "") for match in re.finditer(r"(?<![\w)\]~!&|^])[~!](?=[\w(])", code)]


def stuck_sites(code):
    match = ASSIGNMENT.match(code.strip())
    rhs = match.group("rhs").strip() if match else ""
    if not match or ZERO_VALUE.match(rhs) or CONSTANT_NAME.match(rhs):
        return []
    offset = len(code) - len(code.lstrip())
    return [(offset + match.start("rhs"), offset + match.end("rhs"), "0")]


def replication_counts(code):
    return [match.span(1) for match in re.finditer(r"\{\s*(\([^{}]*\)|\w+)\s*\{", code)]


def operator_sites(code):
    depths = bracket_depths(code)
    outside = lambda sites: [site for site in sites if depths[site[0]] == 0]
    # A replication count only sizes a constant and a declared range sizes a
    # net, so a change there is usually no fault at all.
    counts = replication_counts(code)
    head = re.match(r"\s*wire\s*(\[[^\]]*\])?", code)
    if head:
        counts.append(head.span())
    sites = {
        "invert_condition": condition_sites(code),
        "invert_select": select_sites(code),
        "eq_to_ne": sites_replace(code, r"(?<![=!<>])==(?!=)", "!="),
        "ne_to_eq": sites_replace(code, r"!=(?!=)", "=="),
        "and_to_or": sites_replace(code, r"&&", "||"),
        "or_to_and": sites_replace(code, r"\|\|", "&&"),
        "bitand_to_or": outside(sites_replace(code, r"(?<= )&(?= )", "|")),
        "bitor_to_and": outside(sites_replace(code, r"(?<= )\|(?= )", "&")),
        "add_to_sub": sites_replace(code, r"(?<= )\+(?= )", "-"),
        "sub_to_add": sites_replace(code, r"(?<= )-(?= )", "+"),
        "constant_off_by_one": literal_sites(code),
        "index_off_by_one": index_sites(code),
        "drop_or_term": or_term_sites(code),
        "drop_negation": negation_sites(code),
        "stuck_at_0": stuck_sites(code),
    }
    return {name: [site for site in found if not any(start <= site[0] < end for start, end in counts)]
            for name, found in sites.items()}


def seeded_index(seed, key, count):
    digest = hashlib.sha256(f"{seed}|{key}".encode()).hexdigest()
    return int(digest, 16) % count


def choose_fault(seed, file, number, text):
    code, comment = split_comment(text)
    sites = {name: found for name, found in operator_sites(code).items() if found}
    # stuck-at-0 fits nearly every assignment, so it is kept for lines that
    # allow nothing subtler
    names = [name for name in OPERATORS if name in sites and name != "stuck_at_0"]
    if not names and "stuck_at_0" in sites:
        names = ["stuck_at_0"]
    if not names:
        return None
    operator = names[seeded_index(seed, f"{file}:{number}:operator", len(names))]
    start, end, replacement = sites[operator][seeded_index(seed, f"{file}:{number}:site", len(sites[operator]))]
    mutated = code[:start] + replacement + code[end:] + comment
    old = text.strip()
    if mutated.strip() == old or not mutated.strip():
        return None
    return operator, old, mutated.strip()


# ----------------------------------------------------------------------------
# Declarations and classes
# ----------------------------------------------------------------------------

def declarations(lines):
    widths = {}
    pattern = re.compile(r"^\s*(input|output|inout|reg|wire|function)\b(?P<rest>[^;=]*)")
    for text in lines:
        code, _ = split_comment(text)
        match = pattern.match(code)
        if not match:
            continue
        rest = match.group("rest").strip()
        rest = re.sub(r"^(reg|wire|signed|integer)\b\s*", "", rest)
        range_text = ""
        if rest.startswith("["):
            close = rest.find("]")
            range_text = re.sub(r"\s+", "", rest[:close + 1])
            rest = rest[close + 1:]
        for name in re.findall(r"[A-Za-z_]\w*", rest):
            widths.setdefault(name, range_text)
    return widths


def name_words(name):
    words = [word for word in name.lower().split("_") if word]
    while len(words) > 1 and STAGE_SUFFIX.match(words[-1]):
        words.pop()
    return words


def classify(name, index, widths):
    words = name_words(name)
    if words and words[-1] in CONTROL_WORDS:
        return "control"
    if words and words[-1] in DATA_WORDS:
        return "datapath"
    if index and ":" not in index:
        return "control"
    range_text = widths.get(name)
    if range_text == "" and not index:
        return "control"
    if range_text and FLAG_VECTOR.match(range_text):
        return "control"
    if any(word in DATA_WORDS for word in words):
        return "datapath"
    if any(word in CONTROL_WORDS for word in words):
        return "control"
    return "datapath"


def combinational_spans(lines):
    """Line ranges of always @(*) blocks and functions."""
    spans = []
    start = None
    depth = 0
    for number, text in enumerate(lines, start=1):
        code = split_comment(text)[0].strip()
        if start is None:
            if re.match(r"^always\s*@\s*(\(\s*\*\s*\)|\*)", code) or code.startswith("always_comb"):
                start, depth = number, 0
            elif re.match(r"^function\b", code):
                start, depth = number, -1
            else:
                continue
        if depth < 0:
            if code.startswith("endfunction"):
                spans.append((start, number))
                start = None
            continue
        for word in re.findall(r"\b(begin|end)\b", code):
            depth += 1 if word == "begin" else -1
        if depth == 0 and (number > start or code.endswith(";")):
            spans.append((start, number))
            start = None
    return spans


def overwritten_defaults(lines):
    """Constant defaults in combinational code that a later plain assignment replaces.

    A datapath default such as the result of a search loop only matters when
    no later assignment fires, which its valid then covers, so such lines give
    equivalent mutants."""
    lines_out = set()
    for start, end in combinational_spans(lines):
        assignments = []
        for number in range(start, end + 1):
            code = split_comment(lines[number - 1])[0].strip()
            match = LHS_START.match(code)
            if match:
                rhs = code[match.end():].rstrip(";")
                assignments.append((number, match.group("name"), rhs))
        for position, (number, name, rhs) in enumerate(assignments):
            stripped = re.sub(r"\d*'[sS]?[bdhoBDHO][0-9a-fA-F_xzXZ]+", "", rhs)
            if re.search(r"[a-z_][a-z0-9_]*", re.sub(r"\b[A-Z][A-Z0-9_]*\b", "", stripped)):
                continue
            later = [other for _, other_name, other in assignments[position + 1:] if other_name == name]
            if any(not re.search(rf"\b{re.escape(name)}\b", other) for other in later):
                lines_out.add(number)
    return lines_out


def candidates_in(path, root):
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    widths = declarations(lines)
    defaults = overwritten_defaults(lines)

    found = []
    in_block_comment = False
    in_header = False
    in_instance = False
    ifdef_depth = 0
    pending = None
    reset_depth = 0

    for number, text in enumerate(lines, start=1):
        code, _ = split_comment(text)
        code = code.strip()

        # comments, directives and headers
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if code.startswith("/*"):
            in_block_comment = "*/" not in code
            continue
        if code.startswith("`"):
            if re.match(r"`(ifdef|ifndef)\b", code):
                ifdef_depth += 1
            elif code.startswith("`endif"):
                ifdef_depth -= 1
            continue
        if not code or ifdef_depth > 0 or "\t" in text:
            continue
        if code.startswith("module"):
            in_header = not code.endswith(";")
            continue
        if in_header:
            in_header = not code.endswith(");")
            continue
        instance = INSTANCE_START.match(code)
        if in_instance or code.startswith(".") or (instance and instance.group("kind") not in KEYWORDS):
            in_instance = not code.endswith(");")
            continue

        # reset branch, whose datapath values are loaded before any use
        in_reset = reset_depth > 0
        if RESET_BRANCH.match(code):
            reset_depth = 1
            in_reset = False
        elif reset_depth > 0:
            for word in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break

        # statement tracking for lines that continue an earlier one
        if pending is None:
            match = CONDITION_START.match(code)
            if match:
                kind = ("condition", "", "")
            else:
                match = LHS_START.match(code)
                kind = ("assign", match.group("name"), match.group("index") or "") if match else None
        else:
            kind = pending
        closes = code.endswith(";") or code.endswith("begin") or re.search(r"\bbegin\s*:\s*\w+$", code)
        if kind is not None and kind[0] == "condition":
            closes = closes or code.count("(") <= code.count(")")
        pending = None if closes else kind

        # lines with no logic to change
        if SKIP_START.match(code) or WIRE_NO_VALUE.match(code) or BLOCK_ONLY.match(code):
            continue
        if CASE_LABEL_ONLY.match(code) or code in (");", "(") or "$" in code:
            continue
        if kind is None:
            continue

        if kind[0] == "condition":
            category = "control"
        else:
            category = classify(kind[1], kind[2].strip(), widths)
        if category == "datapath" and (in_reset or number in defaults):
            continue
        found.append((number, text, category))
    return found


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

def shuffled(items, seed):
    result = subprocess.run(["bash", "-c", 'shuf --random-source=<(yes "$1")', "shuf", str(seed)],
                            input="".join(f"{item}\n" for item in items), capture_output=True, text=True,
                            check=False)
    if result.returncode != 0:
        raise SystemExit(f"draw: shuf failed: {result.stderr.strip()}")
    order = result.stdout.split("\n")[:-1]
    if sorted(order) != sorted(items):
        raise SystemExit("draw: shuf did not return the candidates")
    return order


def quotas(units, count):
    """Slots per unit and class, an odd unit's extra slot going to each class in turn."""
    wanted = {}
    odd_units = 0
    for position, unit in enumerate(units):
        slots = count // len(units) + (1 if position < count % len(units) else 0)
        control = slots // 2
        if slots % 2:
            control += 1 if odd_units % 2 == 0 else 0
            odd_units += 1
        wanted[(unit, "control")] = control
        wanted[(unit, "datapath")] = slots - control
    return wanted


def pick_candidate(pool, order, taken, need, per_unit, accept):
    """First candidate in shuffled order of a needed class, in a unit with the fewest rows."""
    eligible = [key for key in order
                if key not in taken and need[pool[key][3]] > 0 and accept(pool[key][1])]
    if not eligible:
        return None
    fewest = min(per_unit[pool[key][0]] for key in eligible)
    return next(key for key in eligible if per_unit[pool[key][0]] == fewest)


def new_row(number, unit, file, line, category, fault):
    operator, old, new = fault
    return {
        "id": f"m{number:02d}", "unit": unit, "file": file, "line": line, "old": old, "new": new,
        "class": category, "test": f"test-{mutant_table.bench(unit)}", "operator": operator, "waiver": "-",
    }


def draw_new(table, pool, units, seed, count):
    """First draw of a table: each unit gets its share of slots, half in control logic."""
    wanted = quotas(units, count)
    added = []
    number = table.next_number()
    for key in shuffled(sorted(pool), seed):
        unit, file, line, category, fault = pool[key]
        if wanted[(unit, category)] <= 0:
            continue
        wanted[(unit, category)] -= 1
        added.append(new_row(number, unit, file, line, category, fault))
        number += 1
    short = {key: count for key, count in wanted.items() if count > 0}
    for (unit, category), missing in sorted(short.items()):
        print(f"draw: {unit} has {missing} {category} line(s) too few")
    return added, bool(short)


def draw_added(table, pool, units, seed, arguments, files):
    """A later draw: only the rows that bring the live drawn rows of the units back to the count."""
    live = []
    for row in table.rows:
        if row["id"] not in table.drawn or row["unit"] not in units:
            continue
        number, problem = mutant_table.locate(arguments.root, row)
        if number is None and problem.startswith("gone"):
            print(f"draw: {row['id']} is not live ({problem}), retire it with --retire")
            continue
        live.append(row)
    needed = arguments.count - len(live)
    control = sum(1 for row in live if row["class"] == "control")
    print(f"draw: {len(live)} drawn row(s) live, {control} in control logic, {max(needed, 0)} to draw")
    if needed <= 0:
        return [], False

    need = {"control": min(needed, max(0, arguments.count // 2 - control))}
    need["datapath"] = needed - need["control"]
    per_unit = {unit: sum(1 for row in live if row["unit"] == unit) for unit in units}
    used = table.used_locations()
    order = [key for key in shuffled(sorted(pool), seed) if (pool[key][1], pool[key][2]) not in used]

    taken = []
    short = False
    for _ in range(min(arguments.from_files, needed) if files else 0):
        key = pick_candidate(pool, order, taken, need, per_unit, lambda file: file in files)
        if key is None:
            print("draw: the given files have too few candidate lines of the classes needed")
            short = True
            break
        taken.append(key)
        need[pool[key][3]] -= 1
        per_unit[pool[key][0]] += 1
    while len(taken) < needed:
        key = pick_candidate(pool, order, taken, need, per_unit, lambda file: True)
        if key is None:
            print(f"draw: {needed - len(taken)} line(s) too few for the classes needed")
            short = True
            break
        taken.append(key)
        need[pool[key][3]] -= 1
        per_unit[pool[key][0]] += 1

    number = table.next_number()
    added = []
    for key in taken:
        unit, file, line, category, fault = pool[key]
        added.append(new_row(number, unit, file, line, category, fault))
        number += 1
    return added, short


def draw(arguments):
    root = arguments.root
    units = [unit for unit in arguments.units.replace(",", " ").split() if unit]
    bad = [unit for unit in units if unit not in mutant_table.UNITS]
    if bad or not units:
        raise SystemExit(f"draw: units must be among {' '.join(mutant_table.UNITS)}")
    units = [unit for unit in mutant_table.UNITS if unit in units]

    path = arguments.table
    adding = os.path.exists(path)
    if adding:
        table = mutant_table.read(path)
        if table.seed is None:
            raise SystemExit(f"draw: {path} has no seed line")
        used_seeds = [table.seed] + table.draw_seeds
        if arguments.seed is None and not arguments.list:
            raise SystemExit(f"draw: a later draw needs a seed of its own (used: {' '.join(used_seeds)})")
        if arguments.seed is not None and str(arguments.seed) in used_seeds:
            raise SystemExit(f"draw: seed {arguments.seed} has been used in {path}")
        seed = str(arguments.seed) if arguments.seed is not None else table.seed
    else:
        if arguments.seed is None:
            raise SystemExit("draw: a new table needs a seed")
        seed = str(arguments.seed)
        table = mutant_table.Table()
        table.text = mutant_table.new_text(path, seed)

    # files that must give a row
    files = set()
    for pattern in arguments.files.split():
        found = sorted(glob.glob(os.path.join(root, pattern)))
        if not found:
            raise SystemExit(f"draw: {pattern} matches no file")
        files |= {os.path.relpath(name, root) for name in found}
    outside = sorted(file for file in files if mutant_table.file_unit(file) not in units)
    if outside:
        raise SystemExit(f"draw: {' '.join(outside)} not in the units drawn from")

    # candidate lines
    pool = {}
    for unit in units:
        unit_sources = mutant_table.unit_files(root, unit)
        if not unit_sources:
            raise SystemExit(f"draw: no RTL of {unit}")
        for file in unit_sources:
            for number, text, category in candidates_in(file, root):
                fault = choose_fault(seed, file, number, text)
                if fault:
                    pool[f"{file}:{number}"] = (unit, file, number, category, fault)

    if arguments.list:
        for key in sorted(pool, key=lambda item: (item.split(":")[0], int(item.split(":")[1]))):
            unit, file, number, category, (operator, old, new) = pool[key]
            print(f"{key}\t{category}\t{operator}\t{old}\t=>\t{new}")
        return 0

    if adding:
        added, short = draw_added(table, pool, units, seed, arguments, files)
    else:
        added, short = draw_new(table, pool, units, seed, arguments.count)
    if not added:
        print("draw: nothing to add")
        return 1 if short else 0

    record = mutant_table.draw_line(seed, added) if adding else ""
    rows = "".join(mutant_table.format_row(row) for row in added)
    for row in added:
        where = "given file" if row["file"] in files else "any file"
        print(f"draw: {row['id']} {row['class']:8} {row['file']}:{row['line']} {row['operator']} ({where})")
    print("draw: candidate rows")
    print(record + rows, end="")
    if arguments.write:
        text = table.text if table.text.endswith("\n") else table.text + "\n"
        with open(path, "w", encoding="utf-8") as handle:
            handle.write(text + record + rows)
        print(f"draw: {len(added)} row(s) added to {path}, {len(table.rows) + len(added)} in all")
    else:
        print(f"draw: {path} left as it is; --write adds the rows")
    return 1 if short else 0


def retire(arguments):
    path = arguments.table
    table = mutant_table.read(path)
    ident, reason = arguments.retire
    rows = [row for row in table.rows if row["id"] == ident]
    if not rows:
        raise SystemExit(f"draw: {path} has no row {ident}")
    row = rows[0]
    lines = table.text.split("\n")
    for position, text in enumerate(lines):
        if text.split("\t", 1)[0] == ident:
            lines[position] = f"# retired {ident} {row['file']}:{row['line']} {reason}"
            break
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print(f"draw: {ident} retired ({reason})")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default=" ".join(mutant_table.UNITS))
    parser.add_argument("--root", default=".")
    parser.add_argument("--list", action="store_true", help="print every candidate line and its fault")
    parser.add_argument("--files", default="", help="globs of files that must give rows to an added draw")
    parser.add_argument("--from-files", type=int, default=1, help="rows an added draw takes from --files")
    parser.add_argument("--write", action="store_true", help="append the rows to the table")
    parser.add_argument("--retire", nargs=2, metavar=("ID", "REASON"),
                        help="replace a row that does not build or whose line is gone by a comment")
    arguments = parser.parse_args()
    try:
        if arguments.retire:
            return retire(arguments)
        return draw(arguments)
    except mutant_table.TableError as error:
        print(f"draw: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
