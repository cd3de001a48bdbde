#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage report of the RTL
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# Unit of a file, by the word after ipk_ where it is not the unit's own name
UNIT_WORDS = {
    "host": "regs",
    "rot": "regs",
    "reg": "regs",
    "wrr": "qmgr",
    "mul64": "mont",
    "ucode": "seq",
    "ram": "common",
    "pkg": "common",
}

def fail(message):
    print(f"error: {message}")
    print("coverage FAIL")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def parse_lines(spec, default):
    if not spec:
        return [default]
    lines = []
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, rtl):
    """Sum the counts of each point over instances and benches."""
    points = defaultdict(int)
    spans = {}
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            source = fields.get("f", "")
            if not (source.startswith(rtl + "/") and source.endswith(".sv")):
                continue
            if "/" in source[len(rtl) + 1:]:
                continue
            line = int(fields["l"])
            key = (source, line, int(fields.get("n", 0)), fields["t"], fields["o"])
            points[key] += int(match.group(2))
            spans[key] = parse_lines(fields.get("S"), line)
    return points, spans


def is_branch(key):
    kind, comment = key[3], key[4]
    return kind == "branch" or (kind == "line" and comment == "case")


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Each entry is FILE | PATTERN | REASON, PATTERN being * for the whole file."""
    entries = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split(" | ", 2)]
        if len(fields) != 3 or not all(fields):
            fail(f"{path}:{number}: expected FILE | PATTERN | REASON")
        try:
            pattern = None if fields[1] == "*" else re.compile(fields[1])
        except re.error as error:
            fail(f"{path}:{number}: {error}")
        entries.append({"file": fields[0], "text": fields[1], "pattern": pattern,
                        "reason": fields[2], "where": f"{path}:{number}", "used": 0})
    return entries


def excluded_lines(entries, sources):
    """Map each file to the line numbers its exclusions cover."""
    lines = defaultdict(set)
    for entry in entries:
        source = sources.get(entry["file"])
        if source is None:
            continue
        for number, text in enumerate(source, 1):
            if entry["pattern"] is None or entry["pattern"].search(text):
                lines[entry["file"]].add(number)
                entry["used"] += 1
    return lines


# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------
def run_lines(build, name):
    """Lines of the runner's build or run list, split into fields."""
    listing = Path(build) / "data" / name
    if not listing.exists():
        return []
    return [line.split() for line in listing.read_text().splitlines() if line.strip()]


def seconds(field):
    return int(field.partition("=")[2].rstrip("s"))


def run_label(top, plusargs):
    """Name of a run that holds in any build folder: the bench, then the
    folder and stem of each file that the run was given."""
    files = [Path(arg.partition("=")[2]) for arg in plusargs if "=" in arg and "/" in arg]
    return " ".join([top] + [f"{path.parent.name}/{path.stem}" for path in files])


# -----------------------------------------------------------------------------
# Cover points of the verification plan
# -----------------------------------------------------------------------------
def plan_cover_points(plan):
    """Rows of the list table under the plan's Cover points heading, each as
    the point, its scripts in the run of check and its long-set scripts."""
    text = Path(plan).read_text().splitlines()
    if "Cover points" not in text:
        fail(f"{plan}: no Cover points section")
    start = text.index("Cover points") + 2
    end = next((index - 1 for index in range(start + 1, len(text))
                if re.match(r"^=+$", text[index])), len(text))
    rows = []
    for line in text[start:end]:
        row = re.match(r"^   \* - (.*)$", line)
        cell = re.match(r"^     -(?: (.*))?$", line)
        more = re.match(r"^       (\S.*)$", line)
        if row:
            rows.append([row.group(1)])
        elif cell and rows:
            rows[-1].append(cell.group(1) or "")
        elif more and rows:
            rows[-1][-1] += " " + more.group(1)
    rows = [row for row in rows if row[0] != "Cover point"]
    if not rows or any(len(row) != 3 for row in rows):
        fail(f"{plan}: cover point table not understood, three cells a row expected")
    points = []
    for point, scripts, long_scripts in rows:
        split = [[name.strip() for name in cell.split(",") if name.strip()]
                 for cell in (scripts, long_scripts)]
        if not split[0] and not split[1]:
            fail(f"{plan}: cover point '{point}' names no script")
        points.append((point, split[0], split[1]))
    return points


