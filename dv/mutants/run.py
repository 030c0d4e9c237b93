#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import difflib
import json
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
FILELIST = ROOT / "rtl" / "plm_fec.f"
LISTS = ROOT / "dv" / "lists"
# Build folder of the calling test run, whose testbenches and stimulus the copies may take
MAIN_BUILD = ROOT / os.environ.get("PLM_BUILD", "build")
BUILD = MAIN_BUILD / "mutants"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "unit", "class"]
MAX_WAIVERS = 2

# Failure messages that count as a kill, strongest first
KILL_PATTERNS = [
    ("assertion", re.compile(r"assertion\b.*\bfailed", re.IGNORECASE)),
    ("watchdog", re.compile(r"watchdog", re.IGNORECASE)),
    ("check", re.compile(r"TEST FAILED")),
]
TIMEOUT_PATTERN = re.compile(r"TIMEOUT after|TimeoutExpired")
BUILD_PATTERN = re.compile(r"build failed")

FAILING = {"SURVIVED", "SURVIVED-TIMEOUT", "BUILD-ERROR", "LINE-GONE", "UNDECIDED",
           "BASELINE-FAILED"}
WAIVABLE = {"SURVIVED", "SURVIVED-TIMEOUT"}

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class TableError(Exception):
    pass


def read_table():
    # Parse every row, an unparsed line stops the run
    if not TABLE.exists():
        raise TableError(f"{TABLE.relative_to(ROOT)} is missing")
    rows = []
    header = None
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is None:
            if fields != COLUMNS:
                raise TableError(f"line {number}: expected the columns {' '.join(COLUMNS)}")
            header = fields
            continue
        if len(fields) != len(COLUMNS):
            raise TableError(f"line {number}: {len(fields)} fields, expected {len(COLUMNS)}")
        row = dict(zip(COLUMNS, fields))
        if not re.fullmatch(r"m\d+", row["id"]) or not row["line"].isdigit():
            raise TableError(f"line {number}: bad id or line number")
        if row["old"] == row["new"]:
            raise TableError(f"line {number}: {row['id']} does not change its line")
        row["tests"] = row["test"].split(",")
        rows.append(row)
    if header is None:
        raise TableError("the table has no column header")
    ids = [row["id"] for row in rows]
    if len(ids) != len(set(ids)):
        raise TableError("the table repeats an id")
    return rows


def read_id_lines(path, known_ids):
    # Yield the line number, mutant id and text of each line of a list keyed by mutant
    if not path.exists():
        return
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        ident, _, rest = line.partition(" ")
        if ident not in known_ids:
            raise TableError(f"{path.name} line {number}: {ident} is not in the table")
        yield number, ident, rest.strip()


def read_waivers(known_ids):
    # Allow at most a couple of survivors, each with its reason
    waivers = {}
    for number, ident, reason in read_id_lines(WAIVERS, known_ids):
        if not reason:
            raise TableError(f"waivers.txt line {number}: {ident} has no reason")
        waivers[ident] = reason
    if len(waivers) > MAX_WAIVERS:
        raise TableError(f"waivers.txt lists {len(waivers)} mutants, "
                         f"at most {MAX_WAIVERS} are allowed")
    return waivers


def read_equivalent(known_ids):
    # Map each mutant proved equivalent to the module the proof compares
    modules = {}
    for number, ident, rest in read_id_lines(EQUIVALENT, known_ids):
        fields = rest.split(None, 1)
        if len(fields) < 2:
            raise TableError(f"equivalent.txt line {number}: needs an id, a module and a reason")
        modules[ident] = fields[0]
    return modules


def absolute_filelist(root, target):
    # Rewrite the shipped file list with the paths of one tree
    lines = []
    for line in FILELIST.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("+incdir+"):
            lines.append("+incdir+" + str(root / line[len("+incdir+"):]))
        else:
            lines.append(str(root / line))
    target.write_text("\n".join(lines) + "\n")


def prove_equivalent(copy, module, timeout):
    # Compare the mutated module with the original one in eqy
    work = copy / "build" / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    absolute_filelist(ROOT, work / "gold.f")
    absolute_filelist(copy, work / "gate.f")
    sections = []
    for name in ("gold", "gate"):
        sections.append(f"[{name}]\nread_slang -D SYNTHESIS -f {work / (name + '.f')} "
                        f"--top {module}\nprep -top {module}\n")
    sections.append("[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\n")
    (work / "mutant.eqy").write_text("\n".join(sections))
    try:
        process = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, capture_output=True,
                                 text=True, timeout=timeout)
    except FileNotFoundError:
        return "UNDECIDED", "eqy not found"
    except subprocess.TimeoutExpired:
        return "UNDECIDED", "eqy reached the wall-clock limit"
    output = process.stdout + process.stderr
    (work / "eqy.log").write_text(output)
    if process.returncode == 0 and "Successfully proved designs equivalent" in output:
        return "EQUIVALENT", f"proved equivalent to {module} by eqy"
    return "UNDECIDED", f"eqy did not prove {module} equivalent (exit {process.returncode})"


