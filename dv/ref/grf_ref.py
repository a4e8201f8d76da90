#!/usr/bin/env python3
# ------------------------------------------------------------------------------
# grf_ref.py
# Memory-model reference: enumerate, check and classify
# ------------------------------------------------------------------------------

import argparse
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import axioms
import candidates
import litmus
import memorder
import tracecheck

ENGINES = {"candidates": candidates.enumerate_outcomes,
           "order": memorder.enumerate_outcomes}

EXIT_PASS = 0
EXIT_VIOLATION = 1
EXIT_ERROR = 2


class UsageError(Exception):
    pass


# ------------------------------------------------------------------------------
# Commands
# ------------------------------------------------------------------------------

def command_enumerate(arguments):
    test = litmus.parse(arguments.litmus)
    outcomes = sorted(ENGINES[arguments.engine](test, arguments.model))
    matching = [outcome for outcome in outcomes if test.matches(outcome)]
    print("%s %s: %d outcomes" % (test.name, arguments.model, len(outcomes)))
    for outcome in outcomes:
        mark = "  matches" if outcome in matching else ""
        print("  %s%s" % (test.format(outcome), mark))
    holds = {"exists": bool(matching),
             "~exists": not matching,
             "forall": len(matching) == len(outcomes)}[test.quantifier]
    print("condition %s %s: %s, %d of %d outcomes match, condition %s" % (
        test.quantifier, test.condition_text,
        "allowed" if matching else "forbidden", len(matching), len(outcomes),
        "holds" if holds else "fails"))
    return EXIT_PASS


def command_check(arguments):
    trace = tracecheck.parse(arguments.trace)
    violation = tracecheck.check(trace, arguments.model)
    count = len(trace.events)
    if violation is None:
        print("%s: %d events, legal under %s" % (arguments.trace, count, arguments.model))
        return EXIT_PASS
    print("%s: %d events, illegal under %s" % (arguments.trace, count, arguments.model))
    print(violation.describe(trace.events))
    return EXIT_VIOLATION


def command_outcome(arguments):
    test = litmus.parse(arguments.litmus)
    runs = _final_states(arguments.final_state, test)
    outcomes = ENGINES[arguments.engine](test, arguments.model)
    forbidden = 0
    for number, state in runs:
        columns = [test.keys.index(key) for key in state]
        wanted = tuple(state.values())
        allowed = any(tuple(outcome[column] for column in columns) == wanted
                      for outcome in outcomes)
        forbidden += not allowed
        print("line %d: %s: %s" % (number, " ".join(
            "%s=%d" % item for item in state.items()),
            "allowed" if allowed else "forbidden"))
    print("%s %s: %d runs, %d forbidden" % (test.name, arguments.model, len(runs), forbidden))
    return EXIT_VIOLATION if forbidden else EXIT_PASS


def _final_states(path, test):
    runs = []
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number, raw in enumerate(lines, 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        state = {}
        for item in line.split():
            key, equals, value = item.partition("=")
            if not equals or key not in test.keys:
                raise UsageError("%s:%d: '%s' names nothing that %s writes" % (
                    path, number, item, test.name))
            if key in state:
                raise UsageError("%s:%d: '%s' given twice" % (path, number, key))
            try:
                state[key] = int(value, 0) & litmus.MASK
            except ValueError:
                raise UsageError("%s:%d: bad value '%s'" % (path, number, value)) from None
        runs.append((number, state))
    if not runs:
        raise UsageError("%s: no final state" % path)
    return runs


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(prog="grf_ref.py")
    commands = parser.add_subparsers(dest="command", required=True)

    listing = commands.add_parser("enumerate", help="allowed outcomes of a litmus test")
    listing.add_argument("litmus")
    checking = commands.add_parser("check", help="legal global order of a run trace")
    checking.add_argument("trace")
    classing = commands.add_parser("outcome", help="classify final states of litmus runs")
    classing.add_argument("litmus")
    classing.add_argument("final_state")
    for command in (listing, checking, classing):
        command.add_argument("--model", choices=axioms.MODELS, required=True)
    for command in (listing, classing):
        command.add_argument("--engine", choices=sorted(ENGINES), default="candidates")

    arguments = parser.parse_args(argv)
    handlers = {"enumerate": command_enumerate, "check": command_check,
                "outcome": command_outcome}
    try:
        return handlers[arguments.command](arguments)
    except (litmus.LitmusError, tracecheck.TraceError, UsageError, OSError) as error:
        print("error: %s" % error, file=sys.stderr)
        return EXIT_ERROR


if __name__ == "__main__":
    sys.exit(main())
