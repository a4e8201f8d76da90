#!/usr/bin/env python3
# ============================================================================
# unit_budgets.py
# Port budgets of each unit synthesized alone
# ============================================================================

import argparse
import fnmatch
import json
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))

# Arrival of a signal that leaves its unit straight from a register, as a
# fraction of the period: clock to output and the wire to the next unit.
REGISTER_FRACTION = 0.15

# A signal with logic behind it gets half the cycle on each side.
LOGIC_FRACTION = 0.50

MIN_FRACTION = 0.02

FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
    "$sdffce", "$dffsr", "$dffsre",
}

CLOCK_PORT = "clk"
RESET_PORT = "rst_n"


def fail(text):
    print(f"unit_budgets: {text}", file=sys.stderr)
    sys.exit(1)


def read(path):
    with open(os.path.join(ROOT, path)) as handle:
        return handle.read()


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


# ----------------------------------------------------------------------------
# Top-level constraints
# ----------------------------------------------------------------------------

def tcl_list(text):
    """Splits one level of a Tcl list into its words, braces kept whole."""
    words = []
    index = 0
    while index < len(text):
        if text[index].isspace():
            index += 1
            continue
        if text[index] == "{":
            depth = 0
            for end in range(index, len(text)):
                depth += {"{": 1, "}": -1}.get(text[end], 0)
                if depth == 0:
                    break
            else:
                fail("unbalanced braces in the SDC budget table")
            words.append(text[index + 1:end])
            index = end + 1
        else:
            end = index
            while end < len(text) and not text[end].isspace():
                end += 1
            words.append(text[index:end])
            index = end
    return words


def tcl_block(text, name):
    match = re.search(r"^set\s+" + name + r"\s+\{", text, flags=re.M)
    if not match:
        fail(f"the SDC sets no {name}")
    start = match.end() - 1
    depth = 0
    for end in range(start, len(text)):
        depth += {"{": 1, "}": -1}.get(text[end], 0)
        if depth == 0:
            return text[start + 1:end]
    fail(f"unbalanced braces after {name}")


def tcl_scalar(text, name):
    match = re.search(r"^set\s+" + name + r"\s+(\S+)\s*$", text, flags=re.M)
    if not match:
        fail(f"the SDC sets no {name}")
    return match.group(1)


def read_top_constraints(path):
    text = read(path)
    lines = [line for line in text.splitlines() if not line.lstrip().startswith("#")]
    text = "\n".join(lines)
    groups = []
    for entry in tcl_list(tcl_block(text, "port_budgets")):
        words = tcl_list(entry)
        if len(words) != 5 or words[1] not in ("in", "out"):
            fail(f"budget entry not understood: {entry}")
        groups.append({
            "name": words[0],
            "direction": words[1],
            "max": float(words[2]),
            "min": float(words[3]),
            "patterns": tcl_list(words[4]),
        })
    driving = re.search(r"^set_driving_cell\s.*$", text, flags=re.M)
    if not driving:
        fail("the SDC sets no driving cell")
    return {
        "period": tcl_scalar(text, "clk_period"),
        "uncertainty": tcl_scalar(text, "clk_uncertainty"),
        "load": tcl_scalar(text, "port_load"),
        "driving": driving.group(0),
        "groups": groups,
    }


# ----------------------------------------------------------------------------
# Top-level connections
# ----------------------------------------------------------------------------

def read_top(path):
    text = strip_comments(read(path))
    header = re.search(r"\bmodule\s+(\w+)\s*\((.*?)\);", text, flags=re.S)
    if not header:
        fail(f"{path}: no module header")
    body = text[header.end():]

    ports = {}
    for direction, names in re.findall(
            r"^\s*(input|output)\b(?:\s+(?:wire|reg))?(?:\s*\[[^\]]*\])?\s*([\w\s,]+);",
            body, flags=re.M):
        for name in names.split(","):
            ports[name.strip()] = "in" if direction == "input" else "out"
    for name in re.findall(r"\w+", header.group(2)):
        if name not in ports:
            fail(f"{path}: port {name} has no declaration")

    registers = set()
    for names in re.findall(r"^\s*reg\b(?:\s*\[[^\]]*\])?\s*([\w\s,]+);", body, flags=re.M):
        registers.update(name.strip() for name in names.split(","))
    assigned = set(re.findall(r"^\s*assign\s+(\w+)", body, flags=re.M))

    # Nets that the top's own logic reads or writes
    glue = re.sub(r"^\s*\w+\s+u_\w+\s*\(.*?\);", "", body, flags=re.S | re.M)
    glue = re.sub(r"^\s*(input|output|wire|reg)\b[^;]*;", "", glue, flags=re.M)
    glue_nets = set(re.findall(r"\b[A-Za-z_]\w*\b", glue))

    instances = []
    for module, instance, connections in re.findall(
            r"^\s*(\w+)\s+(u_\w+)\s*\((.*?)\);", body, flags=re.S | re.M):
        pins = {}
        for pin, net in re.findall(r"\.(\w+)\s*\(([^()]*)\)", connections):
            net = net.strip()
            if not re.fullmatch(r"\w+", net):
                fail(f"{path}: {instance}.{pin} is connected to '{net}', not to a net")
            pins[pin] = net
        instances.append({"module": module, "name": instance, "pins": pins})
    if not instances:
        fail(f"{path}: no instance found")
    return {"ports": ports, "registers": registers, "assigned": assigned,
            "glue": glue_nets, "instances": instances}


