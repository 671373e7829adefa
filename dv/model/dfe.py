"""Speculative one-tap DFE."""

import numpy as np

from .fixed import E_W, clipped, sat


def dfe_word(y, tables, carry):
    """Decide one word serially; returns d, e, e clip flags and the new carry."""
    y = np.asarray(y, dtype=np.int64)
    chain = dfe_maps(y, tables.spec_thr)

    # compose the lane maps as a prefix, doubling the span each step
    step = 1
    while step < len(chain):
        chain = np.concatenate([chain[:step], np.take_along_axis(chain[step:], chain[:-step], axis=1)])
        step *= 2
    d = chain[:, int(carry)].astype(np.int64)
    state = int(d[-1])
    previous = np.concatenate([[int(carry)], d[:-1]])
    raw = y - tables.ref[d, previous]
    return d, sat(raw, E_W), clipped(raw, E_W), state


def dfe_maps(y, spec_thr):
    """Per-lane 4-entry maps from the previous decision to the current one."""
    y = np.asarray(y, dtype=np.int64)
    return (y[:, None, None] > np.asarray(spec_thr)[None, :, :]).sum(axis=1)
