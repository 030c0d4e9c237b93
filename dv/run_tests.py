#!/usr/bin/env python3
# Test runner

import argparse
import hashlib
import importlib.util
import json
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
# PLM_BUILD moves the work folders, so that several checkouts can share one tree
BUILD_ROOT = ROOT / os.environ.get("PLM_BUILD", "build")
BUILD = BUILD_ROOT / "test"
TIMES = BUILD / "times.json"
# Verdicts of the current run, for the commands it starts, such as the mutant baseline
RESULTS = BUILD / "results.json"
# Compile the code that runs once (initial and settle) without optimization, because it is a
# fifth of the top-level model and -O1 triples its compile time
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
]
# Count lines, branches and the cover points of the plan in the test builds, when asked for
# The path is relative to the repository, where Verilator runs, so that a mutant copy builds with
# the same options and finds the same compiled files in the compiler cache.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
# Merged coverage data of the last test run and the record of the sources it came from
COVERAGE = BUILD / "_coverage"
# Sources whose change makes the merged data stale
COVERAGE_SOURCES = ("rtl/**/*.sv", "rtl/**/*.svh", "rtl/**/*.f", "dv/**/*.sv", "dv/**/*.svh", "dv/**/*.f",
                    "dv/**/*.vlt", "dv/lists/*.list")
# Compile each generated file on its own, so that the compiler cache reuses every file a
# planted fault leaves unchanged
OUTPUT_GROUPS = 0
# Compile the top-level testbench in eight groups, which takes a fifth less compile time, because
# only one mutant rebuilds it. A count must not follow the cores, so that a mutant copy groups its
# files as the main run did.
GROUPED_BUILDS = {"dv/tb/tb.f": 8}

# Estimated seconds of one CPU for work that has no recorded time yet
DEFAULT_COST = {"build": 300, "sv": 60, "svpy": 90, "py": 30, "cmd": 300, "merge": 30}
CMD_COST = {"mutants": 1800, "elab": 300, "lint": 120, "coverage": 30}
# Entries that --no-checks leaves out
STATIC_CHECKS = ("lint", "elab")


PRINT_LOCK = threading.Lock()
# CPU seconds of the commands that the current worker thread has run
CPU = threading.local()


def shown(path):
    # Name a log inside the tree by its relative path, and one in an outside build folder in full
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def say(text):
    # Print whole lines from the worker threads
    with PRINT_LOCK:
        sys.stdout.write(text + "\n")
        sys.stdout.flush()


def usable_cores():
    # Honour taskset and container limits
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:
        return max(1, os.cpu_count() or 1)


def read_lists(selected, folder):
    # Collect test lines from every list file
    tests = []
    for list_file in sorted((ROOT / folder).glob("*.list")):
        for line in list_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = shlex.split(line)
            kind, name = fields[0], fields[1]
            if selected and not any(name.startswith(pattern) for pattern in selected):
                continue
            tests.append((kind, name, fields[2:], list_file.name))
    return tests


def known_failures():
    path = ROOT / "dv" / "lists" / "known_failures.txt"
    if not path.exists():
        return {}
    known = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def tool_environment():
    # Share one compiler cache across the run and the mutant copies
    env = dict(os.environ)
    if subprocess.run(["sh", "-c", "command -v ccache"], stdout=subprocess.DEVNULL).returncode == 0:
        env.setdefault("OBJCACHE", "ccache")
        env.setdefault("CCACHE_DIR", str(BUILD_ROOT / "ccache"))
        env.setdefault("CCACHE_MAXSIZE", "8G")
        env.setdefault("CCACHE_NOHASHDIR", "1")
        env.setdefault("CCACHE_BASEDIR", str(ROOT))
        # Verilator includes a precompiled header in every file, which ccache accepts only so
        env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


ENV = tool_environment()
# Folder of finished testbench builds that may be taken when their sources match
PREBUILT = None