def read_list_entries():
    # Map each test name to its list line
    entries = {}
    for list_file in sorted(LISTS.glob("*.list")):
        for line in list_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = shlex.split(line)
            if len(fields) >= 2:
                entries.setdefault(fields[1], line)
    return entries


def copy_repository(destination):
    # Copy the sources without the build tree, the git data or caches
    def ignore(folder, names):
        skipped = {name for name in names
                   if name in (".git", "__pycache__") or name.endswith(".pyc")}
        if pathlib.Path(folder).resolve() == ROOT:
            skipped |= {name for name in names if name == "build"}
        return skipped

    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)


def write_lists(copy, groups, entries):
    # Replace the copied lists with the tests this run needs
    for list_file in (copy / "dv" / "lists").glob("*.list"):
        list_file.unlink()
    known = copy / "dv" / "lists" / "known_failures.txt"
    if known.exists():
        known.unlink()
    for name, tests in groups.items():
        lines = [entries[test] for test in tests]
        (copy / "dv" / "lists" / f"{name}.list").write_text("\n".join(lines) + "\n")


def locate(row, lines):
    # Find the line by its text, allowing for edits above it since the draw
    wanted = int(row["line"])
    if 0 < wanted <= len(lines) and lines[wanted - 1].strip() == row["old"]:
        return wanted, ""
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, "line gone"
    nearest = min(matches, key=lambda number: abs(number - wanted))
    note = f"line moved from {wanted} to {nearest}"
    if len(matches) > 1:
        note += f", nearest of {len(matches)} equal lines"
    return nearest, note


def apply_mutant(row, copy):
    # Rewrite the one line in the copy and return the diff
    path = copy / row["file"]
    if not path.exists():
        return None, "file gone", ""
    text = path.read_text()
    lines = text.split("\n")
    number, note = locate(row, lines)
    if number is None:
        return None, note, ""
    original = lines[number - 1]
    indent = original[: len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    diff = "".join(difflib.unified_diff(
        text.splitlines(keepends=True), "\n".join(lines).splitlines(keepends=True),
        fromfile="a/" + row["file"], tofile="b/" + row["file"], n=2))
    return number, note, diff


def copy_environment():
    # Keep the copies' work below their own build folder and share the compiler cache
    env = dict(os.environ, PLM_BUILD="build")
    env.pop("PLM_RESULTS", None)
    env.setdefault("CCACHE_DIR", str(MAIN_BUILD / "ccache"))
    return env


def run_copy(copy, jobs, timeout):
    # Run the test runner inside the copy, killing its process group at the wall-clock limit
    # A copy takes the main run's testbench where its sources match, which spares the baseline
    # every build.
    prebuilt = MAIN_BUILD / "test" / "_build"
    command = [sys.executable, "dv/run_tests.py", "--jobs", str(jobs), "--timeout", str(timeout),
               "--prebuilt", str(prebuilt)]
    log = copy / "mutant_run.log"
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=copy_environment())
        try:
            process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            timed_out = True
            for kill_signal in (signal.SIGTERM, signal.SIGKILL):
                try:
                    os.killpg(process.pid, kill_signal)
                except ProcessLookupError:
                    break
                try:
                    process.wait(timeout=10)
                    break
                except subprocess.TimeoutExpired:
                    continue
    output = log.read_text(errors="replace")
    results = {}
    for line in output.splitlines():
        match = re.match(r"\s+(PASS|FAIL)\s+(\S+)\s+\d+ s, cpu \d+ s\s*(.*)$", line)
        if match:
            results[match.group(2)] = (match.group(1), match.group(3))
    return timed_out, results, output


def test_logs(copy, test):
    # Gather the logs of the judged test, including those a Python test keeps in its own folder
    build = copy / "build"
    paths = sorted((build / "test" / test).glob("*.log"))
    paths += sorted(path for path in build.rglob("*.log") if (build / "test") not in path.parents)
    return [(path, path.read_text(errors="replace")) for path in paths if path.name != "build.log"]


