#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TIME_LIMIT_S = 1800
PROOF_LIMIT_S = 3900
POLL_S = 0.5

# Lines that fail a bench log: a failed case as tools/check_sim_log.py reads
# it, a bench's own error line, or an error, fatal or failed assertion of
# either simulator
CASE_FAIL = re.compile(r"^FAIL (.+?)(?: \(\d+ (?:errors?|cycles)\))?\s*$")
SIM_ERROR = re.compile(r"^(ERROR|FATAL|MISMATCH)\b|^(\[\d+\] )?%(Error|Fatal)")


def load_table(path):
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def make_copy(row, build):
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns(".git", "build"))
    target = work / "rtl" / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved since the draw; take the nearest copy of it
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return None, "line gone"
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return work, ""


def builds(work):
    """The whole design elaborates with the mutant in place, so a failing test is
    a kill and not a build error."""
    result = subprocess.run(["slang", "-q", "--top", "ipk_top", "-f", "rtl/ipk.f"],
                            cwd=work, capture_output=True, text=True)
    return result.returncode == 0


def prove_equivalent(row, build):
    """An equivalent row is not run against its test: its proof that the
    mutant cannot be told from the design must pass instead."""
    command = ["make", "--no-print-directory", f"formal-eq-{row['id']}", f"BUILD={build / 'proofs'}"]
    start = time.monotonic()
    with (build / f"{row['id']}-proof.log").open("w") as log:
        proc = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > PROOF_LIMIT_S:
                stop_leaves(proc.pid)
            time.sleep(POLL_S)
    seconds = usage.ru_utime + usage.ru_stime
    if time.monotonic() - start > PROOF_LIMIT_S:
        return row["id"], "not-proved", "wall-clock time-out of the proof", seconds
    if os.waitstatus_to_exitcode(status) != 0:
        return row["id"], "not-proved", f"see {row['id']}-proof.log", seconds
    return row["id"], "proved", "equivalent", seconds


class LogWatch:
    """Reads the bench logs under a build folder as they grow and returns the
    first line that fails a run."""

    def __init__(self, folder, known):
        self.folder = folder
        self.known = known
        self.seen = {}

    def first_failure(self):
        for log in sorted(self.folder.rglob("*.log")):
            offset, rest = self.seen.get(log, (0, b""))
            try:
                with log.open("rb") as handle:
                    handle.seek(offset)
                    chunk = handle.read()
            except OSError:
                continue
            lines = (rest + chunk).split(b"\n")
            self.seen[log] = (offset + len(chunk), lines.pop())
            for raw in lines:
                line = raw.decode(errors="replace")
                case = CASE_FAIL.match(line)
                if SIM_ERROR.match(line) or (case and case.group(1) not in self.known):
                    return f"{log.relative_to(self.folder)}: {line.strip()}"
        return None


def process_tree(root):
    """Children of every process under root, read from /proc."""
    children = {}
    for entry in pathlib.Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    tree, todo = {}, [root]
    while todo:
        pid = todo.pop()
        tree[pid] = children.get(pid, [])
        todo.extend(tree[pid])
    return tree


def stop_leaves(root):
    """Ends the processes under root that have no children of their own. Their
    parents see them fail and stop in turn, and every process is reaped by its
    parent, so the processor time of the run is still counted."""
    for pid, kids in process_tree(root).items():
        if pid != root and not kids:
            try:
                os.kill(pid, signal.SIGTERM)
            except ProcessLookupError:
                pass


def run_test(row, work, known):
    """Runs the row's test in the copy and stops it at the first failing line
    of a bench log. Returns the failing line (or None), the exit status, the
    processor seconds and whether the time limit ended it."""
    command = ["make", "--no-print-directory", *row["test"].split(), "BUILD=build"]
    watch = LogWatch(work / "build", known)
    start = time.monotonic()
    failure, timed_out = None, False
    with (work / "mutant.log").open("w") as log:
        proc = subprocess.Popen(command, cwd=work, stdout=log, stderr=subprocess.STDOUT)
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if failure is None:
                failure = watch.first_failure()
            if time.monotonic() - start > TIME_LIMIT_S:
                timed_out = True
            if failure is not None or timed_out:
                stop_leaves(proc.pid)
            time.sleep(POLL_S)
    proc.returncode = os.waitstatus_to_exitcode(status)
    if failure is None:
        failure = watch.first_failure()
    return failure, proc.returncode, usage.ru_utime + usage.ru_stime, timed_out