def run(cmd, log, timeout, cwd=ROOT, env=None):
    # Run one command and keep its output in a log
    # The command gets its own process group, so that a time-out also ends the tools it started.
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, env=env or ENV,
                                   start_new_session=True)
        expired = threading.Event()
        timer = threading.Timer(timeout, stop_group, (process.pid, expired))
        timer.start()
        # Wait with wait4, which also returns the CPU time of the command and every tool it waited for
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        CPU.seconds = getattr(CPU, "seconds", 0.0) + usage.ru_utime + usage.ru_stime
        if expired.is_set():
            handle.write(f"\nTIMEOUT after {timeout} s\n")
            return 124
        return process.returncode


def stop_group(pid, expired):
    # End the command and its tools at the time limit
    expired.set()
    for kill_signal in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(pid, kill_signal)
        except ProcessLookupError:
            return
        time.sleep(10)


def in_build(argument):
    # Move generated stimulus below PLM_BUILD, where the simulations look for it
    if argument.startswith("build/"):
        return str(BUILD_ROOT / argument[len("build/"):])
    return argument


def stimulus_paths(args):
    # Folders and files a generator writes, named relative to the build folder
    return [argument[len("build/"):] for argument in args if argument.startswith("build/")]


def uses_path(args, path):
    pattern = re.compile(r"(^|/|=)" + re.escape(path) + r"(/|$)")
    return any(pattern.search(argument) for argument in args)


class Task:
    def __init__(self, key, kind, label, cost):
        self.key = key
        self.kind = kind
        self.label = label
        self.cost = cost
        self.needs = []
        self.after = []
        self.users = []
        self.rank = 0.0
        self.ok = None
        self.detail = ""
        self.status = ""
        self.source = ""


def build_key(filelist, top):
    return filelist.replace("/", "_").replace(".", "_") + "__" + top


def source_files(obj):
    # Name the files Verilator read, from its own record, relative to the repository
    names = []
    for record in sorted(obj.glob("*__verFiles.dat")):
        for line in record.read_text().splitlines():
            if line.startswith("S "):
                name = pathlib.Path(shlex.split(line)[-1])
                if name.is_absolute() and ROOT in name.parents:
                    name = name.relative_to(ROOT)
                names.append(str(name))
    return names


def fingerprint(names, flags):
    # Hash the options and the contents of the named files as found in this repository
    digest = hashlib.sha256(" ".join(flags).encode())
    for name in names:
        path = pathlib.Path(name) if pathlib.Path(name).is_absolute() else ROOT / name
        digest.update(name.encode() + b"\0")
        try:
            digest.update(path.read_bytes())
        except OSError:
            return ""
    return digest.hexdigest()


def reuse_build(key, out):
    # Take a testbench that another tree built from the same sources, such as the mutant baseline
    # taking the main run's builds
    if PREBUILT is None:
        return False
    origin = PREBUILT / key
    try:
        record = json.loads((origin / "sources.json").read_text())
    except (OSError, ValueError):
        return False
    sim = origin / "obj" / "sim"
    if not record.get("digest") or fingerprint(record["files"], build_flags()) != record["digest"] or not sim.exists():
        return False
    (out / "obj").mkdir(parents=True, exist_ok=True)
    link = out / "obj" / "sim"
    if link.is_symlink() or link.exists():
        link.unlink()
    link.symlink_to(sim)
    (out / "build.log").write_text(f"reused {sim}, built from the same sources\n")
    return True


def build_flags():
    # Build with coverage in a coverage run and in the mutant copies it starts
    # The copies collect nothing, but building as the main run did lets them take its
    # testbenches and compiled files, as they did before coverage.
    if os.environ.get("PLM_COVERAGE_BUILD") == "1":
        return VERILATOR_FLAGS + COVERAGE_FLAGS
    return VERILATOR_FLAGS


def build_sv(filelist, top, timeout, jobs):
    # Build one file list and top, shared by every test that uses it
    key = build_key(filelist, top)
    out = BUILD / "_build" / key
    out.mkdir(parents=True, exist_ok=True)
    if reuse_build(key, out):
        return True, "reused"
    flags = build_flags()
    groups = GROUPED_BUILDS.get(filelist, OUTPUT_GROUPS)
    build_cmd = ["verilator", *flags, "--output-groups", str(groups), "-j", str(jobs),
                 "-f", str(ROOT / filelist), "--top-module", top,
                 "-Mdir", str(out / "obj"), "-o", "sim", "+incdir+" + str(ROOT / "rtl" / "common")]
    code = run(build_cmd, out / "build.log", timeout)
    if code != 0:
        return False, "build failed, see " + shown(out / "build.log")

    # Record the sources, so that another tree can take this build
    names = source_files(out / "obj")
    record = {"files": names, "digest": fingerprint(names, flags) if names else ""}
    (out / "sources.json").write_text(json.dumps(record, indent=1) + "\n")
    return True, ""


