"""Build and run cocotb tests on Verilator from pytest."""

import argparse
import fcntl
import hashlib
import itertools
import os
import shutil
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

import pytest
from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
# A mutant run points JW_RTL_DIR at a modified copy of rtl/ and JW_BUILD_DIR at its own build folder
RTL = Path(os.environ.get("JW_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("JW_BUILD_DIR", ROOT / "build"))
CORES = len(os.sched_getaffinity(0))
MAKE_JOBS = min(CORES, 4)

# Every build and every mutant copy compiles through one object cache in the main build folder
CCACHE = shutil.which("ccache")
os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

# Coverage of make test, off with JW_COVERAGE=0
COVERAGE = os.environ.get("JW_COVERAGE", "1") != "0"
LINE_COVERAGE_MAX_LANES = 32
RUN_NUMBERS = itertools.count()


class TopPortsVerilator(Verilator):
    """Verilator runner that makes only the top-level ports visible to cocotb."""

    opt_fast = "-O1"

    def _build_command(self):
        # Replace --public-flat-rw, which keeps every internal signal and makes the model
        # run about six times slower at 144 lanes; the tests drive and read top-level ports only.
        commands = super()._build_command()
        verilate = commands[0]
        index = verilate.index("--public-flat-rw")
        verilate[index:index + 1] = ["--public-depth", "1"]

        # Run make on the cores this process may use, not on every core of the machine
        make = commands[1]
        make[make.index("-j") + 1] = str(MAKE_JOBS)
        make.append(f"OPT_FAST={self.opt_fast}")
        if CCACHE:
            make.append("OBJCACHE=ccache")
        return commands


def read_filelist(name):
    """Return the source paths of an rtl/ file list, relative entries resolved."""
    sources = []
    for line in (RTL / name).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            sources.append(RTL / line)
    return sources


def coverage_args(parameters):
    """Return the coverage options of one build: line and branch points up to 32 lanes, cover
    properties only above, where line points would slow the longest tests."""
    if not COVERAGE:
        return []
    if (parameters or {}).get("N_LANES", 0) > LINE_COVERAGE_MAX_LANES:
        return ["--coverage-user"]
    return ["--coverage-line", "--coverage-user"]


def build(build_name, toplevel, sources, parameters=None, extra_build_args=()):
    """Build one configuration under build/, or find it up to date; returns the runner and folder."""
    runner = TopPortsVerilator()
    build_dir = BUILD / build_name

    # Compile the C++ of a unit bench without optimization, because its tests run for seconds
    # and every mutant rebuilds it. The full block keeps -O1, which compiles faster than
    # Verilator's default -Os and runs the 144-lane model as fast.
    if toplevel != "jw_rxdsp":
        runner.opt_fast = "-O0"
    build_args = [
        "--assert",
        "-Wno-fatal",
        "-Wno-WIDTHEXPAND",
        "-Wno-WIDTHTRUNC",
        "-Wno-UNUSEDSIGNAL",
        "-Wno-UNUSEDPARAM",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-O2",
        "--threads", "1",
        *coverage_args(parameters),
        *extra_build_args,
    ]
    # Serialize builds of one folder, because parallel pytest workers share it
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=[str(s) for s in sources],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            build_args=build_args,
            build_dir=build_dir,
            always=False,
            timescale=("1ns", "1ps"),
        )
    return runner, build_dir


def run(build_name, toplevel, sources, test_module, parameters=None, testcase=None,
        seed=1, extra_build_args=(), plusargs=(), extra_env=None, run_tag=""):
    """Build once per build_name and run the cocotb module; fail on any failed or missing test."""
    runner, build_dir = build(build_name, toplevel, sources, parameters, extra_build_args)
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(ROOT / "dv" / "tests")])}
    if extra_env:
        env.update(extra_env)
    # Name the run folder after the settings that can differ between two runs of one case, because
    # parallel workers would otherwise write one results file
    settings = repr((sorted((extra_env or {}).items()), list(plusargs), seed))
    digest = hashlib.sha1(settings.encode()).hexdigest()[:8]
    test_dir = build_dir / f"run_{test_module}_{testcase or 'all'}{run_tag}_{digest}"
    results = test_dir / "results.xml"

    # Give every run its own coverage file, because two runs may share a folder
    coverage_file = test_dir / f"coverage_{os.getpid()}_{next(RUN_NUMBERS)}.dat"
    coverage_plusargs = [f"+verilator+coverage+file+{coverage_file}"] if COVERAGE else []
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            testcase=testcase,
            seed=seed,
            build_dir=build_dir,
            test_dir=test_dir,
            results_xml=str(results),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *coverage_plusargs, *plusargs],
            extra_env=env,
        )
    except SystemExit as stop:
        # The runner exits on any failure; judge the results file below, so that a crash or a
        # time-out never reads as a failed check
        exit_code = stop.code
    else:
        exit_code = 0
    judge(test_module, results, exit_code)