def group_of(constraints, port, direction):
    found = [group for group in constraints["groups"]
             if group["direction"] == direction
             and any(fnmatch.fnmatchcase(port, pattern) for pattern in group["patterns"])]
    if len(found) != 1:
        names = [group["name"] for group in found]
        fail(f"top port {port} ({direction}) is in {len(found)} budget groups {names}")
    return found[0]


# ----------------------------------------------------------------------------
# Registered unit outputs
# ----------------------------------------------------------------------------

def macro_stubs(folder):
    """Empty modules with the ports of the macro and clock-gate models."""
    text = []
    macros = os.path.join(ROOT, "dv", "macros")
    for name in sorted(os.listdir(macros)):
        if not name.endswith(".v") or name.startswith("grf_"):
            continue
        with open(os.path.join(macros, name)) as handle:
            header = re.search(r"^module\b.*?\);", handle.read(), flags=re.S | re.M)
        if not header:
            fail(f"dv/macros/{name}: no module header")
        text.append(header.group(0) + "\nendmodule\n")
    path = os.path.join(folder, "macro_stubs.v")
    with open(path, "w") as handle:
        handle.write("\n".join(text))
    return path


def unit_outputs(unit, folder, stubs):
    """Direction of every port of grf_<unit>, and whether each output is
    driven straight from a register in every bit."""
    top = f"grf_{unit}"
    netlist = os.path.join(folder, f"{unit}.json")
    script = (f"read_slang -DSYNTHESIS --empty-blackboxes -f rtl/{unit}.f {stubs} --top {top}; "
              f"hierarchy -top {top}; proc; flatten; opt_clean; write_json {netlist}")
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, capture_output=True,
                            text=True, env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0:
        fail(f"reading grf_{unit} failed:\n{result.stdout}{result.stderr}")
    with open(netlist) as handle:
        module = json.load(handle)["modules"][top]

    flop_bits = set()
    for cell in module["cells"].values():
        if cell["type"] in FLOP_TYPES:
            flop_bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))

    directions = {}
    registered = {}
    for name, port in module["ports"].items():
        directions[name] = "in" if port["direction"] == "input" else "out"
        if port["direction"] == "output":
            registered[name] = all(bit in flop_bits for bit in port["bits"])
    return directions, registered


# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------

def unit_budgets(constraints, top, unit_info):
    """Budget of every port of every unit: port, direction, max, min, reason."""
    drivers = {}
    readers = {}
    for instance in top["instances"]:
        info = unit_info.get(instance["name"])
        for pin, net in instance["pins"].items():
            if info is None or pin not in info["directions"]:
                continue
            if info["directions"][pin] == "out":
                drivers[net] = (instance["name"], pin)
            else:
                readers.setdefault(net, []).append(instance["name"])

    budgets = {}
    for instance in top["instances"]:
        info = unit_info.get(instance["name"])
        if info is None:
            continue
        rows = []
        for pin in sorted(info["directions"], key=list(instance["pins"]).index):
            direction = info["directions"][pin]
            net = instance["pins"][pin]
            if pin in (CLOCK_PORT, RESET_PORT):
                continue

            if direction == "in":
                if top["ports"].get(net) == "in":
                    group = group_of(constraints, net, "in")
                    rows.append((pin, "in", group["max"], group["min"], group["name"]))
                elif net in drivers:
                    source, source_pin = drivers[net]
                    flopped = unit_info[source]["registered"][source_pin]
                    fraction = REGISTER_FRACTION if flopped else LOGIC_FRACTION
                    kind = "reg" if flopped else "logic"
                    rows.append((pin, "in", fraction, MIN_FRACTION, f"{source}.{kind}"))
                elif net in top["registers"] and net not in top["assigned"]:
                    rows.append((pin, "in", REGISTER_FRACTION, MIN_FRACTION, "top.reg"))
                else:
                    rows.append((pin, "in", LOGIC_FRACTION, MIN_FRACTION, "top.logic"))
                continue

            choices = []
            if top["ports"].get(net) == "out":
                group = group_of(constraints, net, "out")
                choices.append((group["max"], group["min"], group["name"]))
            if readers.get(net) or net in top["glue"]:
                if info["registered"][pin]:
                    choices.append((1.0 - REGISTER_FRACTION, MIN_FRACTION, "reg"))
                else:
                    choices.append((LOGIC_FRACTION, MIN_FRACTION, "logic"))
            if not choices:
                choices.append((LOGIC_FRACTION, MIN_FRACTION, "unread"))
            fraction, minimum, reason = max(choices)
            rows.append((pin, "out", fraction, minimum, reason))
        budgets[instance["module"]] = rows
    return budgets


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