def run_sv(name, args, timeout, coverage):
    filelist, top = args[0], args[1]
    plusargs = args[2:]
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    build_dir = BUILD / "_build" / build_key(filelist, top)
    # Start from random initial state, seeded by the test name so reruns match
    init_seed = zlib.crc32(name.encode()) % 100000 + 1
    sim_cmd = [str(build_dir / "obj" / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{init_seed}", *plusargs]

    # Drop the data of an earlier run, so that the merge never takes it for this one
    data = out / "coverage.dat"
    data.unlink(missing_ok=True)
    if coverage:
        sim_cmd.append("+verilator+coverage+file+" + data.name)
    code = run(sim_cmd, out / "sim.log", timeout, cwd=out)
    text = (out / "sim.log").read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, "" if passed else "see " + shown(out / "sim.log")


def run_svpy(name, args, timeout, coverage):
    # Simulate, then let a Python checker judge the trace the simulation wrote
    filelist, top, checker = args[0], args[1], args[2]
    ok, detail = run_sv(name, [filelist, top, *args[3:]], timeout, coverage)
    if not ok:
        return ok, detail
    out = BUILD / name
    code = run([sys.executable, str(ROOT / checker), str(out)], out / "check.log", timeout)
    text = (out / "check.log").read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, "" if passed else "see " + shown(out / "check.log")


def run_cmd(name, args, timeout, jobs):
    # Run a make target or other command as one check, telling it the cores it may use
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    env = dict(ENV, PLM_JOBS=str(jobs), PLM_RESULTS=str(RESULTS))
    code = run(args, out / "run.log", timeout, env=env)
    return code == 0, "" if code == 0 else "see " + shown(out / "run.log")


def run_py(name, args, timeout):
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    code = run([sys.executable, str(ROOT / args[0]), *[in_build(argument) for argument in args[1:]]],
               out / "run.log", timeout)
    text = (out / "run.log").read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, "" if passed else "see " + shown(out / "run.log")


def source_hashes():
    # Hash every source that the coverage data depends on
    hashes = {}
    for pattern in COVERAGE_SOURCES:
        for path in sorted(ROOT.glob(pattern)):
            if path.is_file():
                hashes[str(path.relative_to(ROOT))] = hashlib.sha256(path.read_bytes()).hexdigest()
    return hashes


def merge_coverage(sim_tests, timeout):
    # Merge the coverage data of every simulation of this run into one file, with its record
    COVERAGE.mkdir(parents=True, exist_ok=True)
    found = [name for name in sim_tests if (BUILD / name / "coverage.dat").exists()]
    missing = [name for name in sim_tests if name not in found]
    say(f"  merging coverage data of {len(found)} of {len(sim_tests)} simulations")
    if not found:
        return False, "no simulation wrote coverage data"
    merged = COVERAGE / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged), *[str(BUILD / name / "coverage.dat") for name in found]]
    code = run(command, COVERAGE / "merge.log", timeout)
    if code != 0 or not merged.exists():
        return False, "see " + shown(COVERAGE / "merge.log")
    record = {"tests": found, "missing": missing, "sources": source_hashes()}
    (COVERAGE / "record.json").write_text(json.dumps(record, indent=1, sort_keys=True) + "\n")
    return True, "" if not missing else f"no data from {', '.join(missing)}"


def write_results(verdicts):
    # Replace the file whole, so that a reader never sees half of it
    partial = RESULTS.with_suffix(".part")
    partial.write_text(json.dumps(verdicts, indent=1, sort_keys=True) + "\n")
    partial.replace(RESULTS)


def load_times():
    try:
        return json.loads(TIMES.read_text())
    except (OSError, ValueError):
        return {}


