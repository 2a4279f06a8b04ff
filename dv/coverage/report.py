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


def read_exclusions(path):
    """Lines of 'FILE LINE[-LINE] REASON'; a reason is required."""
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if not match:
                raise Failure(f"{path}:{number}: expected 'file line[-line] reason': {text}")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if last < first:
                raise Failure(f"{path}:{number}: range runs backwards")
            exclusions.append({"file": os.path.normpath(match.group(1)), "first": first,
                               "last": last, "reason": match.group(4), "where": number,
                               "used": False})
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
        if entry["file"] == file and entry["first"] <= line <= entry["last"]:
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
    exclusions = read_exclusions(args.exclude)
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

    # An entry that matches nothing has lost its line
    stale = [e for e in exclusions if not e["used"]]
    for entry in stale:
        print(f"coverage {args.build}: {args.exclude}:{entry['where']}: "
              f"{entry['file']} {entry['first']}-{entry['last']} matches no point")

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
    line_figure = percent(sums[0], sums[1])
    branch_figure = percent(sums[2], sums[3])
    print(f"{'total':34} {sums[0]:>6}/{sums[1]:<6} {line_figure:6.1f} "
          f"{sums[2]:>6}/{sums[3]:<6} {branch_figure:6.1f} {sums[4] + sums[5]:>9}")
    print(f"coverage {args.build}: {len(exclusions)} exclusions took {sums[4]} lines and "
          f"{sums[5]} branches; missed points are listed in {args.missed}")
    if stale:
        raise Failure(f"{len(stale)} exclusions match no point")

    verdict = "PASS" if min(line_figure, branch_figure) >= args.target else "FAIL"
    print(f"{verdict} coverage_{args.build}: lines {line_figure:.1f}%, branches "
          f"{branch_figure:.1f}%, target {args.target:g}% of each")
    return 0 if verdict == "PASS" else 1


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
    """Cover properties written in the RTL, labelled or not."""
    found = []
    for file in files:
        with open(file, encoding="utf-8") as source:
            for number, line in enumerate(source, 1):
                code = line.split("//")[0]
                match = re.search(r"(?:(\w+)\s*:\s*)?cover\s+property\b", code)
                if match:
                    found.append((file, number, match.group(1)))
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
        name = label or f"{file}:{line}"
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
    args = parser.parse_args()
    try:
        return measure(args) if args.mode == "lines" else cover_points(args)
    except (Failure, OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())
