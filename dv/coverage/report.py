#!/usr/bin/env python3
"""Summarize merged Verilator coverage of rtl/ per file and check it against the test plan."""

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET_PERCENT = 90.0

# Fields of a point key, each introduced by \x01 and separated from its value by \x02
KEY_FIELD = re.compile(r"\x01([A-Za-z]+)\x02([^\x01]*)")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
COVER_ROW = re.compile(r"^\s*\* - ``(c_[a-z0-9_]+)``\s*$")


def read_points(path):
    """Return the points of a coverage file as (fields, count), and the lines that did not parse."""
    points = []
    unparsed = []
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT_LINE.match(line)
            if not match:
                unparsed.append(f"{path}:{number}: {line[:80]}")
                continue
            fields = dict(KEY_FIELD.findall("\x01" + match.group(1)))
            if not {"f", "l", "t"} <= fields.keys():
                unparsed.append(f"{path}:{number}: point without file, line or type")
                continue
            points.append((fields, int(match.group(2))))
    return points, unparsed


def source_lines(spans):
    """Line numbers of a span list such as 28-32,43."""
    lines = set()
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Return (file pattern, function name or None, reason) from the exclusion list."""
    exclusions = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        pattern, scope, reason = line.split(maxsplit=2)
        exclusions.append((pattern, None if scope == "file" else scope, reason))
    return exclusions


def function_lines(source, name):
    """Line numbers of a function's body, from its header to endfunction."""
    lines = source.read_text().splitlines()
    header = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    for start, text in enumerate(lines, 1):
        if header.match(text):
            for end in range(start, len(lines) + 1):
                if re.match(r"^\s*endfunction\b", lines[end - 1]):
                    return set(range(start, end + 1))
    return None


def default_arm_lines(source):
    """Line numbers of the default arms of the case statements in a file."""
    lines = source.read_text().splitlines()
    found = {number for number, text in enumerate(lines, 1) if re.match(r"^\s*default\s*:", text)}
    return found or None


def read_plan(path):
    """Cover point names listed in the test plan's tables."""
    return [match.group(1) for match in map(COVER_ROW.match, path.read_text().splitlines()) if match]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=pathlib.Path, help="merged coverage file")
    parser.add_argument("--exclusions", type=pathlib.Path, default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--plan", type=pathlib.Path, default=ROOT / "doc" / "testplan.rst")
    parser.add_argument("--summary", type=pathlib.Path, help="write the table here as well")
    arguments = parser.parse_args()

    failures = []
    if not arguments.data.exists():
        print(f"coverage report: no coverage file {arguments.data}")
        return 1
    points, unparsed = read_points(arguments.data)
    failures += [f"unparsed: {line}" for line in unparsed]
    if not points:
        failures.append("the coverage file holds no point")

    # Resolve exclusions to files and line sets
    exclusions = read_exclusions(arguments.exclusions)
    excluded_lines = collections.defaultdict(set)
    excluded_files = set()
    for pattern, function, reason in exclusions:
        matched = sorted(str(path.relative_to(ROOT)) for path in ROOT.glob(pattern))
        if not matched:
            failures.append(f"exclusion {pattern} matches no file")
        for name in matched:
            if function is None:
                excluded_files.add(name)
                continue
            if function == "default-arms":
                lines = default_arm_lines(ROOT / name)
            else:
                lines = function_lines(ROOT / name, function)
            if lines is None:
                failures.append(f"exclusion {pattern} {function}: not found in {name}")
            else:
                excluded_lines[name] |= lines

    # Merge points of every parameter set and instance by their place in the source
    merged = {}
    covers = {}
    for fields, count in points:
        name = fields["f"]
        kind = fields["t"]
        if kind == "user":
            label = fields.get("o") or fields.get("page", "")
            label = label.split("/")[-1]
            covers[label] = covers.get(label, 0) + count
            continue
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        if name in excluded_files or int(fields["l"]) in excluded_lines[name]:
            continue
        if kind == "branch":
            key = (name, "branch", fields["l"], fields.get("n", ""), fields.get("o", ""))
            merged[key] = merged.get(key, 0) + count
            continue

        # Count a line point on each source line of its block
        for line in source_lines(fields.get("S") or fields["l"]):
            if line not in excluded_lines[name]:
                key = (name, "line", line)
                merged[key] = merged.get(key, 0) + count

    # Tally each file
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for key, count in merged.items():
        column = 0 if key[1] == "line" else 2
        totals[key[0]][column + 1] += 1
        totals[key[0]][column] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    rows = [f"{'file':44} {'lines':>15} {'branches':>15}"]
    all_lines = [0, 0]
    all_branches = [0, 0]
    for name in sorted(totals):
        line_hit, line_total, branch_hit, branch_total = totals[name]
        all_lines[0] += line_hit
        all_lines[1] += line_total
        all_branches[0] += branch_hit
        all_branches[1] += branch_total
        low = min(percent(line_hit, line_total), percent(branch_hit, branch_total)) < TARGET_PERCENT
        rows.append(f"{name:44} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
                    f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%"
                    + ("  below 90%" if low else ""))
    line_percent = percent(*all_lines)
    branch_percent = percent(*all_branches)
    rows.append(f"{'total':44} {all_lines[0]:5}/{all_lines[1]:<5} {line_percent:5.1f}%"
                f" {all_branches[0]:5}/{all_branches[1]:<5} {branch_percent:5.1f}%")
    for name in sorted(excluded_files):
        rows.append(f"{name:44} excluded")
    if not all_lines[1] or not all_branches[1]:
        failures.append("no line or branch point of rtl/ in the coverage file")
    if line_percent < TARGET_PERCENT:
        failures.append(f"line coverage {line_percent:.1f}% is below {TARGET_PERCENT:.0f}%")
    if branch_percent < TARGET_PERCENT:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {TARGET_PERCENT:.0f}%")

    # Check the cover points against the test plan
    planned = read_plan(arguments.plan)
    if not planned:
        failures.append(f"no cover point listed in {arguments.plan.name}")
    rows.append("")
    rows.append(f"{'cover point':44} {'hits':>8}")
    for label in planned:
        hits = covers.get(label)
        rows.append(f"{label:44} {'missing' if hits is None else hits:>8}")
        if hits is None:
            failures.append(f"cover point {label} is not in the coverage file")
        elif hits == 0:
            failures.append(f"cover point {label} was never hit")
    for label in sorted(set(covers) - set(planned)):
        failures.append(f"cover point {label} is not listed in the test plan")
    hit_covers = sum(1 for label in planned if covers.get(label, 0) > 0)
    rows.append(f"{'cover points hit':44} {hit_covers:>4}/{len(planned)}")

    text = "\n".join(rows)
    print(text)
    if arguments.summary:
        arguments.summary.write_text(text + "\n" + "\n".join(failures) + "\n")
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"cover points {hit_covers} of {len(planned)} hit, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
