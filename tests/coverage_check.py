#!/usr/bin/env python3
"""Line, branch and cover-point figures from Verilator's merged coverage data, with exclusions.

Fails below the requirement's 90 % of lines or branches, on a cover point never hit, on a run that
left no data, and on anything it cannot read: a missing file or section, an unparsed line.
"""
import argparse
import os
import re
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
# Verilator's point kinds: a block of statements, or one arm of an if, case or ?: choice
BLOCK_KINDS = {"block"}
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
COVER_RE = re.compile(r"\b(c_\w+)\s*:\s*cover\s+property\b")
EXCLUSION_RE = re.compile(r"^(\S+):(\d+):(\w+)\s+(\S.*\S)$")
PLAN_TITLE = "Test plan"


def fail(problems, text):
    problems.append(text)


def read_points(path, problems):
    """Yields (fields, count) for every point of a coverage data file."""
    with open(path, encoding="latin-1") as data:
        header = data.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            fail(problems, f"{path}: unknown header {header!r}")
            return
        for number, raw in enumerate(data, start=2):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT_RE.match(line)
            if not match:
                fail(problems, f"{path}:{number}: unparsed line")
                continue
            pairs = match.group(1).split("\x01")[1:]
            if not pairs or any("\x02" not in pair for pair in pairs):
                fail(problems, f"{path}:{number}: unparsed point")
                continue
            fields = dict(pair.split("\x02", 1) for pair in pairs)
            if not {"f", "l", "t", "o"} <= fields.keys():
                fail(problems, f"{path}:{number}: point without file, line, type or kind")
                continue
            yield fields, int(match.group(2))


def span_lines(fields, problems):
    """The source lines of a point: its S field (ranges such as 10-12,14), or none."""
    span = fields.get("S")
    if span is None:
        return []
    lines = []
    for part in span.split(","):
        bounds = part.split("-")
        if len(bounds) > 2 or not all(bound.isdigit() for bound in bounds):
            fail(problems, f"{fields['f']}:{fields['l']}: unparsed span {span!r}")
            return []
        lines.extend(range(int(bounds[0]), int(bounds[-1]) + 1))
    return lines


