#!/usr/bin/env python3
# =============================================================================
# mutant_copy.py : RTL file copy with one mutant applied
# =============================================================================

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--id", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--keep-name", action="store_true",
                        help="keep the module name, for a proof that reads one design at a time")
    args = parser.parse_args()

    lines = [line for line in (ROOT / args.table).read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:]]
    row = next((r for r in rows if r["id"] == args.id), None)
    if row is None:
        print(f"mutant {args.id} not in {args.table}")
        return 1

    # Same line choice as the mutant runner: the drawn line, or the nearest
    # line with the same text if the file has moved since the draw
    source = (ROOT / "rtl" / row["file"]).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(source) or source[index].strip() != row["old"]:
        matches = [i for i, text in enumerate(source) if text.strip() == row["old"]]
        if not matches:
            print(f"mutant {args.id}: line gone")
            return 1
        index = min(matches, key=lambda i: abs(i - index))
    indent = source[index][: len(source[index]) - len(source[index].lstrip())]
    source[index] = indent + row["new"] + "\n"

    # The copy gets its own module name so that both can be read together
    module = pathlib.Path(row["file"]).stem
    suffix = "" if args.keep_name else "_" + args.id.lower()
    text, count = re.subn(rf"^module {module}\b", f"module {module}{suffix}", "".join(source),
                          flags=re.M)
    if count != 1:
        print(f"mutant {args.id}: module {module} not found once")
        return 1

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / f"{module}{suffix}.sv").write_text(text)
    print(f"mutant {args.id}: {row['file']} line {index + 1} changed in {module}{suffix}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