# The two builds that the 144-lane cases run on, by the suffix of their build folder
FULL_BUILDS = {"mlse": 1, "dfe": 0}


def full_size_params(cases, known=None, in_test=(), builds=tuple(FULL_BUILDS)):
    """Return pytest parameters (build, case) of 144-lane cases for every build.

    Every parameter is marked lanes144, which make test-full selects, and those not named in
    in_test are also marked full_only, which make test leaves out. known maps (build, case) to
    the reason of an expected failure.
    """
    params = []
    for build in builds:
        for case in cases:
            marks = [pytest.mark.lanes144]
            if (build, case) not in in_test:
                marks.append(pytest.mark.full_only)
            if (build, case) in (known or {}):
                marks.append(known_failure(known[(build, case)]))
            params.append(pytest.param(build, case, marks=marks, id=f"{build}-{case}"))
    return params


class CheckFailed(AssertionError):
    """A check of the test itself failed: the only outcome an expected failure may accept."""


def known_failure(reason):
    """Mark a known failing case: only a failed check passes as expected, and a pass fails the run."""
    return pytest.mark.xfail(strict=True, raises=CheckFailed, reason=reason)


def judge(test_module, results, exit_code):
    """Pass, raise CheckFailed for failed assertions only, or RuntimeError for anything else."""
    if not results.is_file():
        raise RuntimeError(f"{test_module}: simulation ended abnormally (exit {exit_code}), no results")
    total, failed = get_results(results)
    if total == 0:
        raise RuntimeError(f"{test_module}: no test ran")
    if failed == 0:
        if exit_code:
            raise RuntimeError(f"{test_module}: simulator exit {exit_code} after passing tests")
        return

    # List the exception type of every failed or errored case
    kinds = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        for outcome in list(case.findall("failure")) + list(case.findall("error")):
            kinds.append(outcome.get("type") or outcome.tag)
    if kinds and all(kind == "AssertionError" for kind in kinds):
        raise CheckFailed(f"{test_module}: {failed} of {total} failed a check")
    raise RuntimeError(f"{test_module}: {failed} of {total} ended without a failed check ({', '.join(kinds)})")