def judge(copy, tests, timed_out, results):
    # Decide the verdict from the runner results and the logs
    if timed_out:
        return "SURVIVED-TIMEOUT", "wall-clock limit reached"
    for test in tests[:-1]:
        status = results.get(test, ("MISSING", ""))[0]
        if status != "PASS":
            return "UNDECIDED", f"setup test {test} reported {status}"
    final = tests[-1]
    if final not in results:
        return "UNDECIDED", f"no result for {final}"
    status, detail = results[final]
    if status == "PASS":
        return "SURVIVED", f"{final} passed"
    logs = test_logs(copy, final)
    if any(TIMEOUT_PATTERN.search(text) for _, text in logs):
        return "SURVIVED-TIMEOUT", f"{final} reached the runner time-out"
    if BUILD_PATTERN.search(detail) or any(BUILD_PATTERN.search(text) for _, text in logs):
        return "BUILD-ERROR", f"{final} did not build"
    for kind, pattern in KILL_PATTERNS:
        for path, text in logs:
            for line in text.splitlines():
                if pattern.search(line):
                    where = path.relative_to(copy)
                    return "KILLED", f"{kind} in {where}: {line.strip()[:120]}"
    return "UNDECIDED", f"{final} failed without a check, assertion or watchdog message"


def stimulus_paths(entries, tests):
    # Files and folders the setup tests write below build/
    paths = []
    for test in tests:
        for argument in shlex.split(entries[test])[2:]:
            if argument.startswith("build/"):
                paths.append(argument)
    return paths


def take_stimulus(source, copy, paths):
    # Copy the stimulus of the baseline run, because the setup tests read no RTL
    # The source is the build folder of the baseline copy or of the main run.
    for path in paths:
        origin = source / path[len("build/"):]
        target = copy / path
        target.parent.mkdir(parents=True, exist_ok=True)
        if origin.is_dir():
            shutil.copytree(origin, target, dirs_exist_ok=True)
        elif origin.exists():
            shutil.copy2(origin, target)
        else:
            return False
    return True


def tidy(copy):
    # Drop the compiled models, keep the logs
    for folder in list((copy / "build").rglob("obj")):
        if folder.is_dir():
            shutil.rmtree(folder, ignore_errors=True)


def main_run_results():
    # Read the verdicts that the calling test run has reached so far on these sources
    # dv/run_tests.py names its results file only to the commands it starts, so a file left by
    # an earlier run is never taken for the current sources.
    path = os.environ.get("PLM_RESULTS")
    if not path:
        return {}
    try:
        return json.loads(pathlib.Path(path).read_text())
    except (OSError, ValueError):
        return {}


