#!/usr/bin/env python3
# ============================================================================
# pnr_figures.py
# Sign-off figures of a laid-out block
# ============================================================================

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
UNTIMED_PORTS = {"clk", "rst_n"}
FIELDS = ["cells", "macros", "area_um2", "utilization", "routed_nets", "unrouted_nets"] + [
    f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold")]


class Missing(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise Missing(f"no {path}")
    with open(path) as handle:
        return handle.read()


def port_bits(netlist, top):
    match = re.search(rf"\bmodule\s+{top}\b(.*?)\bendmodule", read_text(netlist), flags=re.S)
    if not match:
        raise Missing(f"no module {top} in {netlist}")
    bits = []
    for msb, lsb, name in re.findall(r"^\s*(?:input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;",
                                     match.group(1), flags=re.M):
        if not msb:
            bits.append(name)
        else:
            low, high = sorted((int(msb), int(lsb)))
            bits += [f"{name}[{index}]" for index in range(low, high + 1)]
    return bits


# Ports but clk and rst_n that lack a maximum or a minimum delay
def unbudgeted_ports(sdc, ports):
    found = {"max": set(), "min": set()}
    for line in read_text(sdc).splitlines():
        match = re.match(r"^set_(?:input|output)_delay\s.*\[get_ports\s+(\{[^}]*\}|\S+)\]\s*$", line)
        if match:
            for kind in [kind for kind in found if f"-{kind}" in line.split()] or list(found):
                found[kind].update(match.group(1).strip("{}").split())
    return [port for port in ports if port.split("[")[0] not in UNTIMED_PORTS
            and not (port in found["max"] and port in found["min"])]


def block_figures(folder, block, equivalence):
    top = f"grf_{block}"
    results = os.path.join(folder, block, "results", "asap7", block, "base")
    reports = os.path.join(folder, block, "reports", "asap7", block, "base")

    figures = {}
    for line in read_text(os.path.join(reports, "6_grf_signoff.rpt")).splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in FIELDS:
            figures[words[0]] = float(words[1])
    lacking = [field for field in FIELDS if field not in figures]
    if lacking:
        raise Missing(f"sign-off report lacks {' '.join(lacking)}")
    drc = read_text(os.path.join(reports, "5_route_drc.rpt"))
    figures["drc"] = len(re.findall(r"^\s*violation type:", drc, flags=re.M))
    ports = port_bits(os.path.join(results, "6_final.v"), top)
    unbudgeted = unbudgeted_ports(os.path.join(results, "6_1_fill.sdc"), ports)

    failures = []
    if not ports:
        failures.append("no port in the routed netlist")
    if figures["unrouted_nets"] > 0:
        failures.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["drc"] > 0:
        failures.append(f"{figures['drc']} DRC violations")
    for name in FIELDS[6:]:
        if figures[name] < 0:
            failures.append(f"{name} {figures[name]:.1f} ps")
    if unbudgeted:
        failures.append(f"{len(unbudgeted)} ports without a max and a min delay ({' '.join(unbudgeted[:4])})")
    if equivalence:
        status = read_text(os.path.join(folder, block, "eq", "status")).strip()
        if status != "0":
            failures.append(f"equivalence exit {status}")
    return figures, failures


def main():
    parser = argparse.ArgumentParser(description="Prints the sign-off figures of laid-out blocks.")
    parser.add_argument("--dir", required=True, help="layout folder of make pnr")
    parser.add_argument("--blocks", nargs="+", required=True)
    parser.add_argument("--equivalence", action="store_true", help="also read the result of make eq")
    arguments = parser.parse_args()

    print(f"{'block':<6} {'cells':>7} {'macros':>6} {'area um2':>9} {'util':>5} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'routed':>7} {'DRC':>4}  result")
    failed = []
    for block in arguments.blocks:
        try:
            figures, failures = block_figures(arguments.dir, block, arguments.equivalence)
        except Missing as error:
            print(f"{block:<6} missing: {error}")
            failed.append(block)
            continue
        print(f"{block:<6} {figures['cells']:>7.0f} {figures['macros']:>6.0f} {figures['area_um2']:>9.1f} "
              f"{figures['utilization']:>5.1f} {figures['setup_slack_WC']:>9.1f} {figures['hold_slack_WC']:>8.1f} "
              f"{figures['setup_slack_BC']:>9.1f} {figures['hold_slack_BC']:>8.1f} "
              f"{figures['routed_nets']:>7.0f} {figures['drc']:>4}  {'; '.join(failures) or 'pass'}")
        if failures:
            failed.append(block)
    print("Slack in ps, worst over the block. Utilization in percent of the core, macros included.")
    if failed:
        print(f"pnr_figures: failed {' '.join(failed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
