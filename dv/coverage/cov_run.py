#!/usr/bin/env python3
# =============================================================================
# cov_run.py : build and run one bench under Verilator coverage
# =============================================================================

import argparse
import fcntl
import hashlib
import os
import subprocess
import sys
import time
from pathlib import Path

VERILATE = [
    "verilator", "--cc", "--exe", "--timing", "--assert",
    "--coverage-line", "--coverage-user", "--prefix", "Vtop",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "rtl/lint_waivers.vlt", "dv/coverage/coverage.vlt", "dv/coverage/cov_main.cpp",
]


def parse(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["sim"])
    parser.add_argument("-f", dest="file_list", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timescale", default="1ns/1ps")
    parser.add_argument("--obj", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--optimize", default="")
    parser.add_argument("--jobs", type=int, default=1)
    args, rest = parser.parse_known_args(argv)
    unknown = [arg for arg in rest if not arg.startswith("+")]
    if unknown:
        parser.error(f"options not understood: {' '.join(unknown)}")
    return args, rest


def digest(*parts):
    return hashlib.sha1("\0".join(parts).encode()).hexdigest()[:10]


def make_environment(jobs):
    """Join the calling make's job slots where there are any, without its variables."""
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL")}
    flags = os.environ.get("MAKEFLAGS", "").split(" -- ")[0].split()
    slots = [flag for flag in flags if flag.startswith(("-j", "--jobserver-auth"))]
    environment["MAKEFLAGS"] = " ".join(slots + ([] if slots else [f"-j{jobs}"]))
    return environment


def build(args, folder):
    """Verilate and compile once per file list and top, then reuse."""
    marker = folder / "built"
    if marker.exists():
        return True
    folder.mkdir(parents=True, exist_ok=True)
    level = "-O1" if args.top in args.optimize.split(",") else "-O0"
    log = folder / "build.log"
    with open(log, "w") as out:
        steps = [
            VERILATE + ["--timescale", args.timescale, "-f", args.file_list,
                        "--top-module", args.top, "--Mdir", str(folder), "-o", "sim"],
            ["make", "-s", "-C", str(folder), "-f", "Vtop.mk",
             f"OPT_FAST={level}", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"],
        ]
        environment = make_environment(args.jobs)
        for step in steps:
            result = subprocess.run(step, stdout=out, stderr=subprocess.STDOUT, env=environment)
            if result.returncode != 0:
                lines = log.read_text(errors="replace").splitlines()
                errors = [line for line in lines if "%Error" in line or "error:" in line]
                print("\n".join((errors or lines)[:30]))
                print(f"coverage build of {args.top} failed, see {log}")
                return False
    marker.touch()
    return True


def main():
    args, plusargs = parse(sys.argv[1:])
    file_list = Path(args.file_list)
    if not file_list.exists():
        print(f"no file list {file_list}")
        return 1
    key = digest(str(file_list.resolve()), file_list.read_text(), args.top)
    folder = Path(args.obj) / f"{args.top}-{key}"
    data = Path(args.data)
    data.mkdir(parents=True, exist_ok=True)

    # Build
    started = time.time()
    Path(args.obj).mkdir(parents=True, exist_ok=True)
    with open(Path(args.obj) / f"{args.top}-{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        built = build(args, folder)
    build_time = time.time() - started
    if not built:
        return 1

    # Run
    name = f"{args.top}-{digest(key, *plusargs)}"
    sys.stdout.flush()
    started = time.time()
    command = [str(folder / "sim"), f"+verilator+seed+{args.seed}",
               f"+verilator+coverage+file+{data / (name + '.dat')}"] + plusargs
    result = subprocess.run(command)
    run_time = time.time() - started

    with open(data / "runs.txt", "a") as runs:
        runs.write(f"{name} {args.top} {args.file_list} rc={result.returncode} "
                   f"build={build_time:.0f}s run={run_time:.0f}s {' '.join(plusargs)}\n")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
