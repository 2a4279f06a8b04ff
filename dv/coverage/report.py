#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from merged coverage data."""

import argparse
import fnmatch
import os
import re
import sys

# Line points whose comment names a decision arm count as branches too
ARM_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class Failure(Exception):
    pass


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise Failure(f"{path}:{number}: unparsed line: {text[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise Failure(f"{path}:{number}: point without '{key}'")
            fields["count"] = int(match.group(2))
            fields["f"] = os.path.normpath(fields["f"])
            fields["l"] = int(fields["l"])
            points.append(fields)
    if not points:
        raise Failure(f"{path}: no coverage points")
    return points


def read_file_list(path):
    files = []
    base = os.path.dirname(path)
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            text = text.split("//")[0].strip()
            if text:
                files.append(os.path.normpath(os.path.join(base, text)))
    if not files:
        raise Failure(f"{path}: no files")
    return files


def synthesis_regions(file):
    """Line ranges between `ifndef SYNTHESIS and its `endif."""
    regions = []
    depth = 0
    first = None
    with open(file, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            if re.match(r"\s*`if(n?def)\b", text):
                if first is None and re.match(r"\s*`ifndef\s+SYNTHESIS\b", text):
                    first = number
                    depth = 0
                depth += 1
            elif re.match(r"\s*`endif\b", text) and first is not None:
                depth -= 1
                if depth == 0:
                    regions.append((first, number))
                    first = None
    if first is not None:
        raise Failure(f"{file}:{first}: `ifndef SYNTHESIS without its `endif")
    return regions


def read_exclusions(path, files, build=None):
    """Lines of 'FILE WHERE REASON': WHERE is a line, a first-last range or
    SYNTHESIS (every `ifndef SYNTHESIS region), optionally after 'BUILD:' for
    one build only, and FILE may be a pattern."""
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+)\s+(?:(\w+):)?(SYNTHESIS|\d+(?:-\d+)?)\s+(\S.*)", text)
            if not match:
                raise Failure(f"{path}:{number}: expected 'file where reason': {text}")
            matched = [f for f in files if fnmatch.fnmatchcase(f, os.path.normpath(match.group(1)))]
            if not matched:
                raise Failure(f"{path}:{number}: {match.group(1)} is not in the RTL list")
            only, where, reason = match.group(2, 3, 4)
            if build and only and only != build:
                continue
            ranges = []
            for file in matched:
                if where == "SYNTHESIS":
                    ranges += [(file, first, last) for first, last in synthesis_regions(file)]
                else:
                    first, _, last = where.partition("-")
                    if int(last or first) < int(first):
                        raise Failure(f"{path}:{number}: range runs backwards")
                    ranges.append((file, int(first), int(last or first)))
            exclusions.append({"text": f"{match.group(1)} {only + ':' if only else ''}{where}",
                               "only": only, "ranges": ranges, "reason": reason,
                               "where": number, "used": False})
    return exclusions


def point_lines(point):
    spans = point.get("S")
    if not spans:
        return [point["l"]]
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def excluded(exclusions, file, line):
    for entry in exclusions:
        for name, first, last in entry["ranges"]:
            if name == file and first <= line <= last:
                entry["used"] = True
                return True
    return False


def source_line(file, line):
    try:
        with open(file, encoding="utf-8") as source:
            for number, text in enumerate(source, 1):
                if number == line:
                    return text.strip()
    except OSError:
        pass
    return ""


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def measure(args):
    rtl = read_file_list(args.files)
    exclusions = read_exclusions(args.exclude, rtl, args.build)
    points = [p for p in read_points(args.data) if p["f"] in rtl]
    if not points:
        raise Failure(f"{args.data}: no points in the files of {args.files}")

    # Per source line and per branch, hit in any instance
    lines = {}
    branches = {}
    for point in points:
        if point["t"] not in ("line", "branch"):
            continue
        for line in point_lines(point):
            key = (point["f"], line)
            lines[key] = lines.get(key, 0) + point["count"]
        if point["t"] == "branch" or point.get("o") in ARM_COMMENTS:
            key = (point["f"], point["l"], point.get("n", ""), point.get("o", ""))
            branches[key] = branches.get(key, 0) + point["count"]
    if not branches:
        raise Failure(f"{args.data}: no branch points")

    totals = {file: [0, 0, 0, 0, 0, 0] for file in rtl}
    missed = []
    for (file, line), count in sorted(lines.items()):
        if excluded(exclusions, file, line):
            totals[file][4] += 1
            continue
        totals[file][1] += 1
        if count:
            totals[file][0] += 1
        else:
            missed.append((file, line, "line"))
    for (file, line, column, comment), count in sorted(branches.items()):
        if excluded(exclusions, file, line):
            totals[file][5] += 1
            continue
        totals[file][3] += 1
        if count:
            totals[file][2] += 1
        else:
            missed.append((file, line, f"branch {comment} at column {column}"))

    for entry in exclusions:
        if not entry["used"]:
            print(f"coverage {args.build}: {args.exclude}:{entry['where']}: "
                  f"{entry['text']} matches no point of this build")

    with open(args.missed, "w", encoding="utf-8") as listing:
        for file, line, what in missed:
            listing.write(f"{file}:{line}: {what}: {source_line(file, line)}\n")

    print(f"coverage {args.build}: per file, after exclusions")
    print(f"{'file':34} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}")
    sums = [0] * 6
    for file in rtl:
        row = totals[file]
        sums = [a + b for a, b in zip(sums, row)]
        if row[1] + row[3] + row[4] + row[5] == 0:
            print(f"{file:34} {'no points':>13}")
            continue
        print(f"{file:34} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):6.1f} "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):6.1f} {row[4] + row[5]:>9}")
    if sums[1] == 0 or sums[3] == 0:
        raise Failure(f"{args.data}: no line or no branch left to count")
    line_figure = percent(sums[0], sums[1])
    branch_figure = percent(sums[2], sums[3])
    print(f"{'total':34} {sums[0]:>6}/{sums[1]:<6} {line_figure:6.1f} "
          f"{sums[2]:>6}/{sums[3]:<6} {branch_figure:6.1f} {sums[4] + sums[5]:>9}")
    print(f"coverage {args.build}: {len(exclusions)} exclusions took {sums[4]} lines and "
          f"{sums[5]} branches; missed points are listed in {args.missed}")
    verdict = "PASS" if min(line_figure, branch_figure) >= args.target else "FAIL"
    print(f"{verdict} coverage_{args.build}: lines {line_figure:.1f}%, branches "
          f"{branch_figure:.1f}%, target {args.target:g}% of each")
    return 0 if verdict == "PASS" else 1