def run_baseline(rows, entries, options):
    # Run each needed test sequence once on unchanged sources
    sequences = {}
    for row in rows:
        sequences.setdefault(row["test"], row["tests"])

    # Take the sequences that the calling test run has already passed
    # Their stimulus is then copied from its build folder.
    main_results = main_run_results()
    passed = {}
    sources = {}
    for key, tests in sequences.items():
        if all(main_results.get(test) == "PASS" for test in tests):
            passed[key] = True
            sources[key] = MAIN_BUILD
            say(f"baseline: {key} passed in the calling test run")
    remaining = {key: tests for key, tests in sequences.items() if key not in passed}
    if not remaining:
        return passed, sources

    copy = BUILD / "baseline"
    say(f"baseline: {len(remaining)} test sequences on unchanged sources")
    copy_repository(copy)
    groups = {f"baseline_{index:02d}": tests for index, tests in enumerate(remaining.values())}
    write_lists(copy, groups, entries)
    rounds = -(-len(groups) // options.jobs)
    timed_out, results, _ = run_copy(copy, options.jobs, options.timeout * rounds)
    for key, tests in remaining.items():
        good = not timed_out and all(results.get(test, ("MISSING",))[0] == "PASS" for test in tests)
        passed[key] = good
        sources[key] = copy / "build"
        say(f"baseline: {key} {'passes' if good else 'FAILS'}")
    if not options.keep:
        tidy(copy)
    return passed, sources


def run_mutant(row, entries, options, baseline, stimulus_sources, equivalent):
    start = time.time()
    ident = row["id"]
    copy = BUILD / ident
    if baseline is not None and ident not in equivalent and not baseline[row["test"]]:
        return "BASELINE-FAILED", f"{row['test']} fails without the mutant", ""
    copy_repository(copy)
    number, note, diff = apply_mutant(row, copy)
    if number is None:
        return "LINE-GONE", note, ""

    # Prove a mutant listed as equivalent instead of running its test
    if ident in equivalent and not options.dry_run:
        say(f"{ident}: proving {equivalent[ident]} equivalent on {row['file']}:{number}")
        verdict, detail = prove_equivalent(copy, equivalent[ident], options.timeout)
        return verdict, f"{detail}, {time.time() - start:.0f} s", diff
    # Run the setup tests again only without a baseline to take their stimulus from
    tests = row["tests"]
    setup = tests[:-1]
    if baseline is not None and setup:
        if not take_stimulus(stimulus_sources[row["test"]], copy, stimulus_paths(entries, setup)):
            return "UNDECIDED", "stimulus of the baseline run is missing", diff
        tests = tests[-1:]
    write_lists(copy, {"mutant": tests}, entries)
    if options.dry_run:
        where = f"applied at {row['file']}:{number}" + (f" ({note})" if note else "")
        return "DRY-RUN", f"{where}, would run {row['test']}", diff
    say(f"{ident}: running {row['test']} on {row['file']}:{number} ({row['operator']})")
    timed_out, results, _ = run_copy(copy, 1, options.timeout)
    verdict, detail = judge(copy, tests, timed_out, results)
    if note:
        detail += f" ({note})"
    if not options.keep:
        tidy(copy)
    return verdict, f"{detail}, {time.time() - start:.0f} s", diff


def default_jobs():
    # Take the cores the test runner granted, or half of those this process may use
    if os.environ.get("PLM_JOBS", "").isdigit():
        return max(1, int(os.environ["PLM_JOBS"]))
    return max(1, len(os.sched_getaffinity(0)) // 2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="run only these mutants")
    parser.add_argument("--unit", action="append", default=[],
                        help="run only the mutants of a unit")
    parser.add_argument("--dry-run", action="store_true",
                        help="make the copies and show the diffs without running any test")
    parser.add_argument("--jobs", type=int, default=default_jobs(), help="mutants run side by side")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per mutant in s")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the run of the tests on unchanged sources")
    parser.add_argument("--keep", action="store_true", help="keep the compiled models")
    options = parser.parse_args()

    # Load the table, the waivers and the test lists
    try:
        rows = read_table()
        waivers = read_waivers({row["id"] for row in rows})
        equivalent = read_equivalent({row["id"] for row in rows})
    except TableError as error:
        print(f"mutants: {error}")
        print("TEST FAILED")
        return 1
    entries = read_list_entries()

    # Select the rows
    selected = rows
    if options.ids:
        unknown = set(options.ids) - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: unknown ids {' '.join(sorted(unknown))}")
            print("TEST FAILED")
            return 1
        selected = [row for row in selected if row["id"] in options.ids]
    if options.unit:
        selected = [row for row in selected if row["unit"] in options.unit]
    if not selected:
        print("mutants: no mutants selected")
        print("TEST FAILED")
        return 1
    missing = sorted({test for row in selected for test in row["tests"]} - set(entries))
    if missing:
        print(f"mutants: tests not found in dv/lists: {' '.join(missing)}")
        print("TEST FAILED")
        return 1

    BUILD.mkdir(parents=True, exist_ok=True)
    mode = "dry run" if options.dry_run else f"{options.jobs} at a time, {options.timeout} s each"
    say(f"mutants: {len(selected)} of {len(rows)} selected, {mode}")

    baseline = None
    stimulus_sources = {}
    if not options.dry_run and not options.no_baseline:
        baseline, stimulus_sources = run_baseline(
            [row for row in selected if row["id"] not in equivalent], entries, options)

    # Run the mutants side by side
    verdicts = {}
    jobs = 1 if options.dry_run else options.jobs
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_mutant, row, entries, options, baseline, stimulus_sources,
                               equivalent): row
                   for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                verdict, detail, diff = future.result()
            except Exception as error:
                verdict, detail, diff = "UNDECIDED", f"runner error: {error!r}", ""
            verdicts[row["id"]] = (verdict, detail)
            say(f"{row['id']}: {verdict} {detail}")
            if options.dry_run and diff:
                say(diff.rstrip("\n"))

    # Summarise, with the waived survivors apart
    results_file = BUILD / ("dry_run.tsv" if options.dry_run else "results.tsv")
    lines = ["id\tunit\tverdict\tdetail"]
    counts = {}
    failures = 0
    for row in selected:
        verdict, detail = verdicts[row["id"]]
        if verdict in WAIVABLE and row["id"] in waivers:
            detail += f" (waived: {waivers[row['id']]})"
            verdict += " WAIVED"
        elif verdict in FAILING:
            failures += 1
        counts[verdict] = counts.get(verdict, 0) + 1
        lines.append(f"{row['id']}\t{row['unit']}\t{verdict}\t{detail}")
    results_file.write_text("\n".join(lines) + "\n")
    for ident in sorted(set(waivers) - {row["id"] for row in selected}):
        say(f"mutants: waiver for {ident} not used in this run")
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    say(f"mutants: {summary}, see {results_file.relative_to(ROOT)}")
    if options.dry_run:
        ok = all(verdicts[row["id"]][0] == "DRY-RUN" for row in selected)
        say("dry run: every mutant applied" if ok else "dry run: some mutants did not apply")
        return 0 if ok else 1
    say("TEST PASSED" if failures == 0 else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
