#!/usr/bin/env python3
"""Merge the coverage of make test and check every shipped module."""

import argparse
import csv
import math
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
BUILD = ROOT / "build"
OUT = BUILD / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.tsv"
TARGET = 90.0
HEADER = "# SystemC::Coverage-3"

# Fields of a Verilator coverage key, each a name and a value up to the next name
KEY_FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")
INSTRUMENTED = re.compile(r"\balways(_ff|_comb|_latch)?\b|\?")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)


def shipped_modules():
    """Return the module names of the shipped file list, packages left out."""
    names = []
    for line in (RTL / "jw_rxdsp.f").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//") and not line.endswith("_pkg.sv"):
            names.append(Path(line).stem)
    return names


def find_data(errors):
    """Return the coverage files of the last make test; the mutant copies are never read."""
    files = sorted(path for path in BUILD.glob("**/run_*/coverage_*.dat")
                   if "mutants" not in path.relative_to(BUILD).parts)
    newest_source = max(path.stat().st_mtime for path in RTL.glob("**/*.sv"))
    readable = []
    for path in files:
        try:
            with path.open() as handle:
                first = handle.readline().strip()
        except OSError as error:
            errors.append(f"cannot read build/{path.relative_to(BUILD)}: {error}")
            continue
        if first != HEADER:
            errors.append(f"cannot read build/{path.relative_to(BUILD)}: not a Verilator coverage file")
        elif path.stat().st_mtime < newest_source:
            errors.append(f"stale build/{path.relative_to(BUILD)}: older than the RTL, run make test again")
        else:
            readable.append(path)
    return readable


def merge(files):
    """Merge the files with verilator_coverage into one data file and one lcov file."""
    OUT.mkdir(parents=True, exist_ok=True)
    merged, info = OUT / "merged.dat", OUT / "merged.info"
    merged.unlink(missing_ok=True)
    info.unlink(missing_ok=True)
    command = ["verilator_coverage", "--annotate-min", "1",
               "--write", str(merged), "--write-info", str(info), *map(str, files)]
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except OSError as error:
        return None, None, f"verilator_coverage did not start: {error}"
    if result.returncode != 0 or not merged.is_file() or not info.is_file():
        return None, None, f"verilator_coverage failed (exit {result.returncode}): {result.stderr.strip()}"
    return merged, info, None


def read_points(merged):
    """Return every point of the merged data as its key fields and count."""
    points = []
    for text in merged.read_text().splitlines():
        if text.startswith("C '"):
            key, _, count = text[3:].rpartition("' ")
            points.append((dict(KEY_FIELD.findall(key)), int(count)))
    return points


def read_lines(info, errors):
    """Return per source file the count of every line from the lcov file."""
    lines = defaultdict(dict)
    source = None
    for number, text in enumerate(info.read_text().splitlines(), start=1):
        kind, _, value = text.partition(":")
        if kind == "SF":
            source = Path(value).resolve()
        elif kind == "DA":
            line, count = value.split(",")[:2]
            lines[source][int(line)] = max(int(count), lines[source].get(int(line), 0))
        elif kind not in ("TN", "BRDA", "BRF", "BRH", "end_of_record"):
            errors.append(f"unparsed line {number} of {info.name}: {text}")
    return lines


def read_branches(points):
    """Return per source file the line, kind and count of every branch arm, summed over builds
    and instances.

    The lcov file lists an arm once per parameter set and hierarchy, so an arm that one
    instance never takes would count as missed although the source arm was taken."""
    arms = defaultdict(lambda: defaultdict(int))
    for fields, count in points:
        if fields.get("t") == "branch":
            arm = (int(fields["l"]), fields.get("n"), fields.get("o"))
            arms[Path(fields["f"]).resolve()][arm] += count
    return {source: [(arm[0], arm[2], count) for arm, count in found.items()]
            for source, found in arms.items()}


def read_exclusions(errors):
    """Return per source file the excluded lines and the excluded branch arms, resolved from
    their code patterns. A row with an arm kind leaves out only the arms of that kind on its
    line, and the line itself stays counted."""
    excluded = defaultdict(dict)
    excluded_arms = defaultdict(dict)
    if not EXCLUSIONS.exists():
        return excluded, excluded_arms
    with EXCLUSIONS.open() as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if not row["file"].startswith("#")]
    for row in rows:
        path = (ROOT / row["file"]).resolve()
        if not row.get("reason", "").strip():
            errors.append(f"exclusion {row['file']} '{row['pattern']}' has no reason")
        if not path.is_file():
            errors.append(f"exclusion {row['file']}: no such file")
            continue
        text = path.read_text().splitlines()
        matches = [index + 1 for index, line in enumerate(text) if row["pattern"] in line]
        if len(matches) != 1:
            errors.append(f"exclusion {row['file']} '{row['pattern']}' matches {len(matches)} lines, not one")
            continue
        arm = (row.get("arm") or "").strip()
        for line in range(matches[0], matches[0] + int(row.get("lines") or 1)):
            if arm:
                excluded_arms[path][(line, arm)] = row["pattern"]
            else:
                excluded[path][line] = row["pattern"]
    return excluded, excluded_arms


