"""Test order for parallel runs"""

# Rough run time of the long tests in seconds on one core, by node id prefix, from their cycle
# counts at 144 lanes. The parallel run starts the longest tests first, so that the workers end
# close together.
LONG_TESTS = {
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[cold_start_lock]": 240,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[error_rate_adapting]": 200,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[error_rate_long_reach]": 200,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[optical_eye]": 200,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[adaptation_target]": 160,
    "dv/tests/test_top_adapt.py::test_top_adapt_full_sim[long_run_loops]": 150,
    "dv/tests/test_top_saturation.py::test_saturation_full_mlse[burst_plus_200_hold_set]": 150,
    "dv/tests/test_top_saturation.py::test_saturation_full_mlse[burst_plus_200_hold_clear]": 130,
    "dv/tests/test_top_front_est.py::test_front_est_full[mismatch_after_lock]": 210,
    "dv/tests/test_top_front_est.py::test_front_est_full[mismatch_convergence]": 130,
    "dv/tests/test_top_full.py::test_top_full_sim[jitter_transfer]": 110,
    "dv/tests/test_top_full.py::test_top_full_sim[error_rate]": 110,
    "dv/tests/test_top_front_est.py::test_front_est_full": 100,
    "dv/tests/test_top_full.py::test_top_full_sim[lock_plus_200_gaps_burst]": 90,
    "dv/tests/test_top_full.py::test_top_full_sim[lock_other_offsets]": 80,
    "dv/tests/test_top_full.py::test_top_full_sim[integrator_limits]": 80,
    "dv/tests/test_top_saturation.py::test_saturation_full[": 80,
    "dv/tests/test_top_saturation.py::test_saturation_full_mlse[": 70,
    "dv/tests/test_top_full.py::test_top_full_sim": 60,
    "dv/tests/test_top_saturation.py::test_lock_eight_phases[200-3]": 60,
    "dv/tests/test_top_saturation.py::test_lock_eight_phases[200-6]": 60,
    "dv/tests/test_top_saturation.py::test_lock_eight_phases[200-": 50,
    "dv/tests/test_top_saturation.py::test_lock_eight_phases": 30,
    "dv/tests/test_top_adapt.py::test_top_adapt_exact_sim": 25,
    "dv/tests/test_front_est.py": 60,
    "dv/tests/test_front_unit.py::test_front_unit_sim": 25,
    "dv/tests/test_level_smoke.py": 25,
    "dv/tests/test_top_monitor.py": 20,
}


def expected_seconds(nodeid):
    """Return the listed time of the longest matching prefix, 0 for a short test."""
    matches = [prefix for prefix in LONG_TESTS if nodeid.startswith(prefix)]
    return LONG_TESTS[max(matches, key=len)] if matches else 0


def pytest_collection_modifyitems(config, items):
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
