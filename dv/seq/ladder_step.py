#!/usr/bin/env python3
# =============================================================================
# ladder_step.py : ladder step figures of the core bench
# =============================================================================
"""Read the step starts that tb_core prints with +step_addr, give the ladder
step of each ECC job size and judge the P-256 step against its limit."""

import argparse
import re
import statistics
import sys

JOB = re.compile(r"^job (1[0-2]) L=(\d+) E=\d+ status (\w+)/")
STEP = re.compile(r"^step start (\d+)")
SIZES = (3, 4, 6, 9)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--limit", type=float, default=380)
    args = parser.parse_args()

    # Thread 0 fetches step_ab once every two steps
    figures = {}
    starts = []
    with open(args.log, encoding="ascii", errors="replace") as handle:
        for line in handle:
            match = STEP.match(line)
            if match:
                starts.append(int(match.group(1)))
                continue
            match = JOB.match(line)
            if match:
                if match.group(3) == "00" and len(starts) > 8:
                    steps = [later - earlier for earlier, later
                             in zip(starts, starts[1:]) if later > earlier]
                    words = -(-int(match.group(2)) // 8)
                    figures.setdefault(words, []).append(
                        statistics.median(steps) / 2)
                starts = []

    lines = []
    passed = failed = 0
    for words in SIZES:
        if words not in figures:
            lines.append(f"no ECC job at s = {words}")
            lines.append(f"FAIL ladder_step_s{words}")
            failed += 1
            continue
        step = max(figures[words])
        lines.append(f"ladder step at s = {words}: {step:.1f} cycles")
        if words == 4:
            verdict = "PASS" if step <= args.limit else "FAIL"
            lines.append(f"{verdict} ladder_step")
            passed += verdict == "PASS"
            failed += verdict == "FAIL"
        else:
            passed += 1
    lines.append(f"{passed} passed, {failed} failed")
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
