#!/usr/bin/env python3
# ============================================================================
# eq_report.py
# One-line summary of an eqcheck report
# ============================================================================

import json
import sys


def main():
    if len(sys.argv) != 2:
        print("usage: eq_report.py REPORT.json", file=sys.stderr)
        return 2
    path = sys.argv[1]
    try:
        with open(path) as handle:
            report = json.load(handle)
        verdict = report["verdict"]
        exit_code = report["exit_code"]
        points = report["comparison"]["compare_points_compared"]
        differences = report["comparison"]["differences_found"]
        wall = report["resources"]["wall_s"]
        memory = report["resources"]["peak_rss_mb"]
        restarted = report["resources"].get("second_start", False)
        claim = report.get("claim", "")
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"eq_report: {path} not read: {error}", file=sys.stderr)
        return 1

    # A report left by a run that was killed has no exit code
    print(f"verdict      {verdict}")
    print(f"tool exit    {'none' if exit_code is None else exit_code}")
    print(f"compared     {points} points, {differences} differences")
    print(f"wall time    {wall:.0f} s")
    # After a restart the figure covers the second start alone
    print(f"peak memory  {memory / 1024:.1f} GB{' after a restart' if restarted else ''}")
    if claim:
        print(f"claim        {claim}")
    if exit_code is None:
        print("eq_report: the run did not end by itself", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
