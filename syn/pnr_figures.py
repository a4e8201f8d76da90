#!/usr/bin/env python3
# ============================================================================
# pnr_figures.py
# Sign-off figures of each laid-out block
# ============================================================================

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
UNTIMED_PORTS = {"clk", "rst_n"}

SIGNOFF_FIELDS = ["cells", "macros", "area_um2", "routed_nets", "unrouted_nets"] + [
    f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold", "setup_reg")
]


class Missing(Exception):
    pass


def read_text(path, what):
    if not os.path.isfile(path):
        raise Missing(f"no {what} ({path})")
    with open(path) as handle:
        return handle.read()


# ----------------------------------------------------------------------------
# Reports of the flow
# ----------------------------------------------------------------------------

def read_signoff(path):
    values = {}
    for line in read_text(path, "sign-off report").splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in SIGNOFF_FIELDS:
            values[words[0]] = float(words[1])
    for field in SIGNOFF_FIELDS:
        if field not in values:
            raise Missing(f"sign-off report lacks {field} ({path})")
    return values


def read_drc_count(path):
    text = read_text(path, "router DRC report")
    return len(re.findall(r"^\s*violation type:", text, flags=re.M))


# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

def netlist_ports(path, top):
    """Every bit of every port of the top, as the constraints name them."""
    text = read_text(path, "routed netlist")
    match = re.search(r"\bmodule\s+" + re.escape(top) + r"\b(.*?)\bendmodule", text, flags=re.S)
    if not match:
        raise Missing(f"routed netlist has no module {top} ({path})")
    bits = []
    for msb, lsb, name in re.findall(r"^\s*(?:input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;",
                                     match.group(1), flags=re.M):
        if msb == "":
            bits.append(name)
            continue
        low, high = sorted((int(msb), int(lsb)))
        bits.extend(f"{name}[{index}]" for index in range(low, high + 1))
    if not bits:
        raise Missing(f"routed netlist declares no port of {top} ({path})")
    return bits


def port_delays(path):
    """Ports with a maximum and with a minimum delay in the final constraints."""
    text = read_text(path, "final constraints")
    found = {"max": set(), "min": set()}
    for line in text.splitlines():
        match = re.match(r"^set_(?:input|output)_delay\s.*\[get_ports\s+(\{[^}]*\}|\S+)\]\s*$", line)
        if not match:
            continue
        words = line.split()
        kinds = [kind for kind in ("max", "min") if f"-{kind}" in words] or ["max", "min"]
        for kind in kinds:
            found[kind].update(match.group(1).strip("{}").split())
    if not found["max"] and not found["min"]:
        raise Missing(f"final constraints set no port delay ({path})")
    return found


def unbudgeted_ports(sdc_path, ports):
    """Ports but the clock and the reset without both a maximum and a minimum delay."""
    found = port_delays(sdc_path)
    return [port for port in ports
            if port.split("[")[0] not in UNTIMED_PORTS
            and (port not in found["max"] or port not in found["min"])]


# ----------------------------------------------------------------------------
# Figures of one block
# ----------------------------------------------------------------------------

def block_figures(folder, block, equivalence):
    top = f"grf_{block}"
    base = os.path.join(folder, block)
    results = os.path.join(base, "results", "asap7", block, "base")
    reports = os.path.join(base, "reports", "asap7", block, "base")

    figures = read_signoff(os.path.join(reports, "6_grf_signoff.rpt"))
    figures["drc"] = read_drc_count(os.path.join(reports, "5_route_drc.rpt"))
    ports = netlist_ports(os.path.join(results, "6_final.v"), top)
    figures["unbudgeted"] = unbudgeted_ports(os.path.join(results, "6_1_fill.sdc"), ports)

    failures = []
    if figures["unrouted_nets"] > 0:
        failures.append(f"{int(figures['unrouted_nets'])} unrouted nets")
    if figures["drc"] > 0:
        failures.append(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{check}_slack_{corner}"]
            if slack < 0:
                failures.append(f"{check} {slack:.1f} ps at {corner}")
    if figures["unbudgeted"]:
        failures.append(f"{len(figures['unbudgeted'])} ports without min and max delay "
                        f"({' '.join(figures['unbudgeted'][:4])})")

    figures["equivalence"] = "-"
    if equivalence:
        status_text = read_text(os.path.join(base, "eq", "status"), "equivalence result").strip()
        if not status_text.isdigit():
            raise Missing(f"equivalence result not understood: {status_text}")
        status = int(status_text)
        figures["equivalence"] = "proved" if status == 0 else f"exit {status}"
        if status != 0:
            failures.append(f"equivalence exit {status}")
    figures["failures"] = failures
    return figures


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Prints the sign-off figures of each block.")
    parser.add_argument("--dir", required=True, help="layout folder of make pnr")
    parser.add_argument("--blocks", nargs="+", required=True)
    parser.add_argument("--equivalence", action="store_true",
                        help="also read the result of make eq")
    arguments = parser.parse_args()

    header = (f"{'block':<7} {'cells':>8} {'macros':>6} {'area um2':>10} "
              f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} "
              f"{'reg WC':>8} {'routed':>8} {'unrouted':>8} {'DRC':>5} {'equivalence':>11}  result")
    print(header)
    problems = []
    for block in arguments.blocks:
        try:
            figures = block_figures(arguments.dir, block, arguments.equivalence)
        except (Missing, ValueError) as error:
            print(f"{block:<7} missing: {error}")
            problems.append(block)
            continue
        result = "pass" if not figures["failures"] else "FAIL: " + ", ".join(figures["failures"])
        print(f"{block:<7} {int(figures['cells']):>8} {int(figures['macros']):>6} "
              f"{figures['area_um2']:>10.1f} "
              f"{figures['setup_slack_WC']:>9.1f} {figures['hold_slack_WC']:>8.1f} "
              f"{figures['setup_slack_BC']:>9.1f} {figures['hold_slack_BC']:>8.1f} "
              f"{figures['setup_reg_slack_WC']:>8.1f} {int(figures['routed_nets']):>8} {int(figures['unrouted_nets']):>8} "
              f"{figures['drc']:>5} {figures['equivalence']:>11}  {result}")
        if figures["failures"]:
            problems.append(block)
    print("Slacks in ps, worst over the block. Every port but clk and rst_n has its own "
          "maximum and minimum delay. reg WC is the worst setup slack between registers "
          "at WC, apart from the port budgets.")
    if problems:
        print(f"pnr_figures: failed {' '.join(problems)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