# Every configuration that make test simulates: folder, top module, file list, parameters and
# extra sources. A test that asks for a folder with other arguments rebuilds it, so keep this list
# equal to the calls in the tests.
BUILDS = [
    ("vtop/n144_mlse", "jw_rxdsp", "top_tb.f", {"N_LANES": 144, "MLSE_EN": 1}, ()),
    ("vtop/n144_dfe", "jw_rxdsp", "top_tb.f", {"N_LANES": 144, "MLSE_EN": 0}, ()),
    ("vtop/n16_dfe", "jw_rxdsp", "top_tb.f", {"N_LANES": 16, "MLSE_EN": 0}, ()),
    ("vtop/n16_mlse", "jw_rxdsp", "top_tb.f", {"N_LANES": 16, "MLSE_EN": 1}, ()),
    ("vtop/n16_dfe_mon", "jw_rxdsp", "top_tb.f", {"N_LANES": 16, "MLSE_EN": 0, "MON_EN": 1}, ()),
    ("vtop/n16_mlse_mon", "jw_rxdsp", "top_tb.f", {"N_LANES": 16, "MLSE_EN": 1, "MON_EN": 1}, ()),
    ("vmodel/mlse_32", "jw_mlse", "mlse_tb.f", {"N_LANES": 32}, ()),
    ("vmodel/ffe_32", "jw_ffe", "ffe_tb.f", {"N_LANES": 32}, ()),
    ("vmodel/dfe_32", "jw_dfe", "dfe_tb.f", {"N_LANES": 32}, ()),
    ("regs/unit", "jw_apb_regs", "regs_unit.f", {"N_LANES": 16, "MLSE_EN": 1, "MON_EN": 0}, ()),
    ("regs/dfe", "jw_apb_regs", "regs_unit.f", {"N_LANES": 32, "MLSE_EN": 0, "MON_EN": 0}, ()),
    ("regs/sync", "jw_reset_sync", "regs_unit.f", {}, ()),
    ("cdr/unit16", "jw_cdr", "cdr_unit.f", {"N_LANES": 16}, ("sva/jw_cdr_checker.sv",)),
    ("output_unit", "jw_output", "dfeout_unit.f", {"N_LANES": 16}, ("sva/jw_output_checker.sv",)),
    ("front/front_est_16", "jw_front_est_tb", "front_est_unit.f", {"N_LANES": 16},
     (ROOT / "dv" / "tb" / "jw_front_est_tb.sv",)),
    ("front/front_est_48", "jw_front_est_tb", "front_est_unit.f", {"N_LANES": 48},
     (ROOT / "dv" / "tb" / "jw_front_est_tb.sv",)),
    ("front/adc_front_16", "jw_adc_front", "front_unit.f", {"N_LANES": 16}, ()),
    ("front/adc_front_32", "jw_adc_front", "front_unit.f", {"N_LANES": 32}, ()),
    ("front/agc_baseline_16", "jw_agc_baseline", "front_unit.f", {"N_LANES": 16}, ()),
    ("front/agc_baseline_48", "jw_agc_baseline", "front_unit.f", {"N_LANES": 48}, ()),
    ("front/level_est", "jw_level_est", "front_unit.f", {}, ()),
    ("alpha/search_16", "jw_alpha_search", "front_unit.f", {"N_LANES": 16}, ()),
    ("alpha/search_32", "jw_alpha_search", "front_unit.f", {"N_LANES": 32}, ()),
]


def build_all(jobs, builds=BUILDS):
    """Build every configuration of a list like BUILDS, jobs at a time, largest first; returns the failures."""
    def build_one(entry):
        name, toplevel, filelist, parameters, extra = entry
        started = time.monotonic()
        print(f"prebuild: {name} started", flush=True)
        try:
            build(name, toplevel, read_filelist(filelist) + [RTL / path for path in extra], parameters)
        except (RuntimeError, OSError) as error:
            print(f"prebuild: {name} FAILED ({error})", flush=True)
            return name
        print(f"prebuild: {name} done in {time.monotonic() - started:.0f} s", flush=True)
        return None

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        return [name for name in pool.map(build_one, builds) if name]


def clear_coverage():
    """Delete the coverage files of earlier runs, so that make coverage reads this run only."""
    stale = [path for path in BUILD.glob("**/run_*/coverage_*.dat")]
    for path in stale:
        path.unlink()
    print(f"prebuild: {len(stale)} coverage files of earlier runs deleted", flush=True)


def main():
    parser = argparse.ArgumentParser(description="Build every simulated configuration before the tests.")
    parser.add_argument("--jobs", type=int, default=MAKE_JOBS)
    parser.add_argument("--builds", nargs="+", metavar="FOLDER",
                        help="build only these folders of BUILDS and keep the coverage files of earlier runs")
    args = parser.parse_args()
    builds = BUILDS
    if args.builds:
        builds = [entry for entry in BUILDS if entry[0] in args.builds]
        unknown = set(args.builds) - {entry[0] for entry in builds}
        if unknown:
            print(f"prebuild: no configuration {sorted(unknown)}")
            return 1
    else:
        clear_coverage()
    failed = build_all(max(args.jobs, 1), builds)
    if failed:
        print(f"prebuild: FAILED for {failed}")
        return 1
    print(f"prebuild: {len(builds)} configurations up to date")
    return 0


if __name__ == "__main__":
    sys.exit(main())
