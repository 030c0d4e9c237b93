#!/usr/bin/env python3
# Coverage check

import argparse
import hashlib
import json
import os
import pathlib
import re
import shlex
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = ROOT / os.environ.get("PLM_BUILD", "build") / "test"
COVERAGE = BUILD / "_coverage"
FILELIST = ROOT / "rtl" / "plm_fec.f"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
PLAN = ROOT / "doc" / "test_plan.rst"
LISTS = ROOT / "dv" / "lists"
KNOWN = LISTS / "known_failures.txt"
THRESHOLD = 90.0

# Exclusion classes, and whether an excluded point may still be hit
CLASSES = {"unreachable": False, "default": False, "elaboration": False, "assertion": True,
           "generated": True, "nocode": True, "tool": True, "length": True}
# Statement blocks count as lines, every other line-coverage point is an arm of a decision
BLOCK = "block"


class CheckError(Exception):
    pass


class Exclusion:
    def __init__(self, kind, target, pattern, category, reason, line):
        self.kind = kind
        self.target = target
        self.pattern = pattern
        self.category = category
        self.reason = reason
        self.line = line
        self.points = 0
        self.hits = 0


def rtl_files():
    # Take the source files of the shipped file list, in its order
    files = []
    for line in FILELIST.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line and not line.startswith(("+", "-")):
            files.append(line)
    return files


