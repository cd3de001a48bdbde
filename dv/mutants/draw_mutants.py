#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# =============================================================================
"""Draws RTL lines with shuf from a fixed random source and appends one fault per line to the table.

Rows already in the table are kept; a later draw only adds rows.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

# -----------------------------------------------------------------------------
# Units and the test that runs against each
# -----------------------------------------------------------------------------
UNIT_OF_FILE = [
    (r"ipk_host_regs|ipk_rot_regs", "regs", "test-regs"),
    (r"ipk_mont_|ipk_mul64", "mont", "test-mont"),
    (r"ipk_alu", "alu", "test-alu"),
    (r"ipk_opmem", "opmem", "test-opmem"),
    (r"ipk_seq", "seq", "test-seq"),
    (r"ipk_thread", "thread", "test-thread"),
    (r"ipk_entropy", "entropy", "test-entropy"),
    (r"ipk_dma", "dma", "test-dma"),
    (r"ipk_keystore", "keystore", "test-keystore"),
    (r"ipk_qmgr|ipk_wrr_arb", "qmgr", "test-qmgr"),
    (r"ipk_cmpl", "cmpl", "test-cmpl"),
]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("add-to-sub", r"(?<![+\-])\+(?![+:=])", "-"),
    ("sub-to-add", r"(?<![\-+<>=\[])-(?![\->:=])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("negate-if", r"\bif \((.*)\)", r"if (!(\1))"),
]

CONTROL_HINT = re.compile(r"\bif\b|\bcase\b|state|_valid|_ready|==|!=|&&|\|\||\bgrant|_busy|_done")
ASSIGN_HINT = re.compile(r"(<=|=)\s*[^=]|\bif \(")
SKIP_HINT = re.compile(r"^\s*(//|`|import|localparam|parameter|input|output|logic|typedef|assert|assume|cover|for \(|\$)")


def unit_of(path):
    for pattern, unit, test in UNIT_OF_FILE:
        if re.search(pattern, path.name):
            return unit, test
    return None, None


def changed_lines(rtl, since):
    """Lines added or changed since a revision, as file name and line number."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", str(rtl)],
                            capture_output=True, text=True, check=True)
    keys, name = set(), None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            name = pathlib.Path(text[4:]).name
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and name:
            first, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            keys.update(f"{name}:{number}" for number in range(first, first + count))
    return keys


def candidate_lines(rtl, only=None):
    control, data = [], []
    for path in sorted(rtl.glob("ipk_*.sv")):
        unit, _ = unit_of(path)
        if unit is None:
            continue
        in_check = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "ifndef SYNTHESIS" in text:
                in_check = True
            if in_check:
                if text.strip().startswith("`endif"):
                    in_check = False
                continue
            key = f"{path.name}:{number}"
            if only is not None and key not in only:
                continue
            if SKIP_HINT.match(text) or not ASSIGN_HINT.search(text):
                continue
            if not any(first_match(op[1], text) for op in OPERATORS):
                continue
            (control if CONTROL_HINT.search(text) else data).append(key)
    return control, data


def shuf(keys, count, seed):
    source = hashlib.sha256(seed.encode()).digest() * 4096
    source_file = pathlib.Path("/tmp") / f"ipk_mutant_source_{seed}"
    source_file.write_bytes(source)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source_file}"],
        input="\n".join(keys), capture_output=True, text=True, check=True)
    return result.stdout.split()


def outside_brackets(text, start):
    """True where a match does not sit inside a bit select or a width cast."""
    depth = 0
    for char in text[:start]:
        depth += char == "["
        depth -= char == "]"
    return depth == 0 and not re.search(r"\d'\($|[A-Z_]+'\($", text[:start])


def first_match(pattern, text):
    for match in re.finditer(pattern, text):
        if outside_brackets(text, match.start()):
            return match
    return None


def apply_operator(text):
    for name, pattern, replacement in OPERATORS:
        match = first_match(pattern, text)
        if match:
            return name, text[:match.start()] + match.expand(replacement) + text[match.end():]
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="mutant-draw-1")
    parser.add_argument("--since", default=None,
                        help="draw only from lines changed since this revision")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    banner = "# Deliberate test bugs. Each row is applied to a copy of the RTL, never to the design itself."
    rows = [r for r in table.read_text().splitlines() if not r.startswith("#")] if table.exists() else []
    header = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tstatus\treason"
    if not rows:
        rows = [header]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in rows[1:]}

    rtl = pathlib.Path(args.rtl)
    only = changed_lines(rtl, args.since) if args.since else None
    control, data = candidate_lines(rtl, only)
    half = args.count // 2
    drawn = [(k, "control") for k in shuf(control, half, args.seed + "-control")]
    drawn += [(k, "data") for k in shuf(data, args.count - half, args.seed + "-data")]

    # Ids are never reused, also after a row has left the table
    next_id = 1 + max((int(r.split("\t")[0][1:]) for r in rows[1:]), default=0)
    for key, kind in drawn:
        name, number = key.split(":")
        if (name, number) in taken:
            continue
        text = (rtl / name).read_text().splitlines()[int(number) - 1]
        operator, mutated = apply_operator(text)
        unit, test = unit_of(rtl / name)
        rows.append("\t".join([f"M{next_id:02d}", unit, name, number, kind, operator,
                               text.strip(), mutated.strip(), test, "drawn", ""]))
        next_id += 1

    table.write_text("\n".join([banner] + rows) + "\n")
    print(f"{len(rows) - 1} rows in {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
