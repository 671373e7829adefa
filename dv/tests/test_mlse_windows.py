"""Windowed MLSE against an unbounded-traceback serial Viterbi.

Both detectors run on the same 8-bit y with the same references, branch-metric clip and
tie rules. The channel is PAM4 at the default levels through the 1+alpha*D target with
white Gaussian noise, rounded and clipped to 8 bits, and the noise is set per alpha so
that the serial Viterbi makes about 4e-4 symbol errors. The serial Viterbi is exact over
2 million symbols per seed (see model.mlse.viterbi_serial_blocked), and every symbol
with full windows on both sides is compared. Each window starts its warm-up from the
decision of a serial DFE on the same y. An error event is a run of consecutive
disagreeing symbols.

Run the file as a script with --study to print the table over window lengths and widths.
"""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import dfe, fixed, mlse, tables  # noqa: E402

SYMBOLS = 2_000_000
SEEDS = (11, 12, 13)
ALPHA_LARGEST = 48
ALPHA_TYPICAL = 32
SIGMA = {60: 5.4, 56: 5.3, 48: 5.2, 32: 5.0, 16: 4.9}
COUNT_LIMIT = 5


def make_stream(alpha, sigma, seed, symbols=SYMBOLS):
    """Return transmitted symbols and quantized y for one seed."""
    rng = np.random.default_rng(seed)
    level = np.array(tables.DEFAULT_LEVELS, dtype=np.float64)
    symbol = rng.integers(0, 4, symbols)
    previous = np.concatenate([[0], symbol[:-1]])
    clean = level[symbol] + alpha / 64.0 * level[previous]
    y = np.clip(np.round(clean + rng.normal(0.0, sigma, symbols)), -128, 127).astype(np.int64)
    return symbol, y


def count_events(mask):
    """Number of runs of True in a boolean array."""
    mask = np.asarray(mask, dtype=np.int8)
    return int(np.count_nonzero(np.diff(np.concatenate([[0], mask])) == 1))


def serial_decisions(alpha, sigma, seeds, bm_diff_w, symbols=SYMBOLS):
    """Transmitted symbols, y, DFE and serial Viterbi decisions for every seed."""
    table = tables.make_tables(tables.ThrBank(alpha=alpha))
    streams = [make_stream(alpha, sigma, seed, symbols) for seed in seeds]
    symbol = np.stack([s for s, _ in streams])
    y = np.stack([v for _, v in streams])
    tentative = np.stack([dfe.dfe_word(v, table, 0)[0] for v in y])
    serial = mlse.viterbi_serial_blocked(y, table.ref, bm_diff_w)
    return table.ref, symbol, y, tentative, serial


def compare(ref, symbol, y, tentative, serial, warm, look, bm_diff_w):
    """Per-seed disagreement counts of the windowed detector against the serial one."""
    rows = []
    for index in range(len(y)):
        first, windowed, spread = mlse.mlse_stream(y[index], tentative[index], ref, warm, look,
                                                   bm_diff_w, return_spread=True)
        reference = serial[index, first:first + len(windowed)]
        differ = windowed != reference
        rows.append({
            "symbols": len(windowed),
            "disagree": int(differ.sum()),
            "events": count_events(differ),
            "ser_serial": float(np.mean(reference != symbol[index, first:first + len(windowed)])),
            "ser_dfe": float(np.mean(tentative[index] != symbol[index])),
            "spread": spread,
        })
    return rows


def check_alpha(alpha):
    print(f"alpha {alpha}/64, sigma {SIGMA[alpha]}, W {fixed.MLSE_WARM}, T {fixed.MLSE_LOOK}, "
          f"BM_DIFF_W {fixed.BM_DIFF_W}, PM_W {fixed.PM_W}", flush=True)
    start = time.time()
    ref, symbol, y, tentative, serial = serial_decisions(alpha, SIGMA[alpha], SEEDS,
                                                         fixed.BM_DIFF_W)
    print(f"  serial Viterbi done in {time.time() - start:.1f} s", flush=True)
    rows = compare(ref, symbol, y, tentative, serial, fixed.MLSE_WARM, fixed.MLSE_LOOK,
                   fixed.BM_DIFF_W)
    for seed, row in zip(SEEDS, rows):
        print(f"  seed {seed}: {row['disagree']} symbols in {row['events']} events over "
              f"{row['symbols']} symbols, serial SER {row['ser_serial']:.2e}, "
              f"DFE SER {row['ser_dfe']:.2e}, candidate spread {row['spread']}", flush=True)
    return rows


def assert_rows(rows):
    for row in rows:
        assert row["symbols"] >= SYMBOLS - 64
        assert 1e-4 <= row["ser_serial"] <= 1e-3, "noise level outside the intended SER range"
        assert row["disagree"] <= COUNT_LIMIT
        assert row["spread"] < 1 << (fixed.PM_W - 1)


def test_windows_largest_alpha():
    assert_rows(check_alpha(ALPHA_LARGEST))


def test_windows_typical_alpha():
    assert_rows(check_alpha(ALPHA_TYPICAL))


def study(warm_list, look_list, width_list, alphas, seeds):
    """Print one line per (alpha, BM_DIFF_W, W, T)."""
    print("| alpha | BM_DIFF_W | W | T | disagreeing symbols per seed | events per seed | "
          "max spread |")
    for alpha in alphas:
        for width in width_list:
            ref, symbol, y, tentative, serial = serial_decisions(alpha, SIGMA[alpha], seeds,
                                                                 width)
            ser = np.mean(serial != symbol)
            print(f"# alpha {alpha}: serial SER {ser:.2e}", flush=True)
            for warm in warm_list:
                for look in look_list:
                    rows = compare(ref, symbol, y, tentative, serial, warm, look, width)
                    counts = " ".join(str(r["disagree"]) for r in rows)
                    events = " ".join(str(r["events"]) for r in rows)
                    spread = max(r["spread"] for r in rows)
                    print(f"| {alpha} | {width} | {warm} | {look} | {counts} | {events} | "
                          f"{spread} |", flush=True)


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--study", action="store_true")
    parser.add_argument("--warm", type=int, nargs="+", default=[8, 12, 16])
    parser.add_argument("--look", type=int, nargs="+", default=[8, 12, 16])
    parser.add_argument("--width", type=int, nargs="+", default=[7])
    parser.add_argument("--alpha", type=int, nargs="+", default=[ALPHA_LARGEST, ALPHA_TYPICAL])
    args = parser.parse_args()
    if args.study:
        study(args.warm, args.look, args.width, args.alpha, SEEDS)
    else:
        test_windows_largest_alpha()
        test_windows_typical_alpha()
