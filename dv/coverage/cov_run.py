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
    "--coverage-line", "--prefix", "Vtop",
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
    parser.add_argument("--session", default="")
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


def runtime_objects(folder):
    """Objects of the Verilator runtime that the model's makefile links."""
    text = (folder / "Vtop_classes.mk").read_text()
    blocks = re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)", text, re.M)
    return [line.split()[0] + ".o" for block in blocks for line in block.splitlines()]


def share_runtime(args, folder, run):
    """Compile the runtime objects in the first build that needs them, while
    later builds wait, then copy them into this build with the current time.
    They depend on the model's makefile, which Verilator has just written,
    so a copy with its old time would be compiled again."""
    shared = runtime_folder(args)
    with open(Path(args.obj) / "runtime.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not shared.exists():
            if not run(["make", "-s", "-C", str(folder), "-f", "Vtop.mk",
                        f"OPT_GLOBAL={OPT_GLOBAL}"] + runtime_objects(folder)):
                return False
            staging = Path(tempfile.mkdtemp(dir=args.obj))
            for part in folder.glob("verilated*.[od]"):
                shutil.copy2(part, staging / part.name)
            staging.rename(shared)
    for part in shared.iterdir():
        shutil.copyfile(part, folder / part.name)
    return True


def bench_task_rules(folder, top):
    """Files of testbench tasks alone compile without optimization and with
    the unoptimized header, because the script interpreter of tb_top is one
    function of about 70,000 lines that runs only once per script command."""
    rules = []
    for name in bench_only_objects(folder, top):
        rules += [f"{name}: override OPT_FAST = $(OPT_SLOW)\n",
                  f"{name}: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n",
                  f"{name}: $(VK_PCH_H).slow.gch\n"]
    (folder / "bench_tasks.mk").write_text("".join(rules))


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
    environment = make_environment(args.jobs)
    with open(log, "w") as out:
        def run(step):
            out.flush()
            return subprocess.run(step, stdout=out, stderr=subprocess.STDOUT,
                                  env=environment).returncode == 0

        built = run(VERILATE + ["--timescale", args.timescale, "-f", args.file_list,
                                "--top-module", args.top, "--Mdir", str(folder), "-o", "sim"])
        built = built and share_runtime(args, folder, run)
        if built:
            bench_task_rules(folder, args.top)
            built = run(["make", "-s", "-C", str(folder), "-f", "Vtop.mk", "-f", "bench_tasks.mk",
                         f"OPT_FAST={level}", "OPT_SLOW=-O0", f"OPT_GLOBAL={OPT_GLOBAL}"])
    if not built:
        lines = log.read_text(errors="replace").splitlines()
        errors = [line for line in lines if "%Error" in line or "error:" in line]
        print("\n".join((errors or lines)[:30]))
        print(f"coverage build of {args.top} failed, see {log}")
        (folder / "failed").touch()
        return False
    marker.touch()
    return True


def start_session(args):
    """The first run of a make invocation empties the build and data folders,
    so that no build of an earlier tree and no data of an earlier run is used."""
    obj = Path(args.obj)
    obj.parent.mkdir(parents=True, exist_ok=True)
    with open(obj.parent / "session.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        mark = obj.parent / "session"
        if not mark.exists() or mark.read_text() != args.session:
            shutil.rmtree(obj, ignore_errors=True)
            shutil.rmtree(args.data, ignore_errors=True)
            mark.write_text(args.session)


def main():
    args, plusargs = parse(sys.argv[1:])
    if args.session:
        start_session(args)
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
    # Every variable without a reset or initial value starts random, from the seed
    command = [str(folder / "sim"), f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2",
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
