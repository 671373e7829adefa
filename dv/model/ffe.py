"""Feed-forward equalizer."""

import numpy as np

from .fixed import MAIN_TAP, N_PRE, N_TAPS, TAP_ONE, Y_W, clipped, sat

HISTORY = N_TAPS - N_PRE - 1


def default_taps():
    taps = np.zeros(N_TAPS, dtype=np.int64)
    taps[MAIN_TAP] = TAP_ONE
    return taps


def ffe_stream(x, taps):
    """Filter a stream: y[n] = sat_8((sum c[k]*x[n+4-k] + 64) >>> 7), zero outside x.

    Returns y and the per-symbol clip flags.
    """
    x = np.asarray(x, dtype=np.int64)
    taps = np.asarray(taps, dtype=np.int64)
    padded = np.concatenate([np.zeros(HISTORY, dtype=np.int64), x,
                             np.zeros(N_PRE, dtype=np.int64)])
    acc = np.zeros(len(x), dtype=np.int64)
    for k in range(N_TAPS):
        start = HISTORY + N_PRE - k
        acc += taps[k] * padded[start:start + len(x)]
    value = (acc + 64) >> 7
    return sat(value, Y_W), clipped(value, Y_W)


def ffe_word(x_before, x_cur, x_next, taps):
    """Equalize word m from the S3 words before it (oldest first, or one word), m and m+1.

    With fewer than 19 lanes a word also needs samples of word m-2, so x_before may hold
    several words.
    """
    n_lanes = len(x_cur)
    if np.ndim(x_before) == 1:
        x_before = [x_before]
    before = np.concatenate([np.asarray(w, dtype=np.int64) for w in x_before])
    assert len(before) >= HISTORY
    stream = np.concatenate([before[-HISTORY:], x_cur, x_next]).astype(np.int64)
    taps = np.asarray(taps, dtype=np.int64)

    # take every tap at once, row i holding x[i + 4 - k] in reverse tap order
    windows = np.lib.stride_tricks.sliding_window_view(stream[:n_lanes + N_TAPS - 1], N_TAPS)
    acc = windows @ taps[::-1]
    value = (acc + 64) >> 7
    return sat(value, Y_W), clipped(value, Y_W)
