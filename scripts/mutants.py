#!/usr/bin/env python3
"""Draw one-line RTL mutants once, and run each against the test that must catch it."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    (">>> ", ">> "),
    ("(!", "("),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
]

CONTROL = re.compile(
    r"valid|mark|enable|lock|state|count|cnt|sweep|dir|swap|flight|ready|sel|captured|"
    r"epoch|sync|window|limit|if \(|case|wr|rd|clear|run"
)
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|input|output|typedef|`)")


def candidate_lines(path):
    """Yield (line number, text, kind) for lines that one operator of the list can change."""
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP.match(text):
            continue
        body = text.split("//")[0]
        if " <= " in body:
            # Mutate only the right-hand side of a nonblocking assignment
            body = body.split(" <= ", 1)[1]
        if any(old in body for old, _ in OPERATORS):
            kind = "control" if CONTROL.search(text) else "data"
            yield number, text, kind


def mutate(text):
    """Apply the first operator of the list that the line holds, after any nonblocking arrow."""
    head, arrow, tail = text.partition(" <= ")
    if not arrow:
        head, tail = "", text
    code, hash_mark, comment = tail.partition("//")
    for old, new in OPERATORS:
        if old in code:
            return head + arrow + code.replace(old, new, 1) + hash_mark + comment
    return None


def shuf_pick(items, count):
    """Pick count items with shuf, as the sign-off asks."""
    if not items:
        return []
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count)], input=listing, capture_output=True, text=True, check=True
    )
    return [items[int(line)] for line in result.stdout.split()]


def draw(args):
    """Add rows for one unit to the table; earlier rows are never redrawn."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    per_kind = {"control": [], "data": []}
    for argument in args.files:
        # Limit the draw to a line range when the file is given as FILE:FIRST-LAST
        name, _, span = argument.partition(":")
        first, last = (int(value) for value in span.split("-")) if span else (1, sys.maxsize)
        found = 0
        for number, text, kind in candidate_lines(ROOT / name):
            if first <= number <= last and (name, str(number)) not in taken:
                per_kind[kind].append((name, number, text, kind))
                found += 1
        print(f"draw: {argument} has {found} candidate lines", flush=True)
    control_count = args.control if args.control is not None else (args.count + 1) // 2
    picks = shuf_pick(per_kind["control"], control_count)
    picks += shuf_pick(per_kind["data"], args.count - len(picks))
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for name, number, text, kind in picks:
        new_text = mutate(text)
        rows.append(
            {
                "id": str(next_id),
                "unit": args.unit,
                "file": name,
                "line": str(number),
                "kind": kind,
                "old": text.strip(),
                "new": new_text.strip(),
                "test": args.test,
            }
        )
        print(f"drawn {next_id}: {name}:{number} [{kind}] {text.strip()}")
        next_id += 1
    write_table(rows)


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def apply_mutant(row, rtl_copy):
    """Replace the drawn line in the copy; return False when the line is gone."""
    path = rtl_copy / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().splitlines(keepends=True)
    # Match with runs of blanks collapsed, so that a line realigned by the formatter is still found
    wanted = " ".join(row["old"].split())
    matches = [index for index, text in enumerate(lines) if " ".join(text.split()) == wanted]
    if not matches:
        return False
    hint = int(row["line"]) - 1
    index = min(matches, key=lambda candidate: abs(candidate - hint))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_one(row, prove_now=False):
    """Run one mutant; return its outcome: killed, proved, listed, survived, unproved, unbuilt or gone."""
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    if not apply_mutant(row, work / "rtl"):
        print(f"mutant {row['id']}: line gone ({row['file']})", flush=True)
        return "gone"
    # Refuse a mutant that slang does not elaborate, as lint and synthesis would
    errors = slang_errors(work / "rtl")
    if errors:
        print(f"mutant {row['id']}: does not build: {errors}", flush=True)
        return "unbuilt"

    # Equivalence proofs take minutes each, so they run only when asked for
    if row["test"].endswith(".eqy"):
        if prove_now:
            return prove(row, work)
        print(f"mutant {row['id']}: line found, proof {row['test']} runs with --prove", flush=True)
        return "listed"
    # Build the copy with the coverage options of make test, so that its unchanged objects come
    # from the object cache; make coverage never reads the data under build/mutants
    env = dict(os.environ, JW_RTL_DIR=str(work / "rtl"), JW_BUILD_DIR=str(work / "build"))
    print(f"mutant {row['id']}: {row['file']} '{row['old']}' -> '{row['new']}', running {row['test']}",
          flush=True)
    started = time.monotonic()
    result = subprocess.run(
        [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]],
        cwd=ROOT,
        env=env,
        capture_output=True,
        text=True,
    )
    log = work / "pytest.log"
    log.write_text(result.stdout + result.stderr)
    if "Exiting due to" in result.stdout + result.stderr:
        outcome = "unbuilt"
    elif result.returncode != 0:
        outcome = "killed"
    else:
        outcome = "survived"
    print(f"mutant {row['id']}: {outcome} in {time.monotonic() - started:.0f} s", flush=True)
    return outcome


