#!/usr/bin/env python3
# ============================================================================
# coverage.py
# Line, branch and cover-point report from Verilator data
# ============================================================================

import argparse
import collections
import fnmatch
import glob
import os
import re
import sys

UNIT_ORDER = ["common", "lq", "sq", "sb", "rrb", "dpipe", "mshr", "coh", "atom", "pf", "regs", "top"]
PLAN_TITLE = "Cover points"
PLAN_CHECKER = "tb_grf_port_check"


class CoverageError(Exception):
    pass


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise CoverageError(f"unparsed coverage key field {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_data(path):
    points = []
    with open(path, encoding="utf-8", errors="surrogateescape") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise CoverageError(f"{path}: not a coverage data file")
        for number, line in enumerate(data, 2):
            line = line.rstrip("\n")
            if not line:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = parse_key(match.group(1))
            for name in ("f", "l", "t"):
                if name not in fields:
                    raise CoverageError(f"{path}:{number}: no field {name}")
            points.append((fields, int(match.group(2))))
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def unit_of(path):
    parts = path.split("/")
    if len(parts) == 2:
        return "top"
    return parts[1]


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

class Exclusion:
    def __init__(self, origin, path, text, kind, reason):
        # for a test, path holds the test name
        self.origin = origin
        self.path = path
        self.text = text
        self.kind = kind
        self.reason = reason
        self.used = 0

    def matches(self, path, kind, source_line):
        if not fnmatch.fnmatch(path, self.path):
            return False
        if self.kind != "all" and self.kind != kind:
            return False
        return self.text == "*" or self.text in source_line


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            columns = [column.strip() for column in line.rstrip("\n").split("\t") if column.strip()]
            origin = f"{path}:{number}"
            if len(columns) != 4:
                raise CoverageError(f"{origin}: want file, text, kind and reason separated by tabs")
            file_pattern, text, kind, reason = columns
            if kind not in ("line", "branch", "all", "test"):
                raise CoverageError(f"{origin}: kind {kind!r} is not line, branch, all or test")
            if kind == "test" and text != "*":
                raise CoverageError(f"{origin}: a test is left out whole, so its text must be *")
            if text != "*":
                if not (text.startswith('"') and text.endswith('"') and len(text) > 2):
                    raise CoverageError(f"{origin}: text must be * or quoted")
                text = text[1:-1]
            if len(reason.split()) < 3:
                raise CoverageError(f"{origin}: the reason is missing or too short")
            exclusions.append(Exclusion(origin, file_pattern, text, kind, reason))
    return exclusions


# ----------------------------------------------------------------------------
# Cover points of the test plan
# ----------------------------------------------------------------------------

def expand_name(cell, origin):
    names = []
    for part in [item.strip() for item in cell.split(",")]:
        ranged = re.fullmatch(r"([a-z_]+?)(\d+) \.\. (?:[a-z_]*?)(\d+)", part)
        slashed = re.fullmatch(r"([a-z]+(?:/[a-z]+)+)(_[a-z_]+)", part)
        if ranged:
            prefix, first, last = ranged.group(1), int(ranged.group(2)), int(ranged.group(3))
            names += [f"{prefix}{index}" for index in range(first, last + 1)]
        elif slashed:
            names += [f"{stem}{slashed.group(2)}" for stem in slashed.group(1).split("/")]
        elif re.fullmatch(r"([a-z][a-z0-9_]*\.)?[a-z][a-z0-9_]*", part):
            names.append(part)
        else:
            raise CoverageError(f"{origin}: unparsed cover point name {part!r}")
    return names


def section_span(lines, title):
    """First and last line index of the numbered top-level section with the given title."""
    start = None
    for index in range(len(lines) - 1):
        if not re.fullmatch(r"=+", lines[index + 1].strip()) or not lines[index].strip():
            continue
        if start is not None:
            return start, index
        if re.fullmatch(r"\d+ " + title, lines[index].strip()):
            start = index + 2
    return (start, len(lines)) if start is not None else None


def read_plan(path):
    """Cover point names from every simple table of the plan's cover point section."""
    lines = open(path, encoding="utf-8").read().split("\n")
    span = section_span(lines, PLAN_TITLE)
    if span is None:
        raise CoverageError(f"{path}: no section {PLAN_TITLE!r}")
    names = []
    tables = 0
    rules = []
    for index in range(*span):
        line = lines[index]
        if re.fullmatch(r"=+( +=+)+", line.strip()):
            rules.append(line)
            if len(rules) == 3:
                tables += 1
                rules = []
            continue
        if len(rules) != 2 or not line.strip() or line.startswith(" "):
            continue
        # first column, as wide as its rule
        width = len(rules[0].split()[0])
        names += expand_name(line[:width].strip(), f"{path}:{index + 1}")
    if rules or not tables or not names:
        raise CoverageError(f"{path}: unparsed cover point table")
    return names


def plan_count(name, cover, labels):
    """Hits of a plan name: a port checker label, module.label, or a label unique to one module."""
    if "." in name or name in cover:
        return cover.get(name)
    modules = labels.get(name, [])
    if len(modules) > 1:
        raise CoverageError(f"cover point {name} is a label of {', '.join(modules)}: name it as module.label")
    return cover.get(f"{modules[0]}.{name}") if modules else None


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def rtl_points(points):
    """Line and branch points of rtl/ and cover properties, each summed over instances."""
    code = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for fields, count in points:
        path = fields["f"]
        kind = fields["t"]
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            module = fields.get("page", "").split("/")[-1]
            user[(module, fields.get("o", ""), path, fields["l"])] += count
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        code[(path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))] += count
    return code, user