def check_exclusions(args):
    """An entry that matches no point of any build has lost its line."""
    rtl = read_file_list(args.files)
    exclusions = read_exclusions(args.exclude, rtl)
    for pair in args.data:
        build, _, path = pair.partition("=")
        chosen = [e for e in exclusions if e["only"] in (None, build)]
        for point in read_points(path):
            if point["f"] in rtl and point["t"] in ("line", "branch"):
                for line in point_lines(point):
                    excluded(chosen, point["f"], line)
    stale = 0
    for entry in exclusions:
        state = "PASS" if entry["used"] else "FAIL"
        stale += 0 if entry["used"] else 1
        print(f"{state} {args.exclude}:{entry['where']}: {entry['text']}: {entry['reason']}")
    print(f"{'FAIL' if stale else 'PASS'} coverage_exclusions: {stale} of {len(exclusions)} "
          f"entries match no point")
    return 1 if stale else 0


def plan_points(path):
    """Names in the first column of the plan's Cover points section."""
    names = []
    inside = False
    with open(path, encoding="utf-8") as plan:
        text = plan.read().splitlines()
    for index, line in enumerate(text):
        underline = index + 1 < len(text) and re.fullmatch(r"-{3,}", text[index + 1])
        if underline:
            inside = line.strip().lower() == "cover points"
            continue
        if inside:
            match = re.match(r"\s+\* - ``(\w+)``", line)
            if match:
                names.append(match.group(1))
    return names


def source_points(files):
    """Cover properties written in the RTL, with the label on their own line
    or on the line before, as the formatter leaves it."""
    found = []
    for file in files:
        label = None
        with open(file, encoding="utf-8") as source:
            for number, line in enumerate(source, 1):
                code = line.split("//")[0]
                match = re.search(r"(?:(\w+)\s*:\s*)?cover\s+property\b", code)
                if match:
                    found.append((file, number, match.group(1) or label))
                if code.strip():
                    alone = re.fullmatch(r"\s*(\w+)\s*:\s*", code)
                    label = alone.group(1) if alone else None
    return found


