"""Windowed MLSE and the unbounded-traceback serial Viterbi."""

import numpy as np

from .fixed import BM_DIFF_W, MLSE_LOOK, MLSE_WARM, MLSE_WIN

BIG = 1 << 40
OLD_STATE = np.arange(4, dtype=np.int64)


def branch_metrics(y, ref, bm_diff_w=BM_DIFF_W):
    """Return BM[..., a, b] = D*D, D = clip(y - ref[a][b]) for every y."""
    limit = (1 << (bm_diff_w - 1)) - 1
    y = np.asarray(y, dtype=np.int64)
    ref = np.asarray(ref, dtype=np.int64)
    diff = np.minimum(np.maximum(y[..., None, None] - ref, -limit), limit)
    return diff * diff


def start_metrics(start, rows, bm_diff_w=BM_DIFF_W):
    """Path metrics at the start of the warm-up.

    With start given (one tentative state per row), that state starts at 0 and the others one
    largest branch metric behind. Without it every state starts at 0, as in the serial Viterbi.
    """
    if start is None:
        return np.zeros((rows, 4), dtype=np.int64)
    limit = (1 << (bm_diff_w - 1)) - 1
    start = np.asarray(start, dtype=np.int64).reshape(rows)
    pm = np.full((rows, 4), limit * limit, dtype=np.int64)
    pm[np.arange(rows), start] = 0
    return pm


def acs(pm, bm):
    """One add-compare-select step: pm (..., 4), bm (..., 4 new, 4 old)."""
    cand = pm[..., None, :] + bm
    return cand.min(axis=-1), cand.argmin(axis=-1), cand


def decide_windows(y_windows, ref, warm=MLSE_WARM, look=MLSE_LOOK, bm_diff_w=BM_DIFF_W,
                   win=MLSE_WIN, return_spread=False, start=None):
    """Decide the middle win symbols of every row of y_windows (rows: warm + win + look symbols).

    ref is one 4x4 table or one table per row. start is the tentative state before the first
    symbol of every row (see start_metrics). Ties go to the lowest predecessor and the lowest
    final state.
    """
    y_windows = np.asarray(y_windows, dtype=np.int64)
    rows, length = y_windows.shape
    assert length == warm + win + look
    ref = np.asarray(ref, dtype=np.int64)
    pm = start_metrics(start, rows, bm_diff_w)
    spread = 0
    bm_all = None
    if rows * length < 100000:
        bm_all = branch_metrics(y_windows, ref if ref.ndim == 2 else ref[:, None], bm_diff_w)
        bm_all = (bm_all << 2) | OLD_STATE

    # forward recursion
    # Every metric is kept times four with its predecessor in the two low bits, so one minimum
    # gives the new metric and its predecessor, the lowest one on a tie as argmin would take.
    # A long stream keeps only the predecessors, to save memory.
    best = np.zeros((rows, length if bm_all is not None else 1, 4), dtype=np.int64)
    preds = None if bm_all is not None else np.zeros((rows, length, 4), dtype=np.int8)
    keyed = pm << 2
    for step in range(length):
        if bm_all is None:
            slot = 0
            bm = (branch_metrics(y_windows[:, step], ref, bm_diff_w) << 2) | OLD_STATE
        else:
            slot = step
            bm = bm_all[:, step]
        cand = keyed[..., None, :] + bm
        best[:, slot] = cand.min(axis=-1)
        if preds is not None:
            preds[:, step] = best[:, slot] & 3
        if return_spread:
            metrics = cand >> 2
            spread = max(spread, int((metrics.max(axis=(1, 2)) - metrics.min(axis=(1, 2))).max()))
        keyed = best[:, slot] & ~3
    pm = keyed >> 2
    if preds is None:
        preds = best & 3

    # traceback from the best final state
    state = np.argmin(pm, axis=1)
    row_index = np.arange(rows)
    decisions = np.zeros((rows, win), dtype=np.int64)
    for step in range(length - 1, warm - 1, -1):
        if step < warm + win:
            decisions[:, step - warm] = state
        state = preds[row_index, step, state]
    if return_spread:
        return decisions, spread
    return decisions