def slang_errors(rtl_copy):
    """Elaborate the full build of a copy with slang; return its first error, empty when it elaborates."""
    if shutil.which("slang") is None:
        return "slang not found"
    sources = [line.strip() for line in (rtl_copy / "jw_rxdsp.f").read_text().splitlines()
               if line.strip() and not line.strip().startswith("//")]
    result = subprocess.run(
        ["slang", "--quiet", "--top", "jw_rxdsp", "-G", "MLSE_EN=1", "-G", "MON_EN=1", *sources],
        cwd=rtl_copy,
        capture_output=True,
        text=True,
    )
    if result.returncode == 0:
        return ""
    lines = [line for line in (result.stdout + result.stderr).splitlines() if "error" in line]
    return lines[0] if lines else f"slang exit code {result.returncode}"


def prove(row, work):
    """Prove the mutant equivalent with its eqy config; return proved, or unproved when eqy fails."""
    print(f"mutant {row['id']}: {row['file']} '{row['old']}' -> '{row['new']}', proving with {row['test']}",
          flush=True)
    if shutil.which("eqy") is None:
        print(f"mutant {row['id']}: eqy not found", flush=True)
        return "unproved"
    started = time.monotonic()
    result = subprocess.run(
        ["eqy", "-f", "-j", "1", "-d", str(work / "eqy"), row["test"]],
        cwd=ROOT,
        capture_output=True,
        text=True,
    )
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    outcome = "proved" if result.returncode == 0 and "DONE (PASS" in result.stdout else "unproved"
    print(f"mutant {row['id']}: {outcome} in {time.monotonic() - started:.0f} s", flush=True)
    return outcome


def run(args):
    rows = read_table()
    joined = set(args.units.split(",")) if args.units else None
    chosen = set(args.ids.split(",")) if args.ids else None
    selected = [row for row in rows if (joined is None or row["unit"] in joined)
                and (chosen is None or row["id"] in chosen)
                and (not args.prove or row["test"].endswith(".eqy"))]

    # Start the top-level tests first, because their model builds take longest
    selected.sort(key=lambda row: "test_top_" not in row["test"])
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args.prove), selected))
    tally = {name: [] for name in ("killed", "proved", "listed", "survived", "unproved", "unbuilt", "gone")}
    for row, outcome in zip(selected, outcomes):
        tally[outcome].append(row["id"])
    print(
        f"mutants: {len(tally['killed'])} killed, {len(tally['proved'])} proved equivalent, "
        f"{len(tally['listed'])} with a proof not run here {tally['listed']}, "
        f"{len(tally['survived'])} survived {tally['survived']}, {len(tally['unproved'])} not proved "
        f"{tally['unproved']}, {len(tally['unbuilt'])} do not build {tally['unbuilt']}, "
        f"{len(tally['gone'])} lines gone {tally['gone']}"
    )
    known = read_known(args.known)
    unexpected = [ident for ident in tally["survived"] + tally["unproved"] + tally["unbuilt"] + tally["gone"]
                  if ident not in known]
    for ident in sorted(known, key=int):
        if ident in tally["killed"] + tally["proved"]:
            print(f"mutant {ident}: listed as a known survivor but now killed or proved; remove it from the list")
    if unexpected:
        print(f"mutants: FAILED, not killed, not proved and not listed as known: {unexpected}")
        return 1
    print("mutants: every mutant is killed, proved equivalent or listed as a known survivor")
    return 0


def read_known(path):
    """Return the ids of the survivors listed, with a reason, as known issues."""
    if not path:
        return set()
    known = set()
    for line in Path(path).read_text().splitlines():
        fields = line.split("\t")
        if fields and fields[0].isdigit():
            if len(fields) < 2 or not fields[1].strip():
                raise SystemExit(f"{path}: mutant {fields[0]} has no reason")
            known.add(fields[0])
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--control", type=int, default=None)
    draw_parser.add_argument("files", nargs="+", help="files, each optionally limited to lines as FILE:FIRST-LAST")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="", help="comma-separated mutant ids, all when empty")
    run_parser.add_argument("--prove", action="store_true", help="run the eqy proofs and nothing else")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--known", default="", help="list of known survivors with reasons")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
