"""Test order, markers and the per-build summary of the 144-lane cases"""

import re

import pytest

# Rough run time of the long tests in seconds on one core, by node id prefix, from their cycle
# counts at 144 lanes. The parallel run starts the longest tests first, so that the workers end
# close together.
LONG_TESTS = {
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[mlse-adaptation_target]": 400,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[mlse-error_rate_adapting]": 400,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[mlse-long_run_loops]": 300,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[mlse-converging_eye]": 400,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[dfe-steady_search]": 300,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[dfe-converging_eye]": 300,
    "dv/tests/test_top_cdr.py::test_top_cdr_two_phases_sim[mlse-": 300,
    "dv/tests/test_top_cdr.py::test_top_cdr_two_phases_sim[dfe-": 150,
    "dv/tests/test_top_cdr.py::test_top_cdr_full_sim[dfe-side_zero_capture]": 200,
    "dv/tests/test_top_cdr.py::test_top_cdr_full_sim[dfe-offset_step]": 200,
    "dv/tests/test_top_cdr.py::test_top_cdr_full_sim[dfe-cold_start_other_offsets]": 400,
    "dv/tests/test_top_cdr.py::test_top_cdr_full_sim[dfe-": 150,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[dfe-error_rate_long_reach]": 200,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[dfe-optical_eye]": 200,
    "dv/tests/test_top_saturation.py::test_saturation_full_mlse[burst_plus_200_hold_set]": 150,
    "dv/tests/test_top_saturation.py::test_saturation_full[burst_drops_lock]": 200,
    "dv/tests/test_top_saturation.py::test_saturation_full_mlse[burst_plus_200_hold_clear]": 130,
    "dv/tests/test_top_front_est.py::test_front_est_full[mismatch_after_lock]": 210,
    "dv/tests/test_top_front_est.py::test_front_est_full[mismatch_convergence]": 130,
    "dv/tests/test_top_full.py::test_top_full_sim[dfe-jitter_transfer]": 110,
    "dv/tests/test_top_full.py::test_top_full_sim[dfe-error_rate]": 110,
    "dv/tests/test_top_front_est.py::test_front_est_full": 100,
    "dv/tests/test_top_full.py::test_top_full_sim[dfe-lock_plus_200_gaps_burst]": 90,
    "dv/tests/test_top_full.py::test_top_full_sim[dfe-lock_other_offsets]": 80,
    "dv/tests/test_top_full.py::test_top_full_sim[dfe-integrator_limits]": 80,
    "dv/tests/test_top_saturation.py::test_saturation_full[": 80,
    "dv/tests/test_top_saturation.py::test_saturation_full_mlse[": 70,
    "dv/tests/test_top_full.py::test_top_full_sim": 60,
    "dv/tests/test_top_saturation.py::test_lock_eight_phases[200-3]": 60,
    "dv/tests/test_top_saturation.py::test_lock_eight_phases[200-6]": 60,
    "dv/tests/test_top_saturation.py::test_lock_eight_phases[200-": 50,
    "dv/tests/test_top_saturation.py::test_lock_eight_phases": 30,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim": 200,
    "dv/tests/test_top_cdr.py::test_top_cdr_full_sim": 300,
    "dv/tests/test_top_adapt.py::test_top_adapt_exact_sim[alpha_max_stop_exact-1]": 100,
    "dv/tests/test_top_adapt.py::test_top_adapt_exact_sim[alpha_max_stop_exact-0]": 50,
    "dv/tests/test_top_adapt.py::test_top_adapt_exact_sim[search_exact": 80,
    "dv/tests/test_top_adapt.py::test_top_adapt_exact_sim": 25,
    "dv/tests/test_alpha_search_unit.py": 20,
    "dv/tests/test_front_est.py": 60,
    "dv/tests/test_front_unit.py::test_front_unit_sim": 25,
    "dv/tests/test_level_smoke.py": 25,
    "dv/tests/test_top_monitor.py": 20,
}


# The 144-lane cases of other files, with the build each runs on
OTHER_FULL_SIZE = {
    "dv/tests/test_top_saturation.py::test_saturation_full[": "dfe",
    "dv/tests/test_top_saturation.py::test_saturation_full_mlse[": "mlse",
    "dv/tests/test_top_saturation.py::test_lock_eight_phases[": "dfe",
    "dv/tests/test_top_front_est.py::test_front_est_full[": "dfe",
}


def pytest_configure(config):
    config.addinivalue_line("markers", "lanes144: a 144-lane top-level case, run by make test-full")
    config.addinivalue_line("markers", "full_only: a 144-lane case that make test leaves to make test-full")


def other_build(nodeid):
    return next((build for prefix, build in OTHER_FULL_SIZE.items() if nodeid.startswith(prefix)), None)


def full_size_build(nodeid):
    """Return the build of a 144-lane case, or None for any other test."""
    found = re.search(r"\[(mlse|dfe)-", nodeid)
    return found.group(1) if found else other_build(nodeid)


def expected_seconds(nodeid):
    """Return the listed time of the longest matching prefix, 0 for a short test."""
    matches = [prefix for prefix in LONG_TESTS if nodeid.startswith(prefix)]
    return LONG_TESTS[max(matches, key=len)] if matches else 0


@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(config, items):
    # Mark the 144-lane cases of other files for make test-full, before -m selects
    for item in items:
        if other_build(item.nodeid):
            item.add_marker("lanes144")

    # Sort the long tests first, the rest in their collected order
    ordered = sorted(items, key=lambda item: -expected_seconds(item.nodeid))

    # Pair the longest with the shortest of the first two per worker, because xdist hands every
    # worker two consecutive tests at the start
    workers = getattr(config, "workerinput", {}).get("workercount", 1)
    head = ordered[:2 * workers]
    paired = []
    for index in range(len(head) // 2):
        paired += [head[index], head[len(head) - 1 - index]]
    if len(head) % 2:
        paired.append(head[len(head) // 2])
    items[:] = paired + ordered[2 * workers:]


def pytest_terminal_summary(terminalreporter):
    # List the outcome and time of every 144-lane case, grouped by build
    rows = {}
    for outcome in ("passed", "failed", "xfailed", "xpassed", "skipped", "error"):
        for report in terminalreporter.stats.get(outcome, []):
            nodeid = getattr(report, "nodeid", "")
            build = full_size_build(nodeid)
            if build is None or (report.when != "call" and outcome not in ("skipped", "error")):
                continue
            rows.setdefault(build, []).append((nodeid.split("::")[-1], outcome, getattr(report, "duration", 0.0)))
    for build in sorted(rows):
        terminalreporter.write_sep("-", f"144 lanes, MLSE_EN = {int(build == 'mlse')}")
        for name, outcome, seconds in sorted(rows[build]):
            terminalreporter.write_line(f"{outcome:8s} {seconds:8.1f} s  {name}")
