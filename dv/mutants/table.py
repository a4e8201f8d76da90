# ============================================================================
# table.py : reads and writes the mutant table
# ============================================================================

import fnmatch
import glob
import os
import re

UNITS = ("lq", "sq", "sb", "rrb", "dpipe", "mshr", "coh", "atom", "pf", "regs",
         "l2_pipe", "l2_chk", "l2_up", "l2_coh", "l2_data", "l2_mshr", "l2_regs")

# ----------------------------------------------------------------------------
# Units of the L2
# ----------------------------------------------------------------------------

# The L2 units share rtl/l2/ and its file list, so each is named by its files.
# grf_l2_arb serves both grf_l2_up and grf_l2_coh and grf_l2_top only wires the
# units together, so neither gives rows. The pipe has no testbench of its own
# and is tested with the checker.
L2_FILES = {
    "l2_pipe": ("rtl/l2/grf_l2_pipe.v", "rtl/l2/grf_l2_pipe_*.v"),
    "l2_chk":  ("rtl/l2/grf_l2_chk.v",),
    "l2_up":   ("rtl/l2/grf_l2_up.v", "rtl/l2/grf_l2_up_*.v"),
    "l2_coh":  ("rtl/l2/grf_l2_coh.v", "rtl/l2/grf_l2_coh_*.v"),
    "l2_data": ("rtl/l2/grf_l2_data.v", "rtl/l2/grf_l2_data_*.v"),
    "l2_mshr": ("rtl/l2/grf_l2_mshr.v", "rtl/l2/grf_l2_mshr_*.v"),
    "l2_regs": ("rtl/l2/grf_l2_regs.v",),
}
BENCHES = {"l2_pipe": "l2_chk"}
CLASSES = ("control", "datapath")
COLUMNS = ("id", "unit", "file", "line", "old", "new", "class", "test", "operator", "waiver")
MAX_WAIVED = 2

HEADER = """\
# ============================================================================
# {name} : one-line RTL faults for mutation testing
# ============================================================================
#
# These are deliberate test bugs. Each row is applied to a copy of the tree
# under build/mutants/ID/ and never to rtl/. The runner checks that the line
# holds exactly the old text (indentation aside) before it puts in the new.
#
# A row is removed only when its mutant does not build or its line is gone,
# and it then leaves a "retired" comment so that later draws skip the line.
# Later draws append rows and never change the ones above. The waiver column
# holds "-" or the reason why a surviving mutant is accepted (two at most).
#
# seed {seed}
"""

RETIRED = re.compile(r"^#\s*retired\s+(?P<id>m\d+)\s+(?P<file>\S+):(?P<line>\d+)\s*(?P<reason>.*)$")
SEED = re.compile(r"^#\s*seed\s+(?P<seed>\S+)\s*$")
DRAW = re.compile(r"^#\s*draw\s+seed\s+(?P<seed>\S+)\b.*$")


class TableError(Exception):
    pass


class Table:

    def __init__(self):
        self.seed = None
        self.draw_seeds = []
        self.drawn = set()
        self.rows = []
        self.retired = []
        self.text = ""

    def waived(self):
        return [row for row in self.rows if row["waiver"] != "-"]

    def used_locations(self):
        places = {(row["file"], int(row["line"])) for row in self.rows}
        places |= {(entry["file"], int(entry["line"])) for entry in self.retired}
        return places

    def next_number(self):
        numbers = [int(item["id"][1:]) for item in self.rows + self.retired]
        return max(numbers, default=0) + 1


