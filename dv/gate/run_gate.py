"""Synthesize the 16-lane block and run the gate-level cases in Icarus."""

import argparse
import gzip
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
from cocotb_tools.runner import Icarus  # noqa: E402

import simrun  # noqa: E402

BUILD = ROOT / "build" / "gate"
PARAMS = {"N_LANES": 16, "MLSE_EN": 1, "MON_EN": 0}
CASES = ["reset_from_x", "stream_against_model"]
LIB_GROUPS = ("AO", "INVBUF", "OA", "SIMPLE", "SEQ")


def flow_home():
    home = os.environ.get("FLOW_HOME")
    if not home or not Path(home, "platforms", "asap7").is_dir():
        sys.exit("gate: FLOW_HOME must point at the OpenROAD flow scripts")
    return Path(home) / "platforms" / "asap7"


def slow_libraries(platform, folder):
    """Unpack the RVT libraries of the slow corner, which the synthesis script maps to."""
    folder.mkdir(parents=True, exist_ok=True)
    libs = []
    for group in LIB_GROUPS:
        for source in sorted((platform / "lib" / "NLDM").glob(f"asap7sc7p5t_{group}_RVT_SS_nldm_*.lib*")):
            target = folder / source.name.removesuffix(".gz")
            if not target.is_file():
                opener = gzip.open if source.suffix == ".gz" else open
                with opener(source, "rb") as reader, open(target, "wb") as writer:
                    shutil.copyfileobj(reader, writer)
            libs.append(target)
    return libs


def synthesize(platform, out):
    """Map the block with the Yosys script of syn/, unless the netlist is newer than every source."""
    netlist = out / "netlist.v"
    sources = simrun.read_filelist("jw_rxdsp.f")
    newest = max(path.stat().st_mtime for path in sources + [ROOT / "syn" / "synth.tcl", Path(__file__)])
    if netlist.is_file() and netlist.stat().st_mtime > newest:
        print(f"gate: netlist {netlist} is up to date", flush=True)
        report_figures(out / "stat.txt")
        return netlist
    libs = slow_libraries(platform, out / "lib")
    env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM", "xterm"), SYN_TOP="jw_rxdsp", SYN_OUT=str(out),
               SYN_SOURCES=" ".join(str(path) for path in sources),
               SYN_PARAMS=" ".join(f"{key}={value}" for key, value in PARAMS.items()),
               SYN_LIBS=" ".join(str(path) for path in libs),
               SYN_KEEP="jw_ffe_subfilter$* jw_mlse_acs$*")
    print(f"gate: synthesizing jw_rxdsp {PARAMS} into {netlist}", flush=True)
    started = time.monotonic()
    netlist.unlink(missing_ok=True)
    subprocess.run(["yosys", "-q", "-l", str(out / "yosys.log"), "-c", str(ROOT / "syn" / "synth.tcl")],
                   env=env, check=True, stdout=subprocess.DEVNULL)
    print(f"gate: synthesis took {time.monotonic() - started:.0f} s", flush=True)
    report_figures(out / "stat.txt")
    return netlist


def report_figures(stat):
    """Print the cell count and area of the whole block from the Yosys statistics."""
    lines = stat.read_text().splitlines()
    cells = [line.split()[0] for line in lines if re.fullmatch(r"\s*\d+\s+\S+\s+cells", line)]
    area = [line.split(":")[1].strip() for line in lines if "Chip area for top module" in line]
    if not cells or not area:
        sys.exit(f"gate: no cell count or area in {stat}")
    print(f"gate: netlist of {cells[-1]} cells, {float(area[0]):.0f} um2 at the slow corner", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", default=CASES)
    parser.add_argument("--synth-only", action="store_true", help="write the netlist and stop")
    args = parser.parse_args()

    platform = flow_home()
    out = BUILD / "n16_mlse"
    netlist = synthesize(platform, out)
    if args.synth_only:
        print(f"gate: netlist written to {netlist}, no case run", flush=True)
        return

    # Compile the netlist with the RVT cell models, started from X
    cells = sorted((platform / "verilog" / "stdcell").glob("*RVT*.v"))
    cells.append(platform / "verilog" / "stdcell" / "empty.v")
    runner = Icarus()
    started = time.monotonic()
    runner.build(sources=[str(netlist), *map(str, cells)], hdl_toplevel="jw_rxdsp", build_dir=out / "sim",
                 always=True, timescale=("1ns", "1ps"))
    print(f"gate: Icarus build took {time.monotonic() - started:.0f} s", flush=True)

    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(ROOT / "dv" / "tests"), str(ROOT / "dv" / "gate")]),
           "JW_GATE_LANES": str(PARAMS["N_LANES"]), "JW_GATE_MLSE": str(PARAMS["MLSE_EN"])}
    failed = []
    for case in args.cases:
        started = time.monotonic()
        test_dir = out / f"run_{case}"
        results = test_dir / "results.xml"
        results.unlink(missing_ok=True)
        print(f"gate: {case} started", flush=True)
        try:
            runner.test(test_module="test_gate", hdl_toplevel="jw_rxdsp", testcase=case, build_dir=out / "sim",
                        test_dir=test_dir, results_xml=str(results), extra_env=env)
        except SystemExit as stop:
            exit_code = stop.code
        else:
            exit_code = 0
        try:
            simrun.judge("test_gate", results, exit_code)
        except AssertionError as error:
            failed.append(case)
            print(f"gate: {case} FAILED ({error})", flush=True)
        except RuntimeError as error:
            failed.append(case)
            print(f"gate: {case} ERROR ({error})", flush=True)
        else:
            print(f"gate: {case} passed", flush=True)
        print(f"gate: {case} took {time.monotonic() - started:.0f} s", flush=True)
    if failed:
        sys.exit(f"gate: {len(failed)} of {len(args.cases)} cases failed: {' '.join(failed)}")
    print(f"gate: all {len(args.cases)} cases passed", flush=True)


if __name__ == "__main__":
    main()
