#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file."""

import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict

GOAL = 90.0
RTL_GLOB = "rtl/*.sv"
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
# Cover points of the framer and OTL testbenches, named below their design
# instance. The bound instances (u_cover, u_otl_cover) keep the names apart.
COVER_PREFIXES = ("tb_top.u_dut.", "tb_otl.u_dut.")
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_ROW = "cover"


class DataError(Exception):
    pass


def read_points(path):
    """Yield (fields, count) for every point of the data file. Any line that is
    neither the header nor a point is an error."""
    number = 0
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1:
                if text != HEADER:
                    raise DataError(f"{path}: first line is not '{HEADER}'")
                continue
            match = POINT.match(text)
            if not match:
                raise DataError(f"{path}:{number}: unparsed line")
            fields = {}
            for pair in match.group(1).split("\x01")[1:]:
                name, separator, value = pair.partition("\x02")
                if not separator:
                    raise DataError(f"{path}:{number}: field without a value")
                fields[name] = value
            yield fields, int(match.group(2))
        if number < 2:
            raise DataError(f"{path}: no coverage points")


def statement_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, errors):
    """Return ({file: {line: reason}}, {cover point: reason}) from rows of
    file, first, last and reason. A cover-point row has 'cover' as its file and
    the point's name as its first text."""
    excluded = defaultdict(dict)
    covers = {}
    with open(path, encoding="utf-8") as table:
        for number, row in enumerate(table, 1):
            if not row.strip() or row.startswith("#"):
                continue
            columns = row.rstrip("\n").split("\t")
            if len(columns) != 4 or not columns[3].strip():
                errors.append(f"exclusions line {number}: need file, first, last and a reason")
                continue
            pattern, first, last, reason = columns
            if pattern == COVER_ROW:
                covers[first] = reason
                continue
            files = sorted(f for f in glob.glob(RTL_GLOB) if fnmatch.fnmatch(f, pattern))
            if not files:
                errors.append(f"exclusions line {number}: no file matches {pattern}")
            for name in files:
                with open(name, encoding="utf-8") as source:
                    text = source.read().split("\n")
                starts = [i for i, line in enumerate(text) if first in line]
                if not starts:
                    errors.append(f"exclusions line {number}: '{first}' not found in {name}")
                for start in starts:
                    end = start
                    if last != "-":
                        end = next((i for i in range(start, len(text)) if last in text[i]), None)
                        if end is None:
                            errors.append(f"exclusions line {number}: '{last}' not found "
                                          f"after line {start + 1} of {name}")
                            continue
                    for line in range(start + 1, end + 2):
                        excluded[name][line] = reason
    return excluded, covers