def read(path):
    table = Table()
    with open(path, encoding="utf-8") as handle:
        table.text = handle.read()

    # Rows below the header and below a draw line were drawn; rows below any
    # other comment were planted by hand.
    seen_header = False
    drawing = True
    for number, raw in enumerate(table.text.splitlines(), start=1):
        if not raw.strip():
            continue
        if raw.startswith("#"):
            match = SEED.match(raw)
            if match:
                table.seed = match.group("seed")
            match = RETIRED.match(raw)
            if match:
                table.retired.append(match.groupdict())
            elif seen_header:
                match = DRAW.match(raw)
                drawing = bool(match)
                if match:
                    table.draw_seeds.append(match.group("seed"))
            continue

        fields = raw.split("\t")
        if not seen_header:
            if tuple(fields) != COLUMNS:
                raise TableError(f"{path}:{number}: header must be {' '.join(COLUMNS)}")
            seen_header = True
            continue
        if len(fields) != len(COLUMNS):
            raise TableError(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        row = dict(zip(COLUMNS, fields))
        check_row(row, f"{path}:{number}")
        table.rows.append(row)
        if drawing:
            table.drawn.add(row["id"])

    if not seen_header:
        raise TableError(f"{path}: no header line")

    ids = [row["id"] for row in table.rows + table.retired]
    duplicates = sorted({name for name in ids if ids.count(name) > 1})
    if duplicates:
        raise TableError(f"{path}: repeated ids {' '.join(duplicates)}")
    if len(table.waived()) > MAX_WAIVED:
        raise TableError(f"{path}: {len(table.waived())} waived rows, at most {MAX_WAIVED} allowed")
    return table


def check_row(row, where):
    if not re.fullmatch(r"m\d+", row["id"]):
        raise TableError(f"{where}: bad id {row['id']}")
    if row["unit"] not in UNITS:
        raise TableError(f"{where}: unknown unit {row['unit']}")
    if not owns(row["unit"], row["file"]):
        raise TableError(f"{where}: {row['file']} is not a file of {row['unit']}")
    if not row["line"].isdigit() or int(row["line"]) < 1:
        raise TableError(f"{where}: bad line number {row['line']}")
    if row["class"] not in CLASSES:
        raise TableError(f"{where}: class must be control or datapath")
    if not row["old"] or not row["new"] or row["old"] == row["new"]:
        raise TableError(f"{where}: old and new text must differ and not be empty")
    if not row["test"].strip():
        raise TableError(f"{where}: no test target")
    if not row["waiver"].strip():
        raise TableError(f"{where}: waiver must be - or a reason")


def file_patterns(unit):
    return L2_FILES.get(unit, (f"rtl/{unit}/*.v", f"rtl/{unit}/*.sv"))


def owns(unit, file):
    return any(fnmatch.fnmatchcase(file, pattern) for pattern in file_patterns(unit))


def unit_files(root, unit):
    found = set()
    for pattern in file_patterns(unit):
        found |= {os.path.relpath(path, root) for path in glob.glob(os.path.join(root, pattern))}
    return sorted(found)


def file_unit(file):
    return next((unit for unit in UNITS if owns(unit, file)), None)


def bench(unit):
    """Unit testbench that exercises the unit's RTL (dv/unit/NAME, tb_grf_NAME)."""
    return BENCHES.get(unit, unit)


def file_list(unit):
    """RTL file list of the unit, rtl/NAME.f."""
    return "l2" if unit in L2_FILES else unit


def new_text(path, seed):
    name = path.rsplit("/", 1)[-1]
    return HEADER.format(name=name, seed=seed) + "\t".join(COLUMNS) + "\n"


def locate(root, row):
    """Line of the row's old text in the tree at root: (number, None) or (None, reason).

    Edits above the line move it, and a line whose old text occurs exactly once
    in the file is the same line. A reason that starts with "gone" means the
    file or the text no longer exists."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, f"gone: {row['file']} no longer exists"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number, None
    found = [index for index, text in enumerate(lines, start=1) if text.strip() == row["old"]]
    if len(found) == 1:
        return found[0], None
    if not found:
        return None, f"gone: no line of {row['file']} holds the old text"
    return None, (f"line {number} of {row['file']} does not hold the old text, "
                  f"which is on lines {' '.join(map(str, found))}")


def draw_line(seed, rows):
    return f"# draw seed {seed}: {' '.join(row['id'] for row in rows)}\n"


def format_row(row):
    for column in COLUMNS:
        if "\t" in str(row[column]) or "\n" in str(row[column]):
            raise TableError(f"{row['id']}: {column} holds a tab or a newline")
    return "\t".join(str(row[column]) for column in COLUMNS) + "\n"