def cover_points(args):
    rtl = read_file_list(args.files)
    hits = {}
    for path in args.data:
        for point in read_points(path):
            if point["t"] == "user" and point["f"] in rtl:
                key = (point["f"], point["l"])
                hits.setdefault(key, [point.get("o", ""), 0])[1] += point["count"]

    written = source_points(rtl)
    named = plan_points(args.plan)
    print(f"coverage points: {len(written)} cover properties in the RTL, "
          f"{len(named)} named in the plan")
    failed = 0
    for file, line, label in written:
        name = label or "unlabelled"
        if (file, line) not in hits:
            print(f"FAIL {name}: {file}:{line}: not in the coverage data")
            failed += 1
            continue
        count = hits[(file, line)][1]
        print(f"{'PASS' if count else 'FAIL'} {name}: {file}:{line}: {count} hits")
        failed += 0 if count else 1
    labels = {label for _, _, label in written if label}
    unwritten = [name for name in named if name not in labels]
    for name in unwritten:
        print(f"FAIL {name}: named in the plan but no cover property carries it")
    failed += len(unwritten)

    if not written and not named:
        print("FAIL coverage_points: the RTL has no cover property and the plan names none")
        return 1
    print(f"{'FAIL' if failed else 'PASS'} coverage_points: {failed} of "
          f"{len(written) + len(unwritten)} points failed")
    return 1 if failed else 0


def unhit_list(path):
    """Bins named in the first column of the "Bins never hit" section, with the reason."""
    listed = {}
    inside = False
    with open(path, encoding="utf-8") as document:
        text = document.read().splitlines()
    for index, line in enumerate(text):
        underline = index + 1 < len(text) and re.fullmatch(r"-{3,}", text[index + 1])
        if underline:
            inside = line.strip().lower() == "bins never hit"
            continue
        if inside:
            match = re.match(r"\s+\* - ``([\w.]+)``", line)
            if match:
                listed[match.group(1)] = index + 1
    return listed


def bins(args):
    """Every covergroup bin with its hits per build, judged on all builds together."""
    builds = []
    counts = {}
    for pair in args.data:
        build, _, path = pair.partition("=")
        if not path:
            raise Failure(f"expected BUILD=DATA, got {pair}")
        builds.append(build)
        for point in read_points(path):
            if point["t"] != "covergroup":
                continue
            name = point.get("h")
            if not name:
                raise Failure(f"{path}: covergroup point without a name at line {point['l']}")
            counts.setdefault(name, {}).setdefault(build, 0)
            counts[name][build] += point["count"]
    if not counts:
        print("FAIL coverage_bins: no covergroup bin in the data")
        return 1
    listed = unhit_list(args.unhit)
    failed = 0
    waived = 0
    print(f"coverage bins: {len(counts)} bins, hits per build ({', '.join(builds)})")
    for name in sorted(counts):
        per_build = " ".join(f"{b} {counts[name].get(b, 0)}" for b in builds)
        total = sum(counts[name].values())
        if name in listed:
            if total:
                print(f"FAIL {name}: {per_build}: listed as never hit in {args.unhit}:{listed[name]}")
                failed += 1
            else:
                print(f"UNHIT {name}: {per_build}: reason in {args.unhit}:{listed[name]}")
                waived += 1
        elif total:
            print(f"PASS {name}: {per_build}")
        else:
            print(f"FAIL {name}: {per_build}: never hit")
            failed += 1
    for name in sorted(set(listed) - set(counts)):
        print(f"FAIL {name}: listed in {args.unhit}:{listed[name]} but not in the data")
        failed += 1
    hit = len(counts) - waived - sum(1 for n in counts if sum(counts[n].values()) == 0 and n not in listed)
    print(f"{'FAIL' if failed else 'PASS'} coverage_bins: {hit} of {len(counts)} bins hit, "
          f"{waived} listed with a reason, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="mode", required=True)
    lines = sub.add_parser("lines")
    lines.add_argument("--build", required=True)
    lines.add_argument("--files", required=True)
    lines.add_argument("--exclude", required=True)
    lines.add_argument("--missed", required=True)
    lines.add_argument("--target", type=float, required=True)
    lines.add_argument("data")
    points = sub.add_parser("points")
    points.add_argument("--files", required=True)
    points.add_argument("--plan", required=True)
    points.add_argument("data", nargs="+")
    stale = sub.add_parser("exclusions")
    stale.add_argument("--files", required=True)
    stale.add_argument("--exclude", required=True)
    stale.add_argument("data", nargs="+", help="BUILD=merged data")
    groups = sub.add_parser("bins")
    groups.add_argument("--unhit", required=True)
    groups.add_argument("data", nargs="+", help="BUILD=merged data")
    args = parser.parse_args()
    modes = {"lines": measure, "points": cover_points, "exclusions": check_exclusions,
             "bins": bins}
    try:
        return modes[args.mode](args)
    except (Failure, OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())
