#!/usr/bin/env python3
"""Formal proof runner"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
BUILD = ROOT / os.environ.get("PLM_BUILD", "build") / "formal"
MODES = ("prove", "bmc", "cover")
SBY_DEFAULT_DEPTH = 20


class SbyError(Exception):
    pass


class Proof:
    def __init__(self, path):
        self.path = path
        self.name = path.stem
        self.mode = None
        self.depth = None
        self.engines = []
        self.size = None
        self.result = "NOT RUN"
        self.detail = ""
        self.seconds = 0.0

    @property
    def weight(self):
        # An smtbmc proof runs its base case and its induction step as two solvers
        solvers = 0
        for engine in self.engines:
            solvers += 2 if self.mode == "prove" and engine.split()[0] == "smtbmc" else 1
        return max(1, solvers)

    @property
    def depth_text(self):
        if self.mode == "prove":
            if all(engine.split()[0] == "abc" for engine in self.engines):
                return "unbounded"
            return f"induction k={self.depth}"
        return str(self.depth)


def parse(path):
    # Read mode, depth, engines and size, a line that cannot be read stops the run
    proof = Proof(path)
    section = None
    sizes = []
    generics = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        match = re.fullmatch(r"#\s*size:\s*(.+)", line)
        if match:
            sizes.append(match.group(1).strip())
            continue
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"\[(\w+)(?:\s+[^\]]*)?\]", line)
        if match:
            section = match.group(1)
            if section == "tasks":
                raise SbyError(f"line {number}: tasks are not supported, write one file a proof")
            continue
        if section is None:
            raise SbyError(f"line {number}: text before the first section")
        if section == "options":
            fields = line.split()
            if len(fields) != 2:
                raise SbyError(f"line {number}: cannot read option '{line}'")
            key, value = fields
            if key == "mode":
                proof.mode = value
            elif key == "expect" and value != "pass":
                raise SbyError(f"line {number}: expect {value} would report a failure as a pass")
            elif key == "depth":
                if not value.isdigit():
                    raise SbyError(f"line {number}: depth '{value}' is not a number")
                proof.depth = int(value)
        elif section == "engines":
            proof.engines.append(line)
        elif section == "script":
            generics += re.findall(r"-G\s*(\w+=\S+)", line)
            match = re.match(r"chparam\s+(.*)", line)
            if match:
                generics += re.findall(r"-set\s+(\w+)\s+(\S+)", match.group(1))
    if proof.mode not in MODES:
        raise SbyError(f"mode '{proof.mode}' is not one of {', '.join(MODES)}")
    if not proof.engines:
        raise SbyError("no engine")
    if proof.depth is None:
        proof.depth = SBY_DEFAULT_DEPTH
    if sizes:
        proof.size = " ".join(sizes)
    elif generics:
        proof.size = " ".join(item if isinstance(item, str) else "=".join(item)
                              for item in generics)
    else:
        raise SbyError("no size, add a '# size:' line or -G parameters")
    return proof


def count_cells(model, kind):
    text = model.read_text(errors="replace") if model.exists() else ""
    return len(re.findall(rf"^\s*cell \${kind}\b", text, re.MULTILINE))


def run_proof(proof, timeout):
    # Run one proof in its own process group, so a time-out stops every solver
    work = BUILD / proof.name
    if work.exists():
        shutil.rmtree(work)
    BUILD.mkdir(parents=True, exist_ok=True)
    log = BUILD / f"{proof.name}.log"
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", "-d", str(work), proof.path.name],
                                   cwd=FORMAL, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            proof.seconds = time.time() - start
            proof.result = "TIMEOUT"
            proof.detail = f"stopped after {timeout} s"
            return
    proof.seconds = time.time() - start
    # Pass only on PASS from sby with at least one property in the model
    status_file = work / "status"
    status = status_file.read_text().split() if status_file.exists() else []
    verdict = status[0] if status else "ERROR"
    if proof.mode == "cover":
        properties = count_cells(work / "model" / "design.il", "cover")
        kind = "cover"
    else:
        properties = count_cells(work / "model" / "design.il", "assert")
        kind = "assertion"
    if code != 0 or verdict != "PASS":
        proof.result = verdict if verdict != "PASS" else "ERROR"
        proof.detail = f"sby returned {code}, see {log.relative_to(ROOT)}"
    elif properties == 0:
        proof.result = "ERROR"
        proof.detail = f"no {kind} in the model"
    else:
        proof.result = "PASS"
        proof.detail = f"{properties} {kind}s"


def default_jobs():
    # Take the cores the test runner granted, or half of those this process may use
    if os.environ.get("PLM_JOBS", "").isdigit():
        return max(1, int(os.environ["PLM_JOBS"]))
    return max(1, len(os.sched_getaffinity(0)) // 2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="run only these proofs (file stems)")
    parser.add_argument("--jobs", type=int, default=default_jobs(), help="solver processes at once")
    parser.add_argument("--timeout", type=int, default=300, help="limit of one proof in s")
    options = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby is not on PATH")
        return 1
    paths = sorted(FORMAL.glob("*.sby"))
    if options.names:
        missing = [name for name in options.names if not (FORMAL / f"{name}.sby").exists()]
        if missing:
            print(f"formal: no such proof: {' '.join(missing)}")
            return 1
        paths = [FORMAL / f"{name}.sby" for name in options.names]
    if not paths:
        print("formal: no proof in formal/")
        return 1

    # Read every proof first
    proofs = []
    unreadable = 0
    for path in paths:
        try:
            proofs.append(parse(path))
        except SbyError as error:
            print(f"formal: {path.name}: {error}")
            unreadable += 1
    if unreadable:
        return 1

    # Run side by side within the granted solver processes
    print(f"formal: {len(proofs)} proofs, {options.jobs} solver processes, "
          f"{options.timeout} s each")
    guard = threading.Condition()
    free = [options.jobs]
    threads = []

    def execute(proof, weight):
        run_proof(proof, options.timeout)
        with guard:
            free[0] += weight
            print(f"formal: {proof.name} {proof.result} in {proof.seconds:.0f} s", flush=True)
            guard.notify_all()

    start = time.time()
    for proof in sorted(proofs, key=lambda item: -item.weight):
        weight = min(proof.weight, options.jobs)
        with guard:
            while free[0] < weight:
                guard.wait()
            free[0] -= weight
            print(f"formal: starting {proof.name}", flush=True)
        thread = threading.Thread(target=execute, args=(proof, weight))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()

    # Report one line per proof
    rows = [("proof", "size", "mode", "depth", "result", "time")]
    for proof in proofs:
        rows.append((proof.name, proof.size, proof.mode, proof.depth_text, proof.result,
                     f"{proof.seconds:.0f} s"))
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    failed = [proof for proof in proofs if proof.result != "PASS"]
    for proof in failed:
        print(f"formal: {proof.name} failed: {proof.result}, {proof.detail}")
    print(f"formal: {len(proofs) - len(failed)} of {len(proofs)} passed in "
          f"{time.time() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
