#!/usr/bin/env python3
"""Coverage report"""

import argparse
import collections
import fnmatch
import os
import sys

TARGET = 90.0


def fail(message):
    print(f"coverage: error: {message}")
    sys.exit(1)


# Read the merged data file, one point a line
def read_points(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        fail(f"no coverage data in {path}")
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            if not text.startswith("C '") or text.count("'") < 2:
                fail(f"{path} line {number} cannot be parsed: {text[:80]}")
            body, _, count = text[3:].rpartition("' ")
            if not count.strip().isdigit():
                fail(f"{path} line {number} has no count: {text[:80]}")
            fields = {}
            for item in body.split("\001"):
                if not item:
                    continue
                key, separator, value = item.partition("\002")
                if not separator:
                    fail(f"{path} line {number} has a field without a value: {item[:40]}")
                fields[key] = value
            if "t" not in fields:
                fail(f"{path} line {number} has no point type")
            points.append((fields, int(count)))
    if not points:
        fail(f"no coverage points in {path}")
    return points


def line_numbers(fields):
    spans = fields.get("S", fields.get("l", ""))
    numbers = []
    for span in spans.split(","):
        if not span:
            continue
        low, _, high = span.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            fail(f"line list {spans} cannot be parsed")
        numbers.extend(range(int(low), int(high or low) + 1))
    return numbers


# Read the exclusion list: file, kind, source text and reason, tab separated. The kind is line,
# branch (every arm on the line) or branch:ARM (one arm, as Verilator names it)
def read_exclusions(path, repo):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            kind = columns[1] if len(columns) == 4 else ""
            if kind not in ("line", "branch") and not kind.startswith("branch:"):
                fail(f"{path} line {number} needs file, line or branch, source text and a reason")
            if not columns[3].strip():
                fail(f"{path} line {number} has no reason")
            source = os.path.join(repo, columns[0])
            if not os.path.isfile(source):
                fail(f"{path} line {number} names a missing file {columns[0]}")
            with open(source, encoding="utf-8") as rtl:
                lines = [n for n, line in enumerate(rtl, 1) if line.strip() == columns[2].strip()]
            if not lines:
                fail(f"{path} line {number}: the text is no longer in {columns[0]}")
            exclusions.append((columns[0], columns[1], set(lines), columns[2].strip(), columns[3]))
    return exclusions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--rtl", required=True, help="the rtl folder the design was built from")
    parser.add_argument("--repo", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--files", nargs="+", help="count only these files, as patterns under "
                        "the rtl folder, and give figures per file")
    parser.add_argument("--cover", default="covergroup", choices=("covergroup", "user"),
                        help="cover points: covergroup bins, or cover properties (user points)")
    args = parser.parse_args()

    rtl = os.path.realpath(args.rtl)
    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions, args.repo)

    # Merge every instance of a source point
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    matched_files = set()
    for fields, count in points:
        kind = fields["t"]
        if kind == "covergroup" and args.cover == "covergroup":
            bins[fields.get("h", "")] += count
            continue
        if kind == "user" and args.cover == "user":
            # Merge the instances of one cover property
            if "f" not in fields or "o" not in fields:
                fail("a cover property point has no file or name")
            bins[f"{os.path.basename(fields['f'])}:{fields.get('l', '')} {fields['o']}"] += count
            continue
        if kind not in ("line", "branch"):
            continue
        if "f" not in fields:
            fail(f"a {kind} point has no file")
        path = os.path.realpath(fields["f"])
        if not path.startswith(rtl + os.sep):
            continue
        relative = os.path.relpath(path, rtl)
        if args.files:
            if not any(fnmatch.fnmatch(relative, pattern) for pattern in args.files):
                continue
            matched_files.add(relative)
        name = "rtl/" + relative
        if kind == "line":
            for number in line_numbers(fields):
                lines[(name, number)] += count
        else:
            if "l" not in fields or "o" not in fields:
                fail(f"a branch point in {name} has no line or arm")
            branches[(name, int(fields["l"]), fields.get("n", ""), fields["o"])] += count

    # Every file pattern must name a file; a file without statements has no points
    sources = []
    for folder, _, names in os.walk(rtl):
        sources.extend(os.path.relpath(os.path.join(folder, name), rtl) for name in names)
    no_points = []
    for pattern in args.files or []:
        named = sorted(name for name in sources if fnmatch.fnmatch(name, pattern))
        if not named:
            fail(f"{pattern} names no file under {rtl}")
        no_points.extend(name for name in named if name not in matched_files)

    # Apply the exclusions, each of which must still match a point
    excluded = {"line": set(), "branch": set()}
    for name, kind, numbers, text, reason in exclusions:
        table = lines if kind == "line" else branches
        arm = kind.partition(":")[2]
        matched = [point for point in table if point[0] == name and point[1] in numbers
                   and (not arm or point[3] == arm)]
        if not matched:
            fail(f"exclusion of {kind} '{text}' in {name} matches no coverage point")
        excluded["line" if kind == "line" else "branch"].update(matched)

    # Figures per unit and overall
    units = collections.OrderedDict()
    for kind, table in (("line", lines), ("branch", branches)):
        for point, count in table.items():
            if point in excluded[kind]:
                continue
            unit = os.path.basename(point[0]) if args.files else point[0].split("/")[1]
            figures = units.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
            figures[kind][1] += 1
            figures[kind][0] += count > 0
    if not units:
        fail(f"no design points under {rtl}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    width = max([14] + [len(unit) for unit in units])
    print(f"{'file' if args.files else 'unit':<{width}} {'lines':>16} {'line %':>7} "
          f"{'branches':>16} {'branch %':>8}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(units):
        figures = units[unit]
        for kind in totals:
            totals[kind][0] += figures[kind][0]
            totals[kind][1] += figures[kind][1]
        print(f"{unit:<{width}} {figures['line'][0]:>7} of {figures['line'][1]:>5} "
              f"{percent(*figures['line']):>7.1f} {figures['branch'][0]:>7} of "
              f"{figures['branch'][1]:>5} {percent(*figures['branch']):>8.1f}")
    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    print(f"{'overall':<{width}} {totals['line'][0]:>7} of {totals['line'][1]:>5} {line_figure:>7.1f} "
          f"{totals['branch'][0]:>7} of {totals['branch'][1]:>5} {branch_figure:>8.1f}")
    if no_points:
        print(f"files without coverage points: {', '.join(sorted(set(no_points)))}")
    print(f"excluded: {len(excluded['line'])} lines and {len(excluded['branch'])} branch arms, "
          f"{len(exclusions)} entries in {os.path.basename(args.exclusions)}")
    for name, kind, numbers, text, reason in exclusions:
        print(f"  {name} {kind} '{text}': {reason}")

    # Unhit lines and branch arms, for finding holes
    for kind, table in (("line", lines), ("branch", branches)):
        missed = sorted(p for p, count in table.items() if count == 0 and p not in excluded[kind])
        print(f"missed {kind} points: {len(missed)}")
        for point in missed:
            print(f"  {kind} {point[0]}:{point[1]}" + (f" {point[3]}" if kind == "branch" else ""))

    # Cover points of the test plan
    if not bins:
        fail("no cover point data; the testbench must be built with user coverage")
    if args.cover == "user":
        print("cover points are the cover properties of the checkers, instances merged")
    hit = sum(1 for count in bins.values() if count > 0)
    print(f"cover points: {hit} of {len(bins)} bins hit")
    for name in sorted(bins):
        print(f"  {bins[name]:>10}  {name}")

    ok = line_figure >= TARGET and branch_figure >= TARGET
    print(f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}% "
          f"(target {TARGET:.0f}% each): {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
