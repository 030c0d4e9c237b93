#!/usr/bin/env python3
# Test runner

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
# PLM_BUILD moves the work folders, so that several checkouts can share one tree
BUILD = ROOT / os.environ.get("PLM_BUILD", "build") / "test"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2", "-j", "2",
    "-CFLAGS", "-O1",
]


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


def run(cmd, log, timeout, cwd=ROOT):
    # Run one command and keep its output in a log
    with open(log, "w") as handle:
        try:
            result = subprocess.run(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
            return result.returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nTIMEOUT after {timeout} s\n")
            return 124


BUILD_LOCKS = {}
BUILD_RESULTS = {}
BUILD_GUARD = threading.Lock()


def build_sv(filelist, top, timeout):
    # Build each file list and top once per run, shared by every test that uses it
    key = filelist.replace("/", "_").replace(".", "_") + "__" + top
    with BUILD_GUARD:
        lock = BUILD_LOCKS.setdefault(key, threading.Lock())
    with lock:
        if key not in BUILD_RESULTS:
            out = BUILD / "_build" / key
            out.mkdir(parents=True, exist_ok=True)
            build_cmd = ["verilator", *VERILATOR_FLAGS, "-f", str(ROOT / filelist), "--top-module", top,
                         "-Mdir", str(out / "obj"), "-o", "sim", "+incdir+" + str(ROOT / "rtl" / "common")]
            code = run(build_cmd, out / "build.log", timeout)
            BUILD_RESULTS[key] = (code == 0, out)
        return BUILD_RESULTS[key]


def run_sv(name, args, timeout):
    filelist, top = args[0], args[1]
    plusargs = args[2:]
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    built, build_dir = build_sv(filelist, top, timeout)
    if not built:
        return False, "build failed, see " + str((build_dir / "build.log").relative_to(ROOT))
    # Start from random initial state, seeded by the test name so reruns match
    init_seed = zlib.crc32(name.encode()) % 100000 + 1
    sim_cmd = [str(build_dir / "obj" / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{init_seed}", *plusargs]
    code = run(sim_cmd, out / "sim.log", timeout, cwd=out)
    text = (out / "sim.log").read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, "" if passed else "see " + str((out / "sim.log").relative_to(ROOT))


def run_svpy(name, args, timeout):
    # Simulate, then let a Python checker judge the trace the simulation wrote
    filelist, top, checker = args[0], args[1], args[2]
    ok, detail = run_sv(name, [filelist, top, *args[3:]], timeout)
    if not ok:
        return ok, detail
    out = BUILD / name
    code = run([sys.executable, str(ROOT / checker), str(out)], out / "check.log", timeout)
    text = (out / "check.log").read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, "" if passed else "see " + str((out / "check.log").relative_to(ROOT))


def run_cmd(name, args, timeout):
    # Run a make target or other command as one check
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    code = run(args, out / "run.log", timeout)
    return code == 0, "" if code == 0 else "see " + str((out / "run.log").relative_to(ROOT))


def run_py(name, args, timeout):
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    code = run([sys.executable, str(ROOT / args[0]), *args[1:]], out / "run.log", timeout)
    text = (out / "run.log").read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, "" if passed else "see " + str((out / "run.log").relative_to(ROOT))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="run only tests whose name starts with one of these")
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--jobs", type=int, default=max(1, min(4, (os.cpu_count() or 2) // 2)),
                        help="list files run side by side")
    parser.add_argument("--lists", default="dv/lists", help="folder of list files, relative to the repository")
    parser.add_argument("--no-checks", action="store_true", help="leave out the cmd entries (lint, elab)")
    options = parser.parse_args()

    tests = read_lists(options.names, options.lists)
    if options.no_checks:
        tests = [test for test in tests if test[0] != "cmd"]
    known = known_failures()
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    # Run the list files side by side, the tests of one list in order
    groups = {}
    for test in tests:
        groups.setdefault(test[3], []).append(test)

    def run_group(group):
        results = []
        for kind, name, args, source in group:
            start = time.time()
            print(f"running {name} ({source})", flush=True)
            runner = {"sv": run_sv, "svpy": run_svpy, "py": run_py, "cmd": run_cmd}.get(kind)
            if runner is None:
                ok, detail = False, f"unknown test kind {kind}"
            else:
                ok, detail = runner(name, args, options.timeout)
            seconds = time.time() - start
            if ok:
                status = "PASS"
            elif name in known:
                status = "KNOWN FAIL (" + known[name] + ")"
            else:
                status = "FAIL"
            print(f"  {status} {name} {seconds:.0f} s {detail}", flush=True)
            results.append(status)
        return results

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for results in pool.map(run_group, groups.values()):
            for status in results:
                if status == "PASS":
                    passed += 1
                elif status == "FAIL":
                    failed += 1
                else:
                    expected += 1

    if expected:
        print(f"{expected} known failures listed in dv/lists/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