RULE = "# " + "=" * 76
SECTION = "# " + "-" * 76


def unit_sdc(module, rows, constraints):
    width = max(len(row[0]) for row in rows) + 2
    lines = [
        RULE,
        f"# {module}.sdc",
        f"# Budgets of {module} alone, generated by syn/unit_budgets.py",
        RULE,
        "",
        SECTION,
        "# Clock",
        SECTION,
        "",
        f"set clk_period      {constraints['period']}",
        f"set clk_uncertainty {constraints['uncertainty']}",
        "",
        "create_clock -name clk -period $clk_period [get_ports clk]",
        "set_clock_uncertainty $clk_uncertainty [get_clocks clk]",
        "",
        SECTION,
        "# Port budgets",
        SECTION,
        "",
        f"#   {'port'.ljust(width)}dir  max   min   source or sink",
        "set port_budgets {",
    ]
    for pin, direction, maximum, minimum, reason in rows:
        lines.append(f"  {{{pin.ljust(width)}{direction.ljust(5)}{maximum:<6.2f}{minimum:<6.2f}{reason}}}")
    lines += [
        "}",
        "",
        "foreach budget $port_budgets {",
        "  lassign $budget port direction max_fraction min_fraction",
        "  set max_delay [expr {$max_fraction * $clk_period}]",
        "  set min_delay [expr {$min_fraction * $clk_period}]",
        "  if {$direction eq \"in\"} {",
        "    set_input_delay -max $max_delay -clock clk [get_ports $port]",
        "    set_input_delay -min $min_delay -clock clk [get_ports $port]",
        "  } else {",
        "    set_output_delay -max $max_delay -clock clk [get_ports $port]",
        "    set_output_delay -min $min_delay -clock clk [get_ports $port]",
        "  }",
        "}",
        "",
        SECTION,
        "# Port loads",
        SECTION,
        "",
        f"set port_load {constraints['load']}",
        "",
        constraints["driving"],
        "set_load $port_load [all_outputs]",
        "",
        SECTION,
        "# Exceptions",
        SECTION,
        "",
        "# rst_n of a unit is the release of the reset synchronizer of the top, so",
        "# its recovery checks are timed only when the top is synthesized.",
        "set_false_path -from [get_ports rst_n]",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="Writes the port budgets of each unit.")
    parser.add_argument("--sdc", default="syn/grf_top.sdc")
    parser.add_argument("--top", default="rtl/grf_top.v")
    parser.add_argument("--out", default="syn/units")
    parser.add_argument("--check", action="store_true",
                        help="compare with the files in --out instead of writing them")
    arguments = parser.parse_args()

    constraints = read_top_constraints(arguments.sdc)
    top = read_top(arguments.top)
    for port, direction in top["ports"].items():
        if port not in (CLOCK_PORT, RESET_PORT):
            group_of(constraints, port, direction)

    unit_info = {}
    with tempfile.TemporaryDirectory() as folder:
        stubs = macro_stubs(folder)
        for instance in top["instances"]:
            unit = re.sub(r"^grf_", "", instance["module"])
            if not os.path.exists(os.path.join(ROOT, "rtl", f"{unit}.f")):
                continue
            directions, registered = unit_outputs(unit, folder, stubs)
            missing = set(directions) ^ set(instance["pins"])
            if missing:
                fail(f"{instance['name']}: ports and connections differ in {sorted(missing)}")
            unit_info[instance["name"]] = {"directions": directions, "registered": registered}

    stale = []
    for module, rows in unit_budgets(constraints, top, unit_info).items():
        path = os.path.join(ROOT, arguments.out, f"{module}.sdc")
        text = unit_sdc(module, rows, constraints)
        if arguments.check:
            if not os.path.exists(path) or read(path) != text:
                stale.append(path)
            continue
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "w") as handle:
            handle.write(text)
    if stale:
        fail("out of date, run make synth-budgets: " + " ".join(stale))


if __name__ == "__main__":
    main()
