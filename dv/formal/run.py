#!/usr/bin/env python3
"""Run every SymbiYosys proof and cover task of dv/formal and fail on any that does not pass."""

import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
TOOLS = ("sby", "yosys", "yosys-smtbmc", "yices-smt2")
JOBS = int(os.environ.get("FORMAL_JOBS", "2"))
TIMEOUT = int(os.environ.get("FORMAL_TIMEOUT", "600"))


def tasks(config):
    """Return the task names of one .sby file, or [None] for a file without tasks."""
    listed = subprocess.run(["sby", "--dumptasks", str(config)], capture_output=True, text=True,
                            check=True).stdout.split()
    return listed or [None]


def run_one(config, task):
    """Run one task; return its name, its outcome and its wall time in seconds."""
    name = config.stem if task is None else f"{config.stem}_{task}"
    work = BUILD / name
    command = ["sby", "-f", "-d", str(work.relative_to(ROOT)), str(config.relative_to(ROOT))]
    if task is not None:
        command.append(task)
    print(f"formal: {name} started", flush=True)
    started = time.monotonic()
    # Start each task in its own process group, so that a time-out also stops its solvers
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=TIMEOUT)
        passed = process.returncode == 0 and (work / "PASS").is_file()
        outcome = "passed" if passed else next(
            (word for word in ("FAIL", "UNKNOWN", "TIMEOUT", "ERROR") if (work / word).is_file()),
            f"ERROR (sby exit {process.returncode})")
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        log, _ = process.communicate()
        outcome = f"TIMEOUT after {TIMEOUT} s"
    seconds = time.monotonic() - started
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / f"{name}.log").write_text(log)
    print(f"formal: {name} {outcome} in {seconds:.0f} s", flush=True)
    if outcome != "passed":
        print("\n".join(line for line in log.splitlines() if "summary" in line or "ERROR" in line))
    return name, outcome, seconds


def main():
    """Check the tools, run every task two at a time and report each one."""
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: FAILED, not found: {', '.join(missing)}")
        return 1
    os.environ["TMPDIR"] = "/tmp"

    configs = sorted(FORMAL.glob("*.sby"))
    if not configs:
        print("formal: FAILED, no .sby file in dv/formal")
        return 1
    work = [(config, task) for config in configs for task in tasks(config)]
    print(f"formal: {len(work)} tasks from {len(configs)} files, {JOBS} at a time", flush=True)

    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        results = list(pool.map(lambda item: run_one(*item), work))

    print(f"formal: {'task':<26} {'outcome':<24} seconds")
    for name, outcome, seconds in results:
        print(f"formal: {name:<26} {outcome:<24} {seconds:7.0f}")
    failed = [name for name, outcome, _ in results if outcome != "passed"]
    print(f"formal: {len(results) - len(failed)} of {len(results)} passed in "
          f"{time.monotonic() - started:.0f} s")
    if failed:
        print(f"formal: FAILED: {', '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