def mutant_tests():
    # Name the tests that judge the mutants, read by the mutant runner's own table parser
    # A table it refuses orders nothing here, because the mutant run then fails on it itself.
    spec = importlib.util.spec_from_file_location("plm_mutants", ROOT / "dv" / "mutants" / "run.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    try:
        rows = runner.read_table()
    except runner.TableError:
        return set()
    return {test for row in rows for test in row["tests"]}


def plan(tests, times, jobs, coverage):
    # Turn the list lines into tasks with their builds and stimulus generators
    tasks = {}
    order = []
    generators = {}
    for kind, name, args, source in tests:
        key = "test:" + name
        if key in tasks:
            key += f"#{len(order)}"
        cost = times.get(key, CMD_COST.get(name, DEFAULT_COST.get(kind, 60)) if kind == "cmd"
                         else DEFAULT_COST.get(kind, 60))
        task = Task(key, kind, name, cost)
        task.args = args
        task.source = source
        tasks[key] = task
        order.append(task)
        if kind in ("sv", "svpy") and len(args) >= 2:
            build = "build:" + build_key(args[0], args[1])
            if build not in tasks:
                builder = Task(build, "build", f"{args[1]} from {args[0]}", times.get(build, DEFAULT_COST["build"]))
                builder.args = args[:2]
                tasks[build] = builder
                order.append(builder)
            task.needs.append(tasks[build])
        # A later test of the same list that reads a generator's output waits for it
        for path, generator in generators.get(source, []):
            if uses_path(args, path):
                task.needs.append(generator)
        if kind == "py":
            for path in stimulus_paths(args):
                generators.setdefault(source, []).append((path, task))
    # Start the mutant runs after the testbench builds, so that their copies find the compiled
    # files of the unchanged modules in the compiler cache
    # They also wait for the tests that judge the mutants, whose verdicts and stimulus then
    # stand in for the mutant baseline.
    judging = mutant_tests()

    # Merge the coverage data after the last simulation, and check it after the merge
    sims = [task for task in order if task.kind in ("sv", "svpy")]
    if coverage and sims:
        merge = Task("merge:coverage", "merge", "coverage_merge", times.get("merge:coverage", DEFAULT_COST["merge"]))
        merge.after = sims
        merge.source = "coverage"
        tasks[merge.key] = merge
        order.append(merge)
    builds = [task for task in order if task.kind == "build"]
    for task in order:
        if task.kind == "cmd" and task.label not in STATIC_CHECKS:
            task.after = builds
            if task.label == "mutants":
                task.after = builds + [other for other in order
                                       if other.kind != "build" and other.label in judging]
            if task.label == "coverage":
                task.after = sims + [other for other in order if other.kind == "merge"]
    for task in order:
        for need in task.needs + task.after:
            need.users.append(task)

    # Rank by the work that waits behind each task, longest first
    def rank(task):
        if task.rank:
            return task.rank
        behind = [rank(user) for user in task.users]
        spread = sum(user.cost for user in task.users) / jobs
        task.rank = task.cost + max([spread, *behind]) if behind else task.cost
        return task.rank

    for task in order:
        rank(task)
    return order


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="run only tests whose name starts with one of these")
    parser.add_argument("--timeout", type=int, default=3000, help="limit of one test in s")
    parser.add_argument("--long-timeout", type=int, default=6600,
                        help="limit of a build or a cmd entry in s, which may hold many tests")
    parser.add_argument("--jobs", type=int, default=usable_cores(),
                        help="tasks run side by side, by default the cores this process may use")
    parser.add_argument("--lists", default="dv/lists", help="folder of list files, relative to the repository")
    parser.add_argument("--no-checks", action="store_true", help="leave out lint and elab")
    parser.add_argument("--prebuilt", help="folder of testbench builds to take where the sources match")
    parser.add_argument("--coverage", action="store_true",
                        help="build the simulations with line, branch and user coverage and merge their data")
    options = parser.parse_args()
    global PREBUILT
    PREBUILT = pathlib.Path(options.prebuilt).resolve() if options.prebuilt else None
    if options.coverage:
        os.environ["PLM_COVERAGE_BUILD"] = "1"
        ENV["PLM_COVERAGE_BUILD"] = "1"
    jobs = max(1, options.jobs)

    tests = read_lists(options.names, options.lists)
    if options.no_checks:
        tests = [test for test in tests if test[1] not in STATIC_CHECKS]
    known = known_failures()
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    times = load_times()
    tasks = plan(tests, times, jobs, options.coverage)

    # Drop the merged data of an earlier run, which no longer belongs to the last test run
    if any(kind in ("sv", "svpy") for kind, *_ in tests):
        for name in ("merged.dat", "record.json"):
            (COVERAGE / name).unlink(missing_ok=True)
    verdicts = {}
    write_results(verdicts)
    say(f"running {len(tests)} tests with {jobs} jobs")

    # Hand out the cores, the highest ranked ready task first
    guard = threading.Condition()
    waiting = list(tasks)
    state = {"free": jobs}
    passed = failed = expected = 0
    cpu_total = [0.0, 0.0]

    def weight(task):
        # Let builds and the mutant runs use more than one core where there are several
        if task.kind == "build":
            return min(jobs, 4)
        if task.kind == "cmd" and task.label == "mutants":
            return max(1, jobs // 2)
        return 1

    def attempt(task, cores):
        failed_need = next((need for need in task.needs if not need.ok), None)
        if task.kind == "build":
            say(f"building {task.label}")
            return build_sv(task.args[0], task.args[1], options.long_timeout, cores)
        say(f"running {task.label} ({task.source})")
        if failed_need is not None:
            if failed_need.kind == "build":
                return False, failed_need.detail
            return False, f"setup test {failed_need.label} failed"
        if task.kind == "cmd":
            return run_cmd(task.label, task.args, options.long_timeout, cores)
        if task.kind == "merge":
            return merge_coverage([sim.label for sim in task.after], options.timeout)
        if task.kind in ("sv", "svpy"):
            runner = run_sv if task.kind == "sv" else run_svpy
            return runner(task.label, task.args, options.timeout, options.coverage)
        if task.kind == "py":
            return run_py(task.label, task.args, options.timeout)
        return False, f"unknown test kind {task.kind}"

    def execute(task, cores):
        nonlocal passed, failed, expected
        start = time.time()
        CPU.seconds = 0.0

        # Count a crash of the runner itself as a failure of the task
        try:
            ok, detail = attempt(task, cores)
        except Exception as error:
            ok, detail = False, f"runner crashed: {error!r}"
        seconds = time.time() - start
        cpu = CPU.seconds
        with guard:
            task.ok, task.detail = ok, detail
            cpu_total[task.kind == "build"] += cpu
            if ok:
                times[task.key] = round(cpu, 1)
            if task.kind == "build":
                say(f"  {'built' if ok else 'build FAILED for'} {task.label} in {seconds:.0f} s, cpu {cpu:.0f} s {detail}")
            else:
                if ok:
                    status = "PASS"
                    passed += 1
                elif task.label in known:
                    status = "KNOWN FAIL (" + known[task.label] + ")"
                    expected += 1
                else:
                    status = "FAIL"
                    failed += 1
                say(f"  {status} {task.label} {seconds:.0f} s, cpu {cpu:.0f} s {detail}")
                verdicts[task.label] = "PASS" if ok else "FAIL"
                write_results(verdicts)
            state["free"] += cores
            guard.notify_all()

    threads = []
    with guard:
        while waiting:
            ready = [task for task in waiting if all(need.ok is not None for need in task.needs + task.after)]
            if not ready or state["free"] == 0:
                guard.wait()
                continue
            task = max(ready, key=lambda candidate: candidate.rank)

            # Hold the free cores for the mutant run until it can have all of its share
            # Started on fewer, it keeps them to the end and runs its mutants one by one.
            if task.kind == "cmd" and task.label == "mutants" and state["free"] < weight(task):
                guard.wait()
                continue

            waiting.remove(task)
            cores = min(weight(task), state["free"])
            state["free"] -= cores
            thread = threading.Thread(target=execute, args=(task, cores), daemon=True)
            thread.start()
            threads.append(thread)
    for thread in threads:
        thread.join()

    try:
        TIMES.write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")
    except OSError:
        pass
    print(f"cpu time {cpu_total[1]:.0f} s in builds, {cpu_total[0]:.0f} s in tests and checks")
    if expected:
        print(f"{expected} known failures listed in dv/lists/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
