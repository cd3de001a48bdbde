#!/usr/bin/env python3
# =============================================================================
# check_sim_log.py : judge a bench log against the known-issues list
# =============================================================================
"""A run passes when the bench printed its closing line and every failed case is
listed in the known-issues document as ``BENCH: CASE``. A listed case that now
passes fails the run, so the list is kept current."""

import argparse
import pathlib
import re
import sys

CLOSING = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$")
CASE = re.compile(r"^(PASS|FAIL) (.+?)(?: \(\d+ (?:errors?|cycles)\))?\s*$")
# Message prefixes for $error, $fatal and failed assertions, of the simulator
# and of the Verilator builds that stand in for it under coverage
SIM_ERROR = re.compile(r"^(ERROR|FATAL):|^(\[\d+\] )?%(Error|Fatal)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--bench", required=True)
    parser.add_argument("--rc", type=int, required=True)
    parser.add_argument("--known", default="doc/known_issues.rst")
    args = parser.parse_args()

    log = pathlib.Path(args.log)
    if not log.exists():
        print(f"{args.bench}: no log {log}")
        return 1
    lines = log.read_text(errors="replace").splitlines()
    closing = [CLOSING.match(line) for line in lines]
    closing = [m for m in closing if m]
    if not closing:
        print("\n".join(lines[-40:]))
        print(f"{args.bench}: no closing line, the run did not finish")
        return 1
    passed, failed = int(closing[-1].group(1)), int(closing[-1].group(2))
    if passed + failed == 0:
        print(f"{args.bench}: the run checked nothing")
        return 1

    known_text = pathlib.Path(args.known).read_text() if pathlib.Path(args.known).exists() else ""
    known = set(re.findall(r"``" + re.escape(args.bench) + r": (.+?)``", known_text))

    failures, passes = [], []
    for line in lines:
        match = CASE.match(line)
        if match:
            (failures if match.group(1) == "FAIL" else passes).append(match.group(2))

    unknown = [f for f in failures if f not in known]
    stale = [p for p in passes if p in known]
    errors = [line for line in lines if SIM_ERROR.match(line)]

    ok = True
    if failed != len(failures) or unknown:
        ok = False
        for name in unknown:
            print(f"{args.bench}: FAIL {name} (not in the known-issues list)")
        if failed != len(failures):
            print(f"{args.bench}: {failed} failed but {len(failures)} failed cases named")
    if stale:
        ok = False
        for name in stale:
            print(f"{args.bench}: {name} passes now; take it off the known-issues list")
    if args.rc != 0 and not failures:
        ok = False
        print("\n".join(errors[:20]))
        print(f"{args.bench}: the run ended with an error")
    if not ok:
        print("\n".join(lines[-20:]))
        return 1
    for name in failures:
        print(f"{args.bench}: known failure: {name}")
    print(f"{args.bench}: {passed} passed, {failed} failed ({len(failures)} known)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