def read_exclusions(path, problems):
    exclusions = {}
    with open(path, encoding="utf-8") as listing:
        for number, raw in enumerate(listing, start=1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = EXCLUSION_RE.match(line)
            if not match or len(match.group(4).split()) < 3:
                fail(problems, f"{path}:{number}: not FILE:LINE:KIND followed by a reason")
                continue
            key = (match.group(1), int(match.group(2)), match.group(3))
            exclusions[key] = match.group(4)
    return exclusions


def read_cover_names(paths, problems):
    names = {}
    for path in paths:
        with open(path, encoding="utf-8") as source:
            for name in COVER_RE.findall(source.read()):
                if name in names:
                    fail(problems, f"{path}: cover point {name} defined twice")
                names[name] = path
    if not names:
        fail(problems, "no cover point found in " + " ".join(paths))
    return names


def read_plan(path, problems):
    """The cover point names in the specification's Test plan section."""
    with open(path, encoding="utf-8") as doc:
        text = doc.read().splitlines()
    start = None
    for index in range(len(text) - 1):
        if text[index].strip() == PLAN_TITLE and re.fullmatch(r"=+", text[index + 1].strip()):
            start = index + 2
    if start is None:
        fail(problems, f"{path}: no '{PLAN_TITLE}' section")
        return set()
    names = set()
    for line in text[start:]:
        if re.fullmatch(r"=+", line.strip()) and names:
            break
        match = re.match(r"^\s*(?:\*\s+-\s+)?``(c_\w+)``", line)
        if match:
            names.add(match.group(1))
    if not names:
        fail(problems, f"{path}: the '{PLAN_TITLE}' section lists no cover point")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--rtl", required=True, help="path prefix of the RTL's files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--points", nargs="+", required=True)
    parser.add_argument("--runs", nargs="+", required=True)
    args = parser.parse_args()
    problems = []

    for path in [args.merged, args.exclusions, args.plan] + args.points:
        if not os.path.isfile(path):
            print(f"FAIL: coverage: {path} missing")
            return 1
    missing_runs = [run for run in args.runs if not os.path.isfile(run)]
    for run in missing_runs:
        fail(problems, f"run {run} left no coverage data (failed, crashed or not built)")

    cover_dirs = {os.path.dirname(path) + "/" for path in args.points}
    arms = defaultdict(int)  # (file, line, column, kind) -> count, summed over instances
    line_hits = defaultdict(int)  # (file, line) -> count of the points covering it
    point_lines = defaultdict(set)  # (file, line, kind) -> lines, for exclusions
    point_counts = defaultdict(int)  # (file, line, kind) -> count
    line_points = defaultdict(set)  # (file, line) -> the points covering it
    cover_counts = defaultdict(int)
    for fields, count in read_points(args.merged, problems):
        source, kind, kind_type = fields["f"], fields["o"], fields["t"]
        if any(source.startswith(folder) for folder in cover_dirs):
            # The cover files' own lines and branches are test code, not measured
            if kind_type == "user":
                cover_counts[kind] += count
            continue
        if not source.startswith(args.rtl):
            continue
        if kind_type not in ("line", "branch"):
            fail(problems, f"{source}:{fields['l']}: RTL point of type {kind_type}")
            continue
        if kind not in BLOCK_KINDS | ARM_KINDS:
            fail(problems, f"{source}:{fields['l']}: unknown point kind {kind!r}")
            continue
        key = (source, int(fields["l"]), kind)
        lines = span_lines(fields, problems)
        point_lines[key].update(lines)
        point_counts[key] += count
        if kind in ARM_KINDS:
            arms[(source, int(fields["l"]), fields.get("n", ""), kind)] += count
        for line in lines:
            line_hits[(source, line)] += count
            line_points[(source, line)].add(key)

    exclusions = read_exclusions(args.exclusions, problems)
    for (source, line, kind), reason in exclusions.items():
        key = (source, line, kind)
        if key not in point_counts:
            fail(problems, f"exclusion {source}:{line}:{kind} matches no coverage point")
            continue
        if point_counts[key]:
            fail(problems, f"exclusion {source}:{line}:{kind} is hit: not unreachable ({reason})")
        for arm in [arm for arm in arms if arm[:2] == (source, line) and arm[3] == kind]:
            del arms[arm]
        # A line leaves the count only when every point that covers it is excluded
        for number in point_lines[key]:
            if line_points[(source, number)] <= set(exclusions):
                line_hits.pop((source, number), None)

    if not line_hits or not arms:
        fail(problems, f"{args.merged}: no RTL line or branch point under {args.rtl}")

    cover_names = read_cover_names(args.points, problems)
    plan_names = read_plan(args.plan, problems)
    for name in sorted(set(cover_names) - plan_names):
        fail(problems, f"cover point {name} is not in the specification's test plan")
    for name in sorted(plan_names - set(cover_names)):
        fail(problems, f"test plan names {name}, which no cover file defines")
    for name in sorted(set(cover_counts) - set(cover_names)):
        fail(problems, f"coverage data has cover point {name}, which no cover file defines")

    # Which tests hit each cover point, from the runs' own data, for the test plan
    benches = defaultdict(set)
    for run in args.runs:
        if os.path.isfile(run):
            for fields, count in read_points(run, problems):
                if count and fields["t"] == "user" and fields["o"] in cover_names:
                    benches[fields["o"]].add(os.path.basename(os.path.dirname(run)))

    lines_hit = sum(1 for count in line_hits.values() if count)
    arms_hit = sum(1 for count in arms.values() if count)
    points_hit = sum(1 for name in cover_names if cover_counts.get(name, 0))
    line_pct = percent(lines_hit, len(line_hits))
    arm_pct = percent(arms_hit, len(arms))

    with open(args.report, "w", encoding="utf-8") as report:
        report.write("# Uncovered RTL lines, branch arms and cover points\n")
        for source, line in sorted(key for key, count in line_hits.items() if not count):
            report.write(f"line {source}:{line}\n")
        for source, line, column, kind in sorted(key for key, count in arms.items() if not count):
            report.write(f"arm {source}:{line}:{kind} (column {column})\n")
        for name in sorted(cover_names):
            report.write(f"cover {name} {cover_counts.get(name, 0)} "
                         f"{' '.join(sorted(benches[name]))}\n")

    runs_note = f"runs={len(args.runs) - len(missing_runs)}/{len(args.runs)}"
    print(f"FIGURE coverage lines={line_pct:.1f}% ({lines_hit}/{len(line_hits)}) "
          f"target={LINE_TARGET:.0f}% {runs_note} exclusions={len(exclusions)}")
    print(f"FIGURE coverage branches={arm_pct:.1f}% ({arms_hit}/{len(arms)}) "
          f"target={BRANCH_TARGET:.0f}% {runs_note}")
    print(f"FIGURE coverage cover_points={points_hit}/{len(cover_names)} target={len(cover_names)}"
          f"/{len(cover_names)} {runs_note}")
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in line_hits.items():
        per_file[source][0] += bool(count)
        per_file[source][1] += 1
    for (source, _, _, _), count in arms.items():
        per_file[source][2] += bool(count)
        per_file[source][3] += 1
    for source, (lh, lt, bh, bt) in sorted(per_file.items()):
        print(f"  {os.path.basename(source):28s} lines {lh:4d}/{lt:<4d} {percent(lh, lt):5.1f}%"
              f"  branches {bh:4d}/{bt:<4d} {percent(bh, bt):5.1f}%")
    for name in sorted(cover_names):
        if not cover_counts.get(name, 0):
            fail(problems, f"cover point {name} never hit")
    if line_pct < LINE_TARGET:
        fail(problems, f"lines {line_pct:.1f}% under the {LINE_TARGET:.0f}% target")
    if arm_pct < BRANCH_TARGET:
        fail(problems, f"branches {arm_pct:.1f}% under the {BRANCH_TARGET:.0f}% target")
    for problem in problems:
        print(f"FAIL: coverage: {problem}")
    print(f"coverage: {'FAIL' if problems else 'PASS'}; uncovered items in {args.report}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
