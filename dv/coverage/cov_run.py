#!/usr/bin/env python3
# =============================================================================
# cov_run.py : build and run one bench under Verilator coverage
# =============================================================================

import argparse
import fcntl
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import tempfile
import time
from pathlib import Path

VERILATE = [
    "verilator", "--cc", "--exe", "--timing", "--assert",
    "--coverage-line", "--coverage-user", "--prefix", "Vtop",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "rtl/lint_waivers.vlt", "dv/coverage/coverage.vlt", "dv/coverage/cov_main.cpp",
]
OPT_GLOBAL = "-O1"


def parse(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["sim", "build"])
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


def child_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def bench_only_objects(folder, top):
    """Objects whose C++ holds nothing but testbench tasks of the top module."""
    definition = re.compile(r"^\S.*\bVtop___024root(?:::|___)(\w+)\(.*\{\s*$")
    bench_task = re.compile(rf"^__VnoInFunc_{top}__DOT__((?!__DOT__)\w)+$")
    objects = []
    for source in sorted(folder.glob("Vtop___024root__*.cpp")):
        names = [match.group(1) for match in map(definition.match, source.read_text().splitlines())
                 if match]
        if names and all(bench_task.match(name) for name in names):
            objects.append(source.with_suffix(".o").name)
    return objects


def runtime_folder(args):
    """Shared copy of the Verilator runtime objects, which every build compiles
    alike because they depend only on the options."""
    return Path(args.obj) / f"runtime-{digest(*VERILATE, OPT_GLOBAL)}"


def reuse_runtime(args, folder):
    shared = runtime_folder(args)
    if shared.exists():
        for part in shared.iterdir():
            shutil.copy2(part, folder / part.name)


def keep_runtime(args, folder):
    shared = runtime_folder(args)
    if shared.exists():
        return
    staging = Path(tempfile.mkdtemp(dir=args.obj))
    for part in folder.glob("verilated*.[od]"):
        shutil.copy2(part, staging / part.name)
    try:
        staging.rename(shared)
    except OSError:
        shutil.rmtree(staging)


def build(args, folder):
    """Verilate and compile once per file list and top, then reuse."""
    marker = folder / "built"
    if marker.exists():
        return True
    if (folder / "failed").exists():
        print(f"coverage build of {args.top} failed before, see {folder / 'build.log'}")
        return False
    folder.mkdir(parents=True, exist_ok=True)
    level = "-O1" if args.top in args.optimize.split(",") else "-O0"
    log = folder / "build.log"
    with open(log, "w") as out:
        steps = [
            VERILATE + ["--timescale", args.timescale, "-f", args.file_list,
                        "--top-module", args.top, "--Mdir", str(folder), "-o", "sim"],
            ["make", "-s", "-C", str(folder), "-f", "Vtop.mk", "-f", "bench_tasks.mk",
             f"OPT_FAST={level}", "OPT_SLOW=-O0", f"OPT_GLOBAL={OPT_GLOBAL}"],
        ]
        environment = make_environment(args.jobs)
        for step in steps:
            # Files of testbench tasks alone compile without optimization and
            # with the unoptimized header, because the script interpreter of
            # tb_top is one function of about 70,000 lines that runs only once
            # per script command.
            if step[0] == "make":
                reuse_runtime(args, folder)
                rules = []
                for name in bench_only_objects(folder, args.top):
                    rules += [f"{name}: override OPT_FAST = $(OPT_SLOW)\n",
                              f"{name}: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n",
                              f"{name}: $(VK_PCH_H).slow.gch\n"]
                (folder / "bench_tasks.mk").write_text("".join(rules))
            result = subprocess.run(step, stdout=out, stderr=subprocess.STDOUT, env=environment)
            if result.returncode != 0:
                lines = log.read_text(errors="replace").splitlines()
                errors = [line for line in lines if "%Error" in line or "error:" in line]
                print("\n".join((errors or lines)[:30]))
                print(f"coverage build of {args.top} failed, see {log}")
                (folder / "failed").touch()
                return False
    keep_runtime(args, folder)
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
    cpu = child_seconds()
    Path(args.obj).mkdir(parents=True, exist_ok=True)
    with open(Path(args.obj) / f"{args.top}-{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        fresh = not (folder / "built").exists()
        built = build(args, folder)
    build_time = time.time() - started
    build_cpu = child_seconds() - cpu
    if args.mode == "build" or fresh:
        with open(data / "builds.txt", "a") as builds:
            builds.write(f"{args.top} {args.file_list} {'ok' if built else 'failed'} "
                         f"wall={build_time:.0f}s cpu={build_cpu:.0f}s\n")
    if not built:
        return 1
    if args.mode == "build":
        return 0

    # Run
    name = f"{args.top}-{digest(key, *plusargs)}"
    sys.stdout.flush()
    started = time.time()
    cpu = child_seconds()
    command = [str(folder / "sim"), f"+verilator+seed+{args.seed}",
               f"+verilator+coverage+file+{data / (name + '.dat')}"] + plusargs
    result = subprocess.run(command)
    run_time = time.time() - started
    run_cpu = child_seconds() - cpu

    with open(data / "runs.txt", "a") as runs:
        runs.write(f"{name} {args.top} {args.file_list} rc={result.returncode} "
                   f"wait={build_time:.0f}s wall={run_time:.0f}s cpu={run_cpu:.0f}s "
                   f"{' '.join(plusargs)}\n")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