def mlse_word(y_prev, y_cur, y_next, d_prev, d_cur, ref, warm=MLSE_WARM, look=MLSE_LOOK,
              bm_diff_w=BM_DIFF_W):
    """Decide one word from the y words before, at and after it and the tentative decisions."""
    n_lanes = len(y_cur)
    stream = np.concatenate([y_prev, y_cur, y_next]).astype(np.int64)
    tentative = np.concatenate([d_prev, d_cur]).astype(np.int64)
    starts = n_lanes + MLSE_WIN * np.arange(n_lanes // MLSE_WIN)
    index = starts[:, None] + np.arange(-warm, MLSE_WIN + look)[None, :]
    decisions = decide_windows(stream[index], ref, warm, look, bm_diff_w,
                               start=tentative[starts - warm - 1])
    return decisions.reshape(-1)


def mlse_stream(y, d, ref, warm=MLSE_WARM, look=MLSE_LOOK, bm_diff_w=BM_DIFF_W,
                return_spread=False):
    """Windowed decisions over a long stream with tentative decisions d.

    Returns (first symbol, decisions) for whole windows.
    """
    y = np.asarray(y, dtype=np.int64)
    d = np.asarray(d, dtype=np.int64)
    first = ((warm + MLSE_WIN) // MLSE_WIN) * MLSE_WIN
    count = (len(y) - look - first) // MLSE_WIN
    starts = first + MLSE_WIN * np.arange(count)
    index = starts[:, None] + np.arange(-warm, MLSE_WIN + look)[None, :]
    result = decide_windows(y[index], ref, warm, look, bm_diff_w, return_spread=return_spread,
                            start=d[starts - warm - 1])
    if return_spread:
        return first, result[0].reshape(-1), result[1]
    return first, result.reshape(-1)


def viterbi_serial(y, ref, bm_diff_w=BM_DIFF_W):
    """Serial Viterbi over the whole sequence with full survivor memory (reference for short runs)."""
    y = np.asarray(y, dtype=np.int64)
    pm = np.zeros(4, dtype=np.int64)
    preds = np.zeros((len(y), 4), dtype=np.int64)
    for step, value in enumerate(y):
        bm = branch_metrics(value, ref, bm_diff_w)
        pm, preds[step], _ = acs(pm, bm)
    state = int(np.argmin(pm))
    decisions = np.zeros(len(y), dtype=np.int64)
    for step in range(len(y) - 1, -1, -1):
        decisions[step] = state
        state = preds[step, state]
    return decisions


def viterbi_serial_blocked(y, ref, bm_diff_w=BM_DIFF_W, block=8192, overlap=512):
    """Serial Viterbi over streams y (streams, symbols), computed in parallel blocks.

    Every block after the first is started ``overlap`` symbols early from five initial
    path-metric vectors (zero and the four one-hot vectors). When their normalized metrics
    agree before the first symbol of the block, the min-plus product of the overlap has
    tropical rank one, so the normalized metrics, and every survivor decision from there on,
    equal those of a run started at symbol 0. The function raises if any block fails that
    check. The traceback starts from the best final state and runs back over the full
    survivor memory, block by block from each possible end state.
    """
    y = np.atleast_2d(np.asarray(y, dtype=np.int64))
    ref = np.asarray(ref, dtype=np.int64)
    streams, length = y.shape
    blocks = -(-length // block)
    padded = np.zeros((streams, overlap + blocks * block), dtype=np.int64)
    padded[:, overlap:overlap + length] = y
    dummy = np.ones(overlap + blocks * block, dtype=bool)
    dummy[overlap:overlap + length] = False
    index = (np.arange(blocks) * block)[:, None] + np.arange(block + overlap)[None, :]
    y_blocks = padded[:, index]
    dummy_blocks = dummy[index]

    # five starting vectors: one-hot for the proof, zero for the first block
    pm = np.full((streams, blocks, 5, 4), BIG, dtype=np.int64)
    for state in range(4):
        pm[:, :, state, state] = 0
    pm[:, :, 4, :] = 0
    preds = np.zeros((streams, blocks, block, 4), dtype=np.int8)

    # forward recursion, all blocks at once
    for step in range(block + overlap):
        bm = branch_metrics(y_blocks[:, :, step], ref, bm_diff_w)
        bm = np.where(dummy_blocks[None, :, step, None, None], 0, bm)
        cand = pm[:, :, :, None, :] + bm[:, :, None, :, :]
        pred = np.argmin(cand, axis=-1)
        pm = np.take_along_axis(cand, pred[..., None], axis=-1)[..., 0]
        pm = np.minimum(pm, BIG)
        if step == overlap - 1:
            normal = pm - pm.min(axis=-1, keepdims=True)
            agree = (normal == normal[:, :, 4:5, :]).all(axis=(2, 3))
            agree[:, 0] = True
            if not agree.all():
                raise RuntimeError("blocked Viterbi: overlap too short for exact start")
        if step >= overlap:
            preds[:, :, step - overlap] = pred[:, :, 4]

    # traceback of every block from each end state
    # Padding after the last symbol has zero metrics, so its survivors all point at the best
    # final state (lowest index on a tie) and tracing from state 0 at the padded end is exact.
    path = np.zeros((streams, blocks, 4, block), dtype=np.int8)
    state = np.broadcast_to(np.arange(4, dtype=np.int64), (streams, blocks, 4)).copy()
    stream_index = np.arange(streams)[:, None, None]
    block_index = np.arange(blocks)[None, :, None]
    for step in range(block - 1, -1, -1):
        path[:, :, :, step] = state
        state = preds[stream_index, block_index, step, state]

    # chain the blocks back from the end
    decisions = np.zeros((streams, blocks, block), dtype=np.int64)
    rows = np.arange(streams)
    end_state = np.zeros(streams, dtype=np.int64)
    for block_number in range(blocks - 1, -1, -1):
        decisions[:, block_number] = path[rows, block_number, end_state]
        first_state = decisions[:, block_number, 0]
        if block_number > 0:
            end_state = preds[rows, block_number, 0, first_state].astype(np.int64)
    return decisions.reshape(streams, -1)[:, :length]