def run_one(row, build, known, baseline):
    if row["status"] == "equivalent":
        return prove_equivalent(row, build)
    if baseline:
        work = build / f"{row['id']}-design"
        if work.exists():
            shutil.rmtree(work)
        shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns(".git", "build"))
    else:
        work, why = make_copy(row, build)
        if work is None:
            return row["id"], "not-applied", why, 0.0
        if not builds(work):
            return row["id"], "no-build", "mutated design does not elaborate", 0.0
    failure, returncode, seconds, timed_out = run_test(row, work, known)
    if baseline:
        if failure is None and returncode == 0 and not timed_out:
            return row["id"], "design-passes", "", seconds
        if failure is None and timed_out:
            failure = "wall-clock time-out"
        return row["id"], "design-fails", failure or f"exit status {returncode}", seconds
    if failure is not None:
        return row["id"], "killed", failure[:160], seconds
    if timed_out:
        return row["id"], "survived", "wall-clock time-out (not a kill)", seconds
    if returncode != 0:
        return row["id"], "killed", f"exit status {returncode}", seconds
    return row["id"], "survived", "test passed", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/ci_units.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--baseline", action="store_true",
                        help="run each row's test on the design without the mutant")
    args = parser.parse_args()

    table = ROOT / args.table
    if not table.exists():
        print(f"mutant table {args.table} missing")
        return 1
    rows = load_table(table)
    units = set((ROOT / args.units).read_text().split()) if (ROOT / args.units).exists() else set()
    selected = [r for r in rows if r["unit"] in units and r["status"] != "waived"]
    if args.only:
        selected = [r for r in rows if r["id"] in args.only]
    if args.baseline:
        tests = {}
        for row in selected:
            if row["status"] != "equivalent":
                tests.setdefault(row["test"], row)
        selected = list(tests.values())
    waived = [r for r in rows if r["unit"] in units and r["status"] == "waived"]
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Failed cases that the known-issues document lists do not kill a mutant,
    # and a survivor listed there is reported but accepted
    known_path = ROOT / "doc" / "known_issues.rst"
    known_text = known_path.read_text() if known_path.exists() else ""
    known_cases = {case for bench, case in re.findall(r"``(\w+): (.+?)``", known_text) if bench != "mutant"}
    known = set(re.findall(r"``mutant: (M\d+)``", known_text))

    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, status, why, seconds in pool.map(
                lambda r: run_one(r, build, known_cases, args.baseline), selected):
            outcome[ident] = (status, why, seconds)

    total = sum(seconds for _, _, seconds in outcome.values())
    if args.baseline:
        failed = 0
        for row in selected:
            status, why, seconds = outcome[row["id"]]
            print(f"{row['id']}\t{row['test']}\t{seconds:.0f} s\t{status}\t{why}")
            failed += status != "design-passes"
        print(f"baseline: {len(selected) - failed} tests pass on the design, {failed} fail, {total:.0f} s")
        return 0 if failed == 0 else 1

    killed = proved = survived = 0
    for row in selected:
        status, why, seconds = outcome[row["id"]]
        if status == "survived" and row["id"] in known:
            why = f"{why}; listed in the known-issues document"
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{row['test']}\t"
              f"{seconds:.0f} s\t{status}\t{why}")
        killed += status == "killed"
        proved += status == "proved"
        survived += status not in ("killed", "proved") and not (status == "survived" and row["id"] in known)
    for row in selected:
        if row["id"] in known and outcome[row["id"]][0] == "killed":
            print(f"{row['id']} is killed now; take it off the known-issues list")
            survived += 1
    for row in waived:
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\twaived\t{row['reason']}")
    if len(waived) > 2:
        print(f"{len(waived)} waivers, at most 2 allowed")
        survived += 1
    pending = len([r for r in rows if r["unit"] not in units])
    print(f"{pending} rows belong to units whose tests have not joined the set")
    print(f"mutants: {killed + proved} passed ({proved} proved equivalent), {survived} failed, "
          f"{total:.0f} s of processor time")
    return 0 if survived == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