def read_exclusions():
    # Parse every line, an unparsed one fails the check
    if not EXCLUSIONS.exists():
        raise CheckError(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
    entries = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        kind, _, rest = text.partition(" ")
        fields = [field.strip() for field in rest.split(" | ")]
        where = f"{EXCLUSIONS.relative_to(ROOT)}:{number}"
        if kind in ("code", "function") and len(fields) == 4:
            target, pattern, category, reason = fields
        elif kind in ("file", "cover") and len(fields) == 3:
            target, category, reason = fields
            pattern = ""
        else:
            raise CheckError(f"{where}: cannot parse '{text}'")
        if category not in CLASSES or not reason or not target or (kind in ("code", "function") and not pattern):
            raise CheckError(f"{where}: needs a target, a class of {', '.join(CLASSES)} and a reason")
        rule = Exclusion(kind, target, pattern, category, reason, where)
        # Let a code exclusion name one arm of its line, such as @else or @cond_then
        rule.arm = ""
        arm = re.match(r"^(.*\S)\s+@(\w+)$", pattern) if kind == "code" else None
        if arm:
            rule.pattern, rule.arm = arm.group(1), arm.group(2)
        entries.append(rule)
    return entries


def parse_key(key):
    # Split a Verilator coverage key into its fields
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, separator, value = item.partition("\x02")
        if not separator:
            raise CheckError(f"cannot parse coverage key {key!r}")
        fields[name] = value
    return fields


def read_points(path):
    # Read every point of the merged data
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CheckError(f"{path.relative_to(ROOT)} has no coverage header")
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(lines[1:], 2):
        match = pattern.match(line)
        if not match:
            raise CheckError(f"{path.relative_to(ROOT)}:{number}: cannot parse '{line[:80]}'")
        fields = parse_key(match.group(1))
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def repository_name(name):
    # Name a source file relative to the repository, as the file list does
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return name
    return str(path)


def span(text):
    # Expand a source line list such as 12-13,20
    numbers = set()
    for part in filter(None, (text or "").split(",")):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def check_data():
    # Make sure the merged data exists and belongs to the current sources and the whole test set
    merged = COVERAGE / "merged.dat"
    record_path = COVERAGE / "record.json"
    problems = []
    if not merged.exists() or not record_path.exists():
        raise CheckError(f"no merged coverage data in {COVERAGE.relative_to(ROOT)}, "
                         "run the tests with dv/run_tests.py --coverage (make test or make ci)")
    record = json.loads(record_path.read_text())
    current = {}
    for name in record["sources"]:
        path = ROOT / name
        current[name] = hashlib.sha256(path.read_bytes()).hexdigest() if path.exists() else "gone"
    changed = sorted(name for name, digest in record["sources"].items() if current[name] != digest)
    for pattern in ("rtl/**/*.sv", "rtl/**/*.svh", "rtl/**/*.f", "dv/**/*.sv", "dv/**/*.svh", "dv/**/*.f",
                    "dv/**/*.vlt", "dv/lists/*.list"):
        for path in ROOT.glob(pattern):
            name = str(path.relative_to(ROOT))
            if name not in record["sources"]:
                changed.append(name)
    if changed:
        problems.append(f"stale data, {len(changed)} sources changed since the merge: {', '.join(changed[:5])}")

    # Compare with the simulations of the test lists
    known = set()
    if KNOWN.exists():
        known = {line.split()[0] for line in KNOWN.read_text().splitlines()
                 if line.strip() and not line.startswith("#")}
    listed = []
    for list_file in sorted(LISTS.glob("*.list")):
        for line in list_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line and shlex.split(line)[0] in ("sv", "svpy"):
                listed.append(shlex.split(line)[1])
    merged_tests = set(record["tests"])
    not_run = [name for name in listed if name not in merged_tests and name not in record["missing"]]
    if not_run:
        problems.append(f"{len(not_run)} listed simulations are not in the merged run: {', '.join(not_run[:5])}")
    for name in record["missing"]:
        if name in known:
            print(f"note: no coverage data from {name}, a known failure")
        else:
            problems.append(f"no coverage data from {name}")
    print(f"merged data of {len(record['tests'])} simulations, {len(listed)} listed")
    return merged, problems


def function_span(text, name):
    # Find the lines from a function's header to its endfunction, numbered from 1
    header = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    for index, line in enumerate(text):
        if header.search(line):
            for end in range(index, len(text)):
                if re.match(r"^\s*endfunction\b", text[end]):
                    return set(range(index + 1, end + 2))
    return set()


def code_coverage(points, files, exclusions):
    # Count lines and branches of every RTL file, merged over tests and instances
    sources = {name: (ROOT / name).read_text().splitlines() for name in files}
    code_rules = [rule for rule in exclusions if rule.kind == "code"]
    # Turn each function exclusion into the line numbers it spans
    spans = {}
    for rule in exclusions:
        if rule.kind == "function" and rule.target in sources:
            spans[id(rule)] = function_span(sources[rule.target], rule.pattern)
    function_rules = [rule for rule in exclusions if rule.kind == "function"]

    def excluded(name, number, line_text, arm=None):
        # Match a point by its line and arm, or a bare line by the rules without an arm
        for rule in function_rules:
            if rule.target == name and number in spans.get(id(rule), ()):
                return rule
        for rule in code_rules:
            if rule.target == name and rule.pattern in line_text and (not rule.arm or rule.arm == arm):
                return rule
        return None
    merged = {}
    for point in points:
        if point.get("t") not in ("line", "branch"):
            continue
        name = repository_name(point.get("f", ""))
        if name not in sources:
            continue
        key = (name, point.get("l"), point.get("n"), point.get("t"), point.get("o"))
        if key in merged:
            merged[key]["count"] += point["count"]
        else:
            merged[key] = dict(point, file=name)

    results = {name: {"lines": {}, "branches": [], "excluded": 0} for name in files}
    for point in merged.values():
        name = point["file"]
        text = sources[name]
        number = int(point.get("l", "0"))
        line_text = text[number - 1].strip() if 0 < number <= len(text) else ""
        rule = excluded(name, number, line_text, point.get("o"))
        if rule is not None:
            rule.points += 1
            rule.hits += point["count"] > 0
            results[name]["excluded"] += 1
            continue
        hit = point["count"] > 0
        for covered in span(point.get("S")):
            covered_text = text[covered - 1].strip() if 0 < covered <= len(text) else ""
            if excluded(name, covered, covered_text) is not None:
                continue
            results[name]["lines"][covered] = results[name]["lines"].get(covered, False) or hit
        if point.get("t") == "branch" or point.get("o") != BLOCK:
            results[name]["branches"].append((number, point.get("o"), hit))
    return results


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def read_plan():
    # Take the cover point names from the list-tables of the test plan that hold cover points
    if not PLAN.exists():
        raise CheckError(f"{PLAN.relative_to(ROOT)} is missing, so no cover point can be read")
    names = []
    lines = PLAN.read_text().splitlines()
    index = 0
    while index < len(lines):
        match = re.match(r"^(\s*)\.\. list-table::\s*(.*)$", lines[index])
        index += 1
        if not match:
            continue
        indent, title = len(match.group(1)), match.group(2)
        header_rows = 0
        rows = []
        while index < len(lines) and (not lines[index].strip() or len(lines[index]) - len(lines[index].lstrip()) > indent):
            line = lines[index]
            option = re.match(r"^\s*:header-rows:\s*(\d+)", line)
            if option:
                header_rows = int(option.group(1))
            elif re.match(r"^\s*\* - ", line):
                rows.append((index + 1, line))
            index += 1
        header = " ".join(line for _, line in rows[:header_rows])
        if "cover" not in (title + " " + header).lower():
            continue
        for number, line in rows[header_rows:]:
            cell = re.match(r"^\s*\* - ``([A-Za-z_][A-Za-z0-9_]*)``\s*$", line)
            if not cell:
                raise CheckError(f"{PLAN.relative_to(ROOT)}:{number}: cover point row without a name in "
                                 f"double backticks: '{line.strip()}'")
            names.append(cell.group(1))
    if not names:
        raise CheckError(f"{PLAN.relative_to(ROOT)} holds no list-table of cover points")
    return names


def cover_points(points, names, exclusions):
    # Find each planned cover point in the data by its label, covergroup or coverpoint name
    found = {}
    for point in points:
        kind = point.get("t")
        if kind == "user":
            labels = [point.get("o", "")]
        elif kind == "covergroup":
            hierarchy = point.get("h", "").split(".")
            labels = hierarchy[:2]
        else:
            continue
        unit = pathlib.Path(point.get("f", "?")).stem
        for label in labels:
            if label in names:
                entry = found.setdefault(label, {"units": set(), "bins": {}})
                entry["units"].add(unit)
                # Merge a point over testbenches and instances, keeping covergroup bins apart
                bin_key = (point.get("f"), point.get("l"), point.get("n"), point.get("bin", ""))
                entry["bins"][bin_key] = entry["bins"].get(bin_key, 0) + point["count"]
    rules = {rule.target: rule for rule in exclusions if rule.kind == "cover"}
    rows = []
    for name in names:
        entry = found.get(name)
        rule = rules.get(name)
        if entry is None:
            rows.append((name, "?", 0, 0, rule))
            continue
        hit_bins = sum(count > 0 for count in entry["bins"].values())
        if rule is not None:
            rule.points += 1
            rule.hits += hit_bins == len(entry["bins"])
        rows.append((name, ",".join(sorted(entry["units"])), hit_bins, len(entry["bins"]), rule))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--missed", action="store_true", help="list every missed line and branch")
    parser.add_argument("--markdown", action="store_true", help="also print the per-unit table for the README")
    options = parser.parse_args()
    failures = []
    try:
        exclusions = read_exclusions()
        merged, problems = check_data()
        failures += problems
        points = read_points(merged)
    except CheckError as error:
        print(f"coverage: {error}")
        print("COVERAGE FAILED")
        return 1

    # Check code coverage file by file
    files = rtl_files()
    whole = {rule.target: rule for rule in exclusions if rule.kind == "file"}
    for rule in exclusions:
        if rule.kind in ("file", "code", "function") and rule.target not in files:
            failures.append(f"{rule.line}: {rule.target} is not in {FILELIST.relative_to(ROOT)}")
    results = code_coverage(points, files, exclusions)
    table = []
    print(f"\n{'RTL file':44} {'lines':>16} {'branches':>16} {'excl':>5}  verdict")
    for name in files:
        if name in whole:
            rule = whole[name]
            rule.points = 1
            print(f"{name:44} {'excluded':>16} {'':>16} {'':>5}  {rule.reason}")
            if rule.category == "nocode" and (results[name]["lines"] or results[name]["branches"]):
                failures.append(f"{rule.line}: {name} is excluded as nocode but has line or branch points")
            continue
        result = results[name]
        lines_hit = sum(result["lines"].values())
        lines_total = len(result["lines"])
        branches_hit = sum(hit for _, _, hit in result["branches"])
        branches_total = len(result["branches"])
        line_share = percent(lines_hit, lines_total)
        branch_share = percent(branches_hit, branches_total)
        if not lines_total and not branches_total:
            verdict = "FAIL, no points"
            failures.append(f"{name} has no line or branch points, exclude it as nocode if it holds none")
        elif line_share < THRESHOLD or (branches_total and branch_share < THRESHOLD):
            verdict = "FAIL"
            failures.append(f"{name} below {THRESHOLD:.0f} %: lines {line_share:.1f} %, branches {branch_share:.1f} %")
        else:
            verdict = "pass"
        branch_text = f"{branches_hit}/{branches_total} {branch_share:5.1f}%" if branches_total else "none"
        table.append((name, f"{lines_hit}/{lines_total} ({line_share:.1f} %)",
                      f"{branches_hit}/{branches_total} ({branch_share:.1f} %)" if branches_total else "none"))
        print(f"{name:44} {f'{lines_hit}/{lines_total} {line_share:5.1f}%':>16} {branch_text:>16} "
              f"{result['excluded']:>5}  {verdict}")
        if options.missed or verdict == "FAIL":
            missed = sorted(number for number, hit in result["lines"].items() if not hit)
            arms = sorted(f"{number}:{kind}" for number, kind, hit in result["branches"] if not hit)
            limit = None if options.missed else 12
            if missed:
                print(f"    missed lines {', '.join(map(str, missed[:limit]))}{' ...' if missed[limit:] and limit else ''}")
            if arms:
                print(f"    missed branches {', '.join(arms[:limit])}{' ...' if arms[limit:] and limit else ''}")

    # Check the cover points of the test plan
    try:
        names = read_plan()
    except CheckError as error:
        failures.append(str(error))
        names = []
    rows = cover_points(points, names, exclusions)
    unit_points = {}
    for name, unit, hit_bins, total_bins, rule in rows:
        if rule is None:
            for part in unit.split(","):
                counted = unit_points.setdefault(part, [0, 0])
                counted[0] += total_bins > 0 and hit_bins == total_bins
                counted[1] += 1
    planned = set(names)
    for rule in exclusions:
        if rule.kind == "cover" and rule.target not in planned:
            failures.append(f"{rule.line}: cover point {rule.target} is not in the test plan")
    if rows:
        units = {}
        print(f"\n{'cover point':40} {'unit':28} {'bins hit':>9}  verdict")
        for name, unit, hit_bins, total_bins, rule in rows:
            counted = units.setdefault(unit, [0, 0])
            if total_bins == 0:
                verdict = "FAIL, not found in the data"
                if rule is None:
                    failures.append(f"cover point {name} is not in the coverage data")
                else:
                    verdict = f"excluded, not found ({rule.reason})"
            elif hit_bins < total_bins and rule is None:
                verdict = "FAIL, not hit"
                failures.append(f"cover point {name} hit {hit_bins} of {total_bins} bins")
            elif rule is not None:
                verdict = f"excluded ({rule.reason})"
            else:
                verdict = "hit"
            if rule is None:
                counted[1] += 1
                counted[0] += total_bins > 0 and hit_bins == total_bins
            print(f"{name:40} {unit:28} {f'{hit_bins}/{total_bins}':>9}  {verdict}")
        print(f"\n{'unit':28} cover points hit")
        for unit in sorted(units):
            print(f"{unit:28} {units[unit][0]}/{units[unit][1]}")
        hit_total = sum(hit for hit, _ in units.values())
        total = sum(count for _, count in units.values())
        print(f"{'all':28} {hit_total}/{total}, {len(rows) - total} excluded")

    # Print the table for the README
    if options.markdown:
        print("\n| Unit | Lines | Branches | Cover points |\n|---|---|---|---|")
        for name, lines_text, branches_text in table:
            unit = pathlib.Path(name).stem
            hit, total = unit_points.get(unit, (0, 0))
            print(f"| `{unit}` | {lines_text} | {branches_text} | {f'{hit}/{total}' if total else 'none'} |")
        for unit in sorted(set(unit_points) - {pathlib.Path(name).stem for name, _, _ in table}):
            print(f"| `{unit}` | | | {unit_points[unit][0]}/{unit_points[unit][1]} |")

    # Refuse exclusions that match nothing or excuse a point that was hit
    for rule in exclusions:
        if not rule.points:
            failures.append(f"{rule.line}: exclusion of {rule.target} '{rule.pattern}' matches nothing")
        elif rule.hits and not CLASSES[rule.category]:
            failures.append(f"{rule.line}: {rule.target} '{rule.pattern}' is excluded as {rule.category} but was hit")

    print()
    if failures:
        for failure in failures:
            print(f"coverage: {failure}")
        print(f"COVERAGE FAILED, {len(failures)} problems")
        return 1
    print(f"COVERAGE PASSED, every RTL file at {THRESHOLD:.0f} % of lines and branches or more, every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