def read_known(path):
    known = set()
    with open(path, encoding="utf-8") as listing:
        for row in listing:
            test = row.split("#")[0].strip()
            if test:
                known.add(test)
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--inputs", nargs="+", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known-failures", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--uncovered", required=True)
    options = parser.parse_args()
    errors = []

    # TEST RESULTS
    # A known failure leaves its data out and is named. Any other test that did
    # not pass fails the target.
    with open(options.results, encoding="utf-8") as results:
        outcomes = [row.rstrip("\n").split("\t")[:2] for row in results if row.strip()]
    with open(options.tests, encoding="utf-8") as tests:
        planned_tests = sum(1 for row in tests if row.strip())
    known = read_known(options.known_failures)
    passed = [test for status, test in outcomes if status == "PASS"]
    left_out = [test for status, test in outcomes if status != "PASS" and test in known]
    failed = [test for status, test in outcomes if status != "PASS" and test not in known]
    print(f"tests: {len(passed)} passed, {len(failed)} failed, "
          f"{len(left_out)} known failures left out")
    for test in left_out:
        print(f"  left out (listed in {options.known_failures}): {test}")
    for test in failed:
        errors.append(f"test {test} did not pass, so its coverage is missing")
    if len(outcomes) < planned_tests:
        errors.append(f"{planned_tests - len(outcomes)} tests of the run have no result")

    # INPUT FILES
    for path in options.inputs:
        try:
            for _ in read_points(path):
                pass
        except (OSError, DataError) as error:
            errors.append(f"coverage data: {error}")

    # POINTS
    excluded, cover_exclusions = read_exclusions(options.exclusions, errors)
    line_hits = defaultdict(lambda: defaultdict(int))
    arm_hits = defaultdict(lambda: defaultdict(int))
    covers = defaultdict(int)
    cover_sources = defaultdict(set)
    try:
        for fields, count in read_points(options.data):
            kind = fields.get("t")
            name = fields.get("f", "")
            hierarchy = fields.get("h", "")
            prefix = next((p for p in COVER_PREFIXES if hierarchy.startswith(p)), None)
            if kind == "user" and prefix:
                point = demangle(hierarchy[len(prefix):])
                covers[point] += count
                cover_sources[point].add(prefix)
                continue
            if kind not in ("line", "branch") or os.path.dirname(name) != "rtl":
                continue
            line = int(fields["l"])
            if line in excluded[name]:
                continue
            for statement in statement_lines(fields["S"]) if "S" in fields else ():
                if statement not in excluded[name]:
                    line_hits[name][statement] += count
            if fields.get("o") in ARM_KINDS:
                arm_hits[name][(line, fields.get("n"), fields["o"])] += count
    except (OSError, DataError, KeyError, ValueError) as error:
        errors.append(f"merged coverage data: {error!r}")

    # PER FILE
    print(f"\n{'file':28} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    totals = [0, 0, 0, 0]
    uncovered = []
    for name in sorted(set(line_hits) | set(arm_hits)):
        lines = line_hits[name]
        arms = arm_hits[name]
        figures = [sum(1 for c in lines.values() if c), len(lines),
                   sum(1 for c in arms.values() if c), len(arms)]
        totals = [a + b for a, b in zip(totals, figures)]
        below = False
        for label, hit, count in (("lines", figures[0], figures[1]),
                                  ("branches", figures[2], figures[3])):
            if count and 100.0 * hit / count < GOAL:
                below = True
                errors.append(f"{name}: {label} {percent(hit, count)}% "
                              f"({hit} of {count}) below the {GOAL:.0f}% goal")
        print(f"{name:28} {figures[0]:>7}/{figures[1]:<7} {percent(figures[0], figures[1]):>6} "
              f"{figures[2]:>7}/{figures[3]:<7} {percent(figures[2], figures[3]):>6}"
              f"{'  below the goal' if below else ''}")
        uncovered += [f"{name}:{line} line" for line, c in sorted(lines.items()) if not c]
        uncovered += [f"{name}:{line} {arm} arm" for (line, _, arm), c in sorted(arms.items())
                      if not c]
    line_total = percent(totals[0], totals[1])
    arm_total = percent(totals[2], totals[3])
    print(f"{'total':28} {totals[0]:>7}/{totals[1]:<7} {line_total:>6} "
          f"{totals[2]:>7}/{totals[3]:<7} {arm_total:>6}")
    for label, hit, count in (("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])):
        if count == 0 or 100.0 * hit / count < GOAL:
            errors.append(f"total {label} below the {GOAL:.0f}% goal")
    excluded_count = sum(len(lines) for lines in excluded.values())
    print(f"excluded source lines: {excluded_count} (reasons in {options.exclusions})")
    with open(options.uncovered, "w", encoding="utf-8") as listing:
        listing.write("\n".join(uncovered) + "\n")

    # COVER POINTS
    # A point that is never hit fails unless the exclusions give its reason.
    with open(options.cover_points, encoding="utf-8") as listing:
        planned = [row.split("#")[0].strip() for row in listing]
    planned = [name for name in planned if name]
    print(f"\n{'cover point':60} {'hits':>10}")
    missed = 0
    waived = 0
    for name in planned:
        if name not in covers:
            missed += 1
            errors.append(f"cover point {name} is not in the coverage data")
            continue
        note = ""
        if covers[name] == 0 and name in cover_exclusions:
            waived += 1
            note = f"  excluded: {cover_exclusions[name]}"
        elif covers[name] == 0:
            missed += 1
            errors.append(f"cover point {name} was never hit")
        print(f"{name:60} {covers[name]:>10}{note}")
    for name in sorted(name for name, sources in cover_sources.items() if len(sources) > 1):
        errors.append(f"cover point {name} comes from more than one testbench")
    for name in sorted(set(covers) - set(planned)):
        errors.append(f"cover point {name} is not in {options.cover_points}")
    for name in sorted(set(cover_exclusions) - set(planned)):
        errors.append(f"excluded cover point {name} is not in {options.cover_points}")
    print(f"cover points hit: {len(planned) - missed - waived} of {len(planned)}, "
          f"{waived} excluded")

    if errors:
        print("\nFAILED:")
        for error in errors:
            print(f"  {error}")
        return 1
    print("\nCOVERAGE PASSED")
    return 0


def demangle(name):
    return name.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")


def percent(hit, count):
    return f"{100.0 * hit / count:.1f}" if count else "n/a"


if __name__ == "__main__":
    sys.exit(main())
