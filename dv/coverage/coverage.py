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
            if kind not in ("line", "branch", "all"):
                raise CoverageError(f"{origin}: kind {kind!r} is not line, branch or all")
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
        elif re.fullmatch(r"[a-z][a-z0-9_]*(\.[a-z][a-z0-9_]*)?", part):
            names.append(part)
        else:
            raise CoverageError(f"{origin}: unparsed cover point name {part!r}")
    return names


def read_plan(path):
    lines = open(path, encoding="utf-8").read().split("\n")
    start = None
    for index, line in enumerate(lines):
        if re.fullmatch(r"\d+ " + PLAN_TITLE, line.strip()):
            start = index
    if start is None:
        raise CoverageError(f"{path}: no section {PLAN_TITLE!r}")
    rules = []
    names = []
    for index in range(start + 2, len(lines)):
        line = lines[index]
        if re.fullmatch(r"=+( +=+)*", line.strip()):
            rules.append(index)
            if len(rules) == 3:
                break
            continue
        if len(rules) == 2 and line.strip():
            cell = re.split(r"\s{2,}", line.strip())[0]
            if line.startswith(" "):
                continue
            names += expand_name(cell, f"{path}:{index + 1}")
    if len(rules) != 3 or not names:
        raise CoverageError(f"{path}: unparsed cover point table")
    return names


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True, help="merged coverage data")
    parser.add_argument("--data", required=True, help="folder of the data of each run")
    parser.add_argument("--tests", required=True, help="tests that must have left data")
    parser.add_argument("--known", default="", help="known failing tests, whose data may be missing")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    options = parser.parse_args()

    failures = []
    try:
        exclusions = read_exclusions(options.exclusions)
        plan = read_plan(options.plan)
        known = set(options.known.split())
        for test in options.tests.split():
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

    # Points of the RTL, summed over instances and runs
    code = collections.defaultdict(int)
    user = collections.defaultdict(int)
    sources = {}
    for fields, count in points:
        path = fields["f"]
        kind = fields["t"]
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            module = fields.get("page", "").split("/")[-1]
            user[(module, fields.get("o", ""), path, fields["l"])] += count
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        code[key] += count
        sources.setdefault(path, None)

    for path in sources:
        try:
            sources[path] = open(path, encoding="utf-8").read().split("\n")
        except OSError as error:
            print(f"coverage: {error}")
            return 1

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    excluded = []
    missed = collections.defaultdict(list)
    for (path, line, column, kind, comment), count in sorted(code.items()):
        text = sources[path][line - 1] if line - 1 < len(sources[path]) else ""
        rule = next((rule for rule in exclusions if rule.matches(path, kind, text)), None)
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
            missed[unit].append(f"{path}:{line} {kind} {comment}  {text.strip()}")

    for rule in exclusions:
        if not rule.used:
            failures.append(f"exclusion {rule.origin} matches no coverage point")

    if not code:
        print("coverage: no RTL points in the data")
        return 1

    # Cover properties by label, summed over instances. Those of the port
    # checker carry the plan's names; others are named by their module.
    cover = collections.defaultdict(int)
    for (module, label, path, line), count in user.items():
        name = label or f"{path}:{line}"
        if module != PLAN_CHECKER:
            name = f"{module}.{name}"
        cover[name] += count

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
    report.append("")
    for name in plan:
        state = "hit" if cover.get(name, 0) > 0 else ("missed" if name in cover else "absent")
        report.append(f"cover {name:<28} {state:<7} {cover.get(name, 0)}")
        if state == "absent":
            failures.append(f"cover point {name} has no cover property in the data")
    others = sorted(name for name in cover if name not in plan)
    other_hit = sum(1 for name in others if cover[name] > 0)
    report.append(f"cover properties outside the plan: {other_hit} of {len(others)} hit")
    report.append(f"excluded points: {len(excluded)}")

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
