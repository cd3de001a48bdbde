#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TIME_LIMIT_S = 1800
PROOF_LIMIT_S = 3900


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
    try:
        result = subprocess.run(["make", "--no-print-directory", f"formal-eq-{row['id']}",
                                 f"BUILD={build / 'proofs'}"], cwd=ROOT,
                                capture_output=True, text=True, timeout=PROOF_LIMIT_S)
    except subprocess.TimeoutExpired:
        return row["id"], "not-proved", "wall-clock time-out of the proof"
    (build / f"{row['id']}-proof.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        return row["id"], "not-proved", f"see {row['id']}-proof.log"
    return row["id"], "proved", "equivalent"


def run_one(row, build):
    if row["status"] == "equivalent":
        return prove_equivalent(row, build)
    work, why = make_copy(row, build)
    if work is None:
        return row["id"], "not-applied", why
    if not builds(work):
        return row["id"], "no-build", "mutated design does not elaborate"
    try:
        result = subprocess.run(["make", row["test"], "BUILD=build"], cwd=work,
                                capture_output=True, text=True, timeout=TIME_LIMIT_S)
    except subprocess.TimeoutExpired:
        return row["id"], "survived", "wall-clock time-out (not a kill)"
    (work / "mutant.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        return row["id"], "killed", ""
    return row["id"], "survived", "test passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/ci_units.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", default=None)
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
    waived = [r for r in rows if r["unit"] in units and r["status"] == "waived"]
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, status, why in pool.map(lambda r: run_one(r, build), selected):
            outcome[ident] = (status, why)

    # A survivor listed in the known-issues document is reported but accepted
    known_path = ROOT / "doc" / "known_issues.rst"
    known = set(re.findall(r"``mutant: (M\d+)``", known_path.read_text())) if known_path.exists() else set()

    killed = proved = survived = 0
    for row in selected:
        status, why = outcome[row["id"]]
        if status == "survived" and row["id"] in known:
            why = f"{why}; listed in the known-issues document"
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{status}\t{why}")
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
    print(f"mutants: {killed + proved} passed ({proved} proved equivalent), {survived} failed")
    return 0 if survived == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
