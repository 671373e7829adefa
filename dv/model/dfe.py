"""Speculative one-tap DFE."""

import numpy as np

from .fixed import E_W, clipped, sat


def dfe_word(y, tables, carry):
    """Decide one word serially; returns d, e, e clip flags and the new carry."""
    y = np.asarray(y, dtype=np.int64)
    maps = dfe_maps(y, tables.spec_thr).tolist()
    d_list = []
    state = int(carry)
    for lane_map in maps:
        state = lane_map[state]
        d_list.append(state)
    d = np.array(d_list, dtype=np.int64)
    previous = np.concatenate([[int(carry)], d[:-1]])
    raw = y - tables.ref[d, previous]
    return d, sat(raw, E_W), clipped(raw, E_W), state


def dfe_maps(y, spec_thr):
    """Per-lane 4-entry maps from the previous decision to the current one."""
    y = np.asarray(y, dtype=np.int64)
    return (y[:, None, None] > np.asarray(spec_thr)[None, :, :]).sum(axis=1)