def module_figures(lines, branches, excluded, excluded_arms, errors):
    """Return per shipped module its hit and total lines and branches after the exclusions."""
    figures = {}
    for name in shipped_modules():
        path = (RTL / f"{name}.sv").resolve()
        if path not in lines:
            # Verilator places no point in a module of instances and plain assignments
            if INSTRUMENTED.search(COMMENT.sub("", path.read_text())):
                errors.append(f"{name}: no coverage data")
                figures[name] = "no coverage data"
            else:
                figures[name] = "no coverage points"
            continue
        skip = excluded.get(path, {})
        skip_arms = excluded_arms.get(path, {})
        for line, pattern in skip.items():
            if lines[path].get(line, 0) > 0:
                errors.append(f"{name}: excluded line {line} ('{pattern}') was hit, drop the exclusion")
        found_arms = {(line, kind) for line, kind, _ in branches.get(path, [])}
        for (line, kind), pattern in skip_arms.items():
            if (line, kind) not in found_arms:
                errors.append(f"{name}: excluded {kind} arm on line {line} ('{pattern}') has no branch point")
        for line, kind, count in branches.get(path, []):
            if (line, kind) in skip_arms and count > 0:
                errors.append(f"{name}: excluded {kind} arm on line {line} ('{skip_arms[(line, kind)]}') "
                              "was hit, drop the exclusion")
        kept = {line: count for line, count in lines[path].items() if line not in skip}
        arms = [count for line, kind, count in branches.get(path, [])
                if line not in skip and (line, kind) not in skip_arms]
        figures[name] = (
            sum(1 for count in kept.values() if count > 0), len(kept),
            sum(1 for count in arms if count > 0), len(arms),
            len([line for line in skip if line in lines[path]]) + len(skip_arms),
        )
    return figures


def percent(hit, total):
    """Return the share in percent, rounded down to 0.1, so that no miss prints as 90.0."""
    return math.floor(1000.0 * hit / total) / 10 if total else 100.0


def format_table(figures):
    """Return the table of every module and the total as text."""
    rows = [f"{'module':<20} {'lines':>13} {'%':>6} {'branches':>11} {'%':>6} {'excl':>5}"]
    sums = [0, 0, 0, 0, 0]
    for name, values in figures.items():
        if isinstance(values, str):
            rows.append(f"{name:<20} {values:>34}")
            continue
        line_hit, line_total, branch_hit, branch_total, skipped = values
        sums = [total + value for total, value in zip(sums, values)]
        rows.append(f"{name:<20} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                    f"{branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f} {skipped:>5}")
    line_hit, line_total, branch_hit, branch_total, skipped = sums
    rows.append(f"{'total':<20} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                f"{branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f} {skipped:>5}")
    return "\n".join(rows) + "\n", sums


def cover_points(points):
    """Return the summed count of every cover property and covergroup bin, by file, line and name."""
    found = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "user":
            name = fields.get("o", "?")
        elif fields.get("t") == "covergroup":
            name = fields.get("h", "?")
        else:
            continue
        found[(Path(fields.get("f", "?")).name, int(fields.get("l", 0)), name)] += count
    return found


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage files of make test and check them.")
    parser.parse_args()
    errors = []

    # Find and merge the data of the last make test
    files = find_data(errors)
    print(f"coverage: {len(files)} data files under build/")
    if not files:
        print("coverage: FAILED, no coverage data (run make test first)")
        for error in errors:
            print(f"coverage: {error}")
        return 1
    merged, info, failure = merge(files)
    if failure:
        print(f"coverage: FAILED, {failure}")
        return 1
    print(f"coverage: merged into {merged} and {info}")

    # Sum lines and branches per module
    points = read_points(merged)
    lines = read_lines(info, errors)
    branches = read_branches(points)
    excluded, excluded_arms = read_exclusions(errors)
    figures = module_figures(lines, branches, excluded, excluded_arms, errors)
    table, sums = format_table(figures)
    print(table, end="")
    (OUT / "table.txt").write_text(table)

    # List the cover points of the checkers
    covers = cover_points(points)
    print(f"coverage: {len(covers)} cover points")
    for (source, line, name), count in sorted(covers.items()):
        print(f"  {source}:{line} {name} {count}")
    if not covers:
        errors.append("no cover points in the data (built without --coverage-user?)")

    # Name every miss
    for name, values in figures.items():
        if isinstance(values, str):
            continue
        line_hit, line_total, branch_hit, branch_total, _ = values
        if percent(line_hit, line_total) < TARGET:
            errors.append(f"{name}: lines {percent(line_hit, line_total):.1f} % below {TARGET:.0f} %")
        if percent(branch_hit, branch_total) < TARGET:
            errors.append(f"{name}: branches {percent(branch_hit, branch_total):.1f} % below {TARGET:.0f} %")
    if percent(sums[0], sums[1]) < TARGET:
        errors.append(f"total: lines {percent(sums[0], sums[1]):.1f} % below {TARGET:.0f} %")
    if percent(sums[2], sums[3]) < TARGET:
        errors.append(f"total: branches {percent(sums[2], sums[3]):.1f} % below {TARGET:.0f} %")
    for (source, line, name), count in sorted(covers.items()):
        if count == 0:
            errors.append(f"cover point {name} ({source}:{line}) never hit")

    for error in errors:
        print(f"coverage: {error}")
    print(f"coverage: {'FAILED, ' + str(len(errors)) + ' findings' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
