"""Speculative one-tap DFE."""

import numpy as np

from .fixed import E_W, clipped, sat


# A lane map packed into one byte holds its decision for previous decision c in bits 2c+1:2c
MAP_SHIFTS = 2 * np.arange(4)


def _compose_table():
    """COMPOSE[a, b] is the packed map of b applied after a."""
    entries = (np.arange(256)[:, None] >> MAP_SHIFTS) & 3
    composed = entries[np.arange(256)[None, :, None], entries[:, None, :]]
    return (composed << MAP_SHIFTS).sum(axis=-1).astype(np.intp)


COMPOSE = _compose_table()


def dfe_word(y, tables, carry):
    """Decide one word serially; returns d, e, e clip flags and the new carry."""
    y = np.asarray(y, dtype=np.int64)
    chain = (dfe_maps(y, tables.spec_thr) << MAP_SHIFTS).sum(axis=1)

    # compose the lane maps as a prefix, doubling the span each step
    step = 1
    while step < len(chain):
        chain = np.concatenate([chain[:step], COMPOSE[chain[:-step], chain[step:]]])
        step *= 2
    d = (chain >> (2 * int(carry))) & 3
    state = int(d[-1])
    previous = np.concatenate([[int(carry)], d[:-1]])
    raw = y - tables.ref[d, previous]
    return d, sat(raw, E_W), clipped(raw, E_W), state


def dfe_maps(y, spec_thr):
    """Per-lane 4-entry maps from the previous decision to the current one."""
    y = np.asarray(y, dtype=np.int64)
    return (y[:, None, None] > np.asarray(spec_thr)[None, :, :]).sum(axis=1)
