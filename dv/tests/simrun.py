"""Build and run cocotb tests on Verilator from pytest."""

import fcntl
import os
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results

ROOT = Path(__file__).resolve().parents[2]
# A mutant run points JW_RTL_DIR at a modified copy of rtl/ and JW_BUILD_DIR at its own build folder
RTL = Path(os.environ.get("JW_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("JW_BUILD_DIR", ROOT / "build"))


class TopPortsVerilator(Verilator):
    """Verilator runner that makes only the top-level ports visible to cocotb."""

    def _build_command(self):
        # Replace --public-flat-rw, which keeps every internal signal and makes the model
        # run about six times slower at 144 lanes; the tests drive and read top-level ports only.
        commands = super()._build_command()
        verilate = commands[0]
        index = verilate.index("--public-flat-rw")
        verilate[index:index + 1] = ["--public-depth", "1"]
        return commands


def read_filelist(name):
    """Return the source paths of an rtl/ file list, relative entries resolved."""
    sources = []
    for line in (RTL / name).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            sources.append(RTL / line)
    return sources


def run(build_name, toplevel, sources, test_module, parameters=None, testcase=None,
        seed=1, extra_build_args=(), plusargs=(), extra_env=None, run_tag=""):
    """Build once per build_name and run the cocotb module; fail on any failed or missing test."""
    runner = TopPortsVerilator()
    build_dir = BUILD / build_name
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
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(ROOT / "dv" / "tests")])}
    if extra_env:
        env.update(extra_env)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        build_dir=build_dir,
        test_dir=build_dir / f"run_{test_module}_{testcase or 'all'}{run_tag}",
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        extra_env=env,
    )
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} failed"