def cover_properties(user):
    """Cover properties by label. Those of the port checker carry the plan's names,
    and the others are named module.label."""
    cover = collections.defaultdict(int)
    labels = collections.defaultdict(set)
    for (module, label, path, line), count in user.items():
        # a parameterized module is named NAME__PARAMETERS
        module = module.split("__")[0]
        name = label or f"{path}:{line}"
        if module != PLAN_CHECKER:
            labels[name].add(module)
            name = f"{module}.{name}"
        cover[name] += count
    return cover, {name: sorted(modules) for name, modules in labels.items()}


def source_text(sources, path, line):
    if path not in sources:
        sources[path] = open(path, encoding="utf-8").read().split("\n")
    return sources[path][line - 1].strip() if line - 1 < len(sources[path]) else ""


def compare(options):
    """Points that the extra data reaches and the merged data does not."""
    try:
        base_code, base_user = rtl_points(read_data(options.merged))
        extra_points = []
        for path in options.extra:
            extra_points += read_data(path)
        extra_code, extra_user = rtl_points(extra_points)
    except (CoverageError, OSError) as error:
        print(f"coverage: {error}")
        return 1
    sources = {}
    only = []
    for key, count in sorted(extra_code.items()):
        path, line, column, kind, comment = key
        if count > 0 and base_code.get(key, 0) == 0:
            only.append(f"{path}:{line} {kind} {comment}  {source_text(sources, path, line)}")
    base_cover, _ = cover_properties(base_user)
    extra_cover, _ = cover_properties(extra_user)
    cover_only = sorted(name for name, count in extra_cover.items() if count > 0 and base_cover.get(name, 0) == 0)
    os.makedirs(options.out, exist_ok=True)
    report = [f"points reached only by {' '.join(options.extra)}: {len(only)} line and branch, "
              f"{len(cover_only)} cover properties"]
    report += only + [f"cover {name}" for name in cover_only]
    with open(os.path.join(options.out, "compare.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")
    missing = sum(1 for key in extra_code if key not in base_code)
    print("\n".join(report))
    if missing:
        print(f"coverage: {missing} points of the extra data are not in the merged data")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True, help="merged coverage data")
    parser.add_argument("--data", help="folder of the data of each run")
    parser.add_argument("--tests", default="", help="tests that must have left data")
    parser.add_argument("--all-tests", default="", help="every Verilator test; those not counted need a reason")
    parser.add_argument("--known", default="", help="known failing tests, whose data may be missing")
    parser.add_argument("--exclusions")
    parser.add_argument("--plan")
    parser.add_argument("--out", required=True)
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--extra", nargs="+", help="compare these data files with the merged data only")
    options = parser.parse_args()
    if options.extra:
        return compare(options)
    if not (options.data and options.exclusions and options.plan):
        parser.error("--data, --exclusions and --plan are needed for a report")

    failures = []
    try:
        exclusions = read_exclusions(options.exclusions)
        plan = read_plan(options.plan)
        known = set(options.known.split())
        counted = options.tests.split()
        for test in counted:
            files = glob.glob(os.path.join(options.data, f"{test}.dat"))
            files += glob.glob(os.path.join(options.data, f"{test}.*.dat"))
            if not files:
                if test in known:
                    print(f"coverage: no data from known failing test {test}")
                else:
                    failures.append(f"no coverage data from test {test}")
            for path in files:
                read_data(path)
        points = read_data(options.merged)
    except (CoverageError, OSError) as error:
        print(f"coverage: {error}")
        return 1

    # Tests left out, each with its reason
    test_rules = [rule for rule in exclusions if rule.kind == "test"]
    point_rules = [rule for rule in exclusions if rule.kind != "test"]
    left_out = []
    for test in options.all_tests.split():
        if test in counted:
            continue
        rule = next((rule for rule in test_rules if fnmatch.fnmatch(test, rule.path)), None)
        if rule:
            rule.used += 1
            left_out.append((test, rule.reason))
        else:
            failures.append(f"test {test} is left out with no reason in {options.exclusions}")

    code, user = rtl_points(points)
    if not code:
        print("coverage: no RTL points in the data")
        return 1

    sources = {}
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    excluded = []
    missed = collections.defaultdict(list)
    try:
        for (path, line, column, kind, comment), count in sorted(code.items()):
            text = source_text(sources, path, line)
            rule = next((rule for rule in point_rules if rule.matches(path, kind, text)), None)
            if rule:
                rule.used += 1
                excluded.append(f"{path}:{line} {kind} {comment}: {rule.reason}")
                continue
            unit = unit_of(path)
            slot = 0 if kind == "line" else 2
            totals[unit][slot + 1] += 1
            if count > 0:
                totals[unit][slot] += 1
            else:
                missed[unit].append(f"{path}:{line} {kind} {comment}  {text}")
    except OSError as error:
        print(f"coverage: {error}")
        return 1

    for rule in exclusions:
        if not rule.used:
            failures.append(f"exclusion {rule.origin} matches no {'test' if rule.kind == 'test' else 'coverage point'}")

    cover, labels = cover_properties(user)

    os.makedirs(options.out, exist_ok=True)
    report = []
    report.append(f"{'Unit':<8} {'Lines':>15} {'%':>7}   {'Branches':>15} {'%':>7}")
    overall = [0, 0, 0, 0]
    for unit in sorted(totals, key=lambda name: (UNIT_ORDER + [name]).index(name)):
        line_hit, line_total, branch_hit, branch_total = totals[unit]
        overall = [a + b for a, b in zip(overall, totals[unit])]
        report.append(f"{unit:<8} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):>6.1f}%"
                      f"   {branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):>6.1f}%")
    line_percent = percent(overall[0], overall[1])
    branch_percent = percent(overall[2], overall[3])
    report.append(f"{'overall':<8} {overall[0]:>7}/{overall[1]:<7} {line_percent:>6.1f}%"
                  f"   {overall[2]:>7}/{overall[3]:<7} {branch_percent:>6.1f}%")

    # Cover points of the plan
    report.append("")
    hit_count = 0
    for name in plan:
        try:
            count = plan_count(name, cover, labels)
        except CoverageError as error:
            failures.append(str(error))
            count = None
        state = "absent" if count is None else ("hit" if count > 0 else "missed")
        hit_count += state == "hit"
        report.append(f"cover {name:<36} {state:<7} {count or 0}")
        if state == "absent":
            failures.append(f"cover point {name} has no cover property in the data")
        elif state == "missed":
            failures.append(f"cover point {name} is hit by no run")
    report.append(f"cover points of the plan: {hit_count} of {len(plan)} hit")
    named = {name if "." in name or name in cover else f"{labels.get(name, ['?'])[0]}.{name}" for name in plan}
    others = sorted(name for name in cover if name not in named)
    other_hit = sum(1 for name in others if cover[name] > 0)
    report.append(f"cover properties outside the plan: {other_hit} of {len(others)} hit")

    # Exclusions, each with its reason
    report.append("")
    report.append(f"tests left out: {len(left_out)}")
    for test, reason in left_out:
        report.append(f"  {test}: {reason}")
    report.append(f"excluded points: {len(excluded)}")
    for rule in point_rules:
        shown = "*" if rule.text == "*" else f'"{rule.text}"'
        report.append(f"  {rule.path} {shown} {rule.kind}, {rule.used} point(s): {rule.reason}")

    with open(os.path.join(options.out, "report.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")
    with open(os.path.join(options.out, "uncovered.txt"), "w", encoding="utf-8") as out:
        for unit in sorted(missed):
            out.write(f"---- {unit}\n" + "\n".join(missed[unit]) + "\n")
    with open(os.path.join(options.out, "excluded.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(excluded) + "\n")
    with open(os.path.join(options.out, "cover_others.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(f"{name} {cover[name]}" for name in others) + "\n")

    print("\n".join(report))
    if line_percent < options.min_line:
        failures.append(f"line coverage {line_percent:.1f} % is under {options.min_line:.0f} %")
    if branch_percent < options.min_branch:
        failures.append(f"branch coverage {branch_percent:.1f} % is under {options.min_branch:.0f} %")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    print(f"coverage: lines {line_percent:.1f} %, branches {branch_percent:.1f} %, "
          f"{'failed' if failures else 'passed'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