def scripts_in_run(listing):
    """Test names of the scripts that the top-level runs were given."""
    names = set()
    listing = Path(listing)
    if listing.exists():
        for script in listing.read_text().split():
            if Path(script).exists():
                names.update(re.findall(r"^TEST\s+(\S+)", Path(script).read_text(), re.M))
    return names


def known_scripts(folder):
    """Test names of every committed script, the long set included."""
    names = set()
    for script in sorted(Path(folder).glob("*.txt")):
        names.update(re.findall(r"^TEST\s+(\S+)", script.read_text(), re.M))
    return names


def script_results(folder):
    results = {}
    for log in sorted(Path(folder).glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = re.match(r"^(PASS|FAIL) (\S+)", line)
            if match:
                results[match.group(2)] = match.group(1)
    return results


def known_failures(path):
    """Top-level cases that the known-issues list names as failing."""
    text = Path(path).read_text() if Path(path).exists() else ""
    return set(re.findall(r"``tb_top: ([a-z0-9_]+)``", text))


def script_state(script, listed, results, known):
    if script in results:
        return results[script]
    if script not in known:
        return "MISSING"
    if script in listed:
        return "NO RESULT"
    return "NOT RUN"


def cover_state(states, scripts, failing):
    """A point is met when every script passed. A miss that the known-issues
    list names as a failing case leaves the point unmet but listed, and any
    other miss fails it."""
    if all(state == "PASS" for state in states):
        return "MET"
    for script, state in zip(scripts, states):
        if state == "PASS" or (state == "FAIL" and script in failing):
            continue
        return "UNMET"
    return "LISTED"


# -----------------------------------------------------------------------------
# Points that each run adds
# -----------------------------------------------------------------------------
def rank_runs(build, runs, rtl, skipped):
    """Print the points that each run reaches and that no other run reaches,
    and the cheapest set of runs found that reaches every point of all runs.
    Runs with points of their own come first, then the run that adds most
    points per processor second, until nothing is left. A run of the set that
    the later ones made redundant is dropped again."""
    reached = {}
    for name, top, _, _, _, _, cpu, *plusargs in runs:
        path = Path(build) / "data" / f"{name}.dat"
        if not path.exists():
            continue
        points, _ = read_points(path, rtl)
        keys = {key for key, count in points.items()
                if count and key[1] not in skipped[key[0]] and (key[3] == "line" or is_branch(key))}
        label = run_label(top, plusargs)
        reached[label if label not in reached else f"{label} {name}"] = (seconds(cpu), keys)
    holders = defaultdict(int)
    for _, keys in reached.values():
        for key in keys:
            holders[key] += 1
    alone = {label: sum(1 for key in keys if holders[key] == 1)
             for label, (_, keys) in reached.items()}

    # Cheapest complete set
    chosen = [label for label in reached if alone[label]]
    covered = set().union(*(reached[label][1] for label in chosen)) if chosen else set()
    left = [label for label in reached if label not in chosen]
    while len(covered) < len(holders):
        best = max(left, key=lambda label: len(reached[label][1] - covered) / max(reached[label][0], 1))
        chosen.append(best)
        left.remove(best)
        covered |= reached[best][1]
    for label in reversed(chosen[:]):
        rest = [other for other in chosen if other != label]
        if not alone[label] and set().union(*(reached[other][1] for other in rest)) >= covered:
            chosen.remove(label)

    print(f"{'run':<44}{'cpu':>8}{'points':>8}{'alone':>8}  set")
    for label in sorted(reached, key=lambda label: (label not in chosen, -alone[label], label)):
        cpu, keys = reached[label]
        mark = "yes" if label in chosen else "-"
        print(f"{label:<44}{cpu:>7}s{len(keys):>8}{alone[label]:>8}  {mark}")
    set_cpu = sum(reached[label][0] for label in chosen)
    all_cpu = sum(cpu for cpu, _ in reached.values())
    print(f"{len(chosen)} of {len(reached)} runs reach all {len(holders)} points reached, "
          f"in {set_cpu} s of the runs' {all_cpu} s of processor time")
    print()


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top-logs", required=True)
    parser.add_argument("--top-scripts", required=True)
    parser.add_argument("--rank", action="store_true")
    parser.add_argument("--long", action="store_true")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--limit", type=float, default=90.0)
    args = parser.parse_args()

    # Builds and runs
    builds = run_lines(args.build, "builds.txt")
    runs = run_lines(args.build, "runs.txt")
    print(f"{'build':<18}{'wall':>8}{'cpu':>8}  result")
    for top, file_list, result, wall, cpu in (fields[:5] for fields in builds):
        print(f"{top:<18}{seconds(wall):>7}s{seconds(cpu):>7}s  {result} {file_list}")
    print()
    print(f"{'run':<18}{'wall':>8}{'cpu':>8}  result")
    no_data = []
    for name, top, file_list, result, _, wall, cpu, *plusargs in runs:
        if not (Path(args.build) / "data" / f"{name}.dat").exists():
            no_data.append(name)
            result += " no data"
        what = next((arg.split("/")[-1] for arg in plusargs if arg.startswith("+script")), file_list)
        print(f"{top:<18}{seconds(wall):>7}s{seconds(cpu):>7}s  {result} {what}")
    build_cpu = sum(seconds(fields[4]) for fields in builds)
    run_cpu = sum(seconds(fields[6]) for fields in runs)
    print(f"{len(builds)} builds took {build_cpu} s and {len(runs)} runs {run_cpu} s of processor time")
    print()

    if not Path(args.data).exists():
        fail(f"{args.data} missing, no run left coverage data")
    points, spans = read_points(args.data, args.rtl)
    if not points:
        fail(f"no point of {args.rtl}/*.sv in {args.data}")

    rtl_files = sorted(str(path) for path in Path(args.rtl).glob("*.sv"))
    sources = {name: Path(name).read_text().splitlines() for name in rtl_files}
    entries = read_exclusions(args.exclude)
    skipped = excluded_lines(entries, sources)

    # Lines and branches per file
    line_counts = defaultdict(lambda: defaultdict(list))
    branches = defaultdict(dict)
    for key, count in points.items():
        source = key[0]
        if key[1] in skipped[source]:
            continue
        if key[3] == "line":
            for line in spans[key]:
                if line not in skipped[source]:
                    line_counts[source][line].append(count)
        if is_branch(key):
            branches[source][key] = count

    missed = {}
    rows = []
    for source in rtl_files:
        lines = line_counts.get(source, {})
        line_hit = sum(1 for counts in lines.values() if min(counts) > 0)
        arms = branches.get(source, {})
        arm_hit = sum(1 for count in arms.values() if count > 0)
        word = Path(source).stem.split("_")[1]
        unit = UNIT_WORDS.get(word, word)
        rows.append((source, unit, line_hit, len(lines), arm_hit, len(arms)))
        missed[source] = (sorted(line for line, counts in lines.items() if min(counts) == 0),
                          sorted((key[1], key[4]) for key, count in arms.items() if count == 0))

    # Files
    header = f"{'file':<28}{'unit':<10}{'lines':>13}{'%':>8}{'branches':>13}{'%':>8}"
    print(header)
    for source, unit, line_hit, line_total, arm_hit, arm_total in rows:
        if line_total == 0 and arm_total == 0:
            print(f"{source:<28}{unit:<10}{'no points':>13}")
            continue
        print(f"{source:<28}{unit:<10}{line_hit:>6}/{line_total:<6}"
              f"{percent(line_hit, line_total):>8.1f}{arm_hit:>6}/{arm_total:<6}"
              f"{percent(arm_hit, arm_total):>8.1f}")
    print()

    # Units
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for source, unit, line_hit, line_total, arm_hit, arm_total in rows:
        for name in (unit, "total"):
            totals[name][0] += line_hit
            totals[name][1] += line_total
            totals[name][2] += arm_hit
            totals[name][3] += arm_total
    print(f"{'unit':<38}{'lines':>13}{'%':>8}{'branches':>13}{'%':>8}")
    for name in sorted(totals, key=lambda unit: (unit == "total", unit)):
        line_hit, line_total, arm_hit, arm_total = totals[name]
        if line_total == 0 and arm_total == 0:
            print(f"{name:<38}{'no points':>13}")
            continue
        print(f"{name:<38}{line_hit:>6}/{line_total:<6}{percent(line_hit, line_total):>8.1f}"
              f"{arm_hit:>6}/{arm_total:<6}{percent(arm_hit, arm_total):>8.1f}")
    print()

    # Missed points
    with open(Path(args.build) / "missed.txt", "w") as out:
        for source in rtl_files:
            lines, arms = missed[source]
            if lines or arms:
                out.write(f"{source}\n  lines    {' '.join(map(str, lines))}\n")
                out.write(f"  branches {' '.join(f'{line}:{kind}' for line, kind in arms)}\n")
    print(f"missed lines and branches are listed in {Path(args.build) / 'missed.txt'}")

    # Exclusions
    stale = [entry for entry in entries if entry["used"] == 0]
    print(f"{len(entries)} exclusions, {len(stale)} matching no line")
    for entry in entries:
        state = "stale" if entry["used"] == 0 else f"{entry['used']} lines"
        print(f"  {entry['file']} | {entry['text']} : {state}")
    print()

    if args.rank:
        rank_runs(args.build, runs, args.rtl, skipped)

    # Cover points
    listed = scripts_in_run(args.top_scripts)
    results = script_results(args.top_logs)
    known = known_scripts(args.cases)
    failing = known_failures(args.known)
    if not listed:
        print(f"no top-level script list in {args.top_scripts}, so no cover point is measured")
    unmet = []
    unmet_listed = []
    long_only = []
    for point, scripts, long_scripts in plan_cover_points(args.plan):
        judged = scripts + (long_scripts if args.long else [])
        if not judged:
            long_only.append(point)
            print(f"cover {'LONG':<7}{point} (reached only by the long set: {', '.join(long_scripts)})")
            continue
        states = [script_state(script, listed, results, known) for script in judged]
        state = cover_state(states, judged, failing)
        if state == "UNMET":
            unmet.append(point)
        elif state == "LISTED":
            unmet_listed.append(point)
        runs = ", ".join(f"{script} {result}" for script, result in zip(judged, states))
        print(f"cover {state:<7}{point} ({runs})")
    print("LISTED points are unmet, and every script they miss failed as a known case. "
          "LONG points have no script outside the long set.")
    print()

    # Verdict
    line_hit, line_total, arm_hit, arm_total = totals["total"]
    line_percent = percent(line_hit, line_total)
    arm_percent = percent(arm_hit, arm_total)
    reasons = []
    if not runs:
        reasons.append("no run recorded")
    if line_percent < args.limit:
        reasons.append(f"lines below {args.limit:g}%")
    if arm_percent < args.limit:
        reasons.append(f"branches below {args.limit:g}%")
    # A file with processes always has points, so none means no run reached it
    unmeasured = [source for source, _, _, line_total, _, arm_total in rows
                  if line_total == 0 and arm_total == 0
                  and any(re.match(r"\s*always", text) for text in sources[source])]
    if unmeasured:
        reasons.append(f"no points in {' '.join(unmeasured)}")
    if stale:
        reasons.append("stale exclusions")
    if no_data:
        reasons.append(f"runs without coverage data: {' '.join(no_data)}")
    if unmet:
        reasons.append(f"{len(unmet)} cover points unmet")
    summary = (f"lines {line_percent:.1f}%, branches {arm_percent:.1f}%, "
               f"limit {args.limit:g}%, {len(unmet_listed)} cover points unmet and listed, "
               f"{len(long_only)} reached only by the long set")
    if reasons:
        print(f"coverage FAIL: {summary}; {'; '.join(reasons)}")
        sys.exit(1)
    print(f"coverage PASS: {summary}")


if __name__ == "__main__":
    main()
