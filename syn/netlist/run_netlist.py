#!/usr/bin/env python3
# Netlist simulation of a synthesized unit

import argparse
import fcntl
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "syn" / "netlist"
CELL_FOLDER = pathlib.Path("platforms/asap7/verilog/stdcell")
CELL_GROUPS = ["AO", "INVBUF", "OA", "SEQ", "SIMPLE"]
MESSAGE_LIMIT = 60

# Older Icarus releases leave the delayed clock and data of the cell flops undriven
ICARUS_MINIMUM = 13

# Icarus warns about the specify blocks of the sequential cells and ignores them
KNOWN_COMPILE_NOTES = [re.compile(r"sorry: ifnone with an edge-sensitive path is not supported")]

# Decoder vectors from the reference model
DECODER = {
    "testbench": "plm_bch_dec_netlist_tb.sv",
    "top": "plm_bch_dec_netlist_tb",
    "macros": False,
}

# Transmit framer runs, stimulus of the unit test, judged by its checker
TX_FRAMER = {
    "testbench": "plm_tx_framer_netlist_tb.sv",
    "top": "plm_tx_framer_netlist_tb",
    "macros": True,
    "runs": {
        "t3": ["+code_init=0", "+seed=1"],
        "t4": ["+code_init=1", "+seed=2"],
        "reset": ["+code_init=0", "+seed=3", "+frames=6", "+reset_at=1000", "+reset_length=7"],
    },
}

UNITS = {"plm_bch_dec": DECODER, "plm_tx_framer": TX_FRAMER}


def say(text):
    print(f"netlist: {text}", flush=True)


def stop(text):
    say(text)
    say("TEST FAILED")
    sys.exit(1)


def find_simulator():
    # Take vvp from the folder of iverilog, so that both come from one release
    compiler = shutil.which("iverilog")
    if compiler is None:
        stop("iverilog is not on the path")
    runtime = pathlib.Path(compiler).parent / "vvp"
    if not runtime.is_file():
        stop(f"no vvp next to {compiler}")
    banner = subprocess.run([compiler, "-V"], capture_output=True, text=True).stdout
    version = re.search(r"Icarus Verilog version (\d+)\.", banner)
    if not version:
        stop(f"cannot read the version of {compiler}")
    if int(version.group(1)) < ICARUS_MINIMUM:
        stop(f"{compiler} is Icarus {version.group(1)}, the cell models need "
             f"{ICARUS_MINIMUM} or later")
    say(f"simulator {compiler}, {banner.splitlines()[0]}")
    return compiler, str(runtime)


def lock_work(work):
    # Refuse a second run of the same unit, which would overwrite the first one's image
    handle = open(work / "lock", "w")
    try:
        fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except OSError:
        stop(f"another netlist run uses {work}")
    return handle


def shown(path):
    # Print repository paths from the root
    path = pathlib.Path(path).resolve()
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def find_netlist(results):
    # Take the final synthesis netlist, or the Yosys netlist of older flow versions
    for name in ("1_synth.v", "1_2_yosys.v"):
        path = results / name
        if path.is_file() and path.stat().st_size > 0:
            return path
    return None


def find_cells(flow_home):
    folder = pathlib.Path(flow_home) / CELL_FOLDER
    cells = []
    for group in CELL_GROUPS:
        found = sorted(folder.glob(f"asap7sc7p5t_{group}_RVT_*.v"))
        if len(found) != 1:
            stop(f"expected one {group} RVT cell model in {folder}, found {len(found)}")
        cells.append(found[0])
    empty = folder / "empty.v"
    if not empty.is_file():
        stop(f"cell model {empty} is missing")
    return cells + [empty]


def warn_if_stale(netlist):
    # Name the unit's sources and packages that changed after the synthesis
    built = netlist.stat().st_mtime
    sources = set(re.findall(r'src = "[^":]*?([^/":]+):', netlist.read_text(errors="replace")))
    newer = []
    for line in (ROOT / "rtl" / "plm_fec.f").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("+"):
            continue
        path = ROOT / line
        if path.name not in sources and not path.name.endswith("_pkg.sv"):
            continue
        if path.exists() and path.stat().st_mtime > built:
            newer.append(line)
    stamp = time.strftime("%Y-%m-%d %H:%M", time.localtime(built))
    say(f"netlist {shown(netlist)} from {stamp}, built from {len(sources)} source files")
    for name in newer:
        say(f"note: {name} changed after the synthesis, so the netlist may not match the tree")


def run(command, log, timeout, cwd, echo=None):
    # Run one tool with a time limit, keeping its output in a log and echoing chosen lines
    command = [str(item) for item in command]
    tool = pathlib.Path(command[0]).name
    if echo and shutil.which("stdbuf"):
        command = ["stdbuf", "-oL", *command]
    say(" ".join(command[:4]) + " ...")
    expired = threading.Event()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   cwd=cwd, text=True, errors="replace", start_new_session=True)

        # Stop the tool with its children, such as the compiler behind iverilog
        def expire():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()
        echoed = 0
        try:
            for line in process.stdout:
                handle.write(line)
                if echo and echo(line) and echoed < MESSAGE_LIMIT:
                    print("  " + line.rstrip(), flush=True)
                    echoed += 1
            code = process.wait()
        except KeyboardInterrupt:
            os.killpg(process.pid, signal.SIGKILL)
            raise
        finally:
            timer.cancel()
    if expired.is_set():
        stop(f"{tool} timed out after {timeout} s, see {log}")
    return code


def compile_netlist(compiler, config, netlist, cells, work, timeout):
    sources = [ROOT / "rtl" / "pkg" / "plm_pkg.sv", HERE / config["testbench"], netlist]
    if config["macros"]:
        models = sorted((HERE / "macros").glob("*.v"))
        if not models:
            stop(f"no macro models in {HERE / 'macros'}")
        sources += models
    sources += cells
    for path in sources:
        if not path.is_file():
            stop(f"{path} is missing")
    image = work / "sim.vvp"
    log = work / "compile.log"
    image.unlink(missing_ok=True)
    code = run([compiler, "-g2012", "-s", config["top"], "-o", image, *sources], log, timeout, work)

    # Fail on any message but the known specify notes
    unknown = []
    for line in log.read_text(errors="replace").splitlines():
        if not any(pattern.search(line) for pattern in KNOWN_COMPILE_NOTES):
            unknown.append(line)
    for line in unknown[:MESSAGE_LIMIT]:
        say(f"compile: {line}")
    if code != 0 or not image.is_file():
        stop(f"iverilog failed with code {code}, see {log}")
    if unknown:
        stop(f"iverilog printed {len(unknown)} unexpected lines, see {log}")
    return image


def progress(line):
    return line.startswith(("netlist:", "tx_framer:", "MISMATCH", "ERROR", "macro ", "FATAL"))


def simulate(runtime, image, arguments, log, timeout, cwd):
    code = run([runtime, "-n", image, *arguments], log, timeout, cwd, echo=progress)
    return code, log.read_text(errors="replace")


def test_decoder(config, runtime, image, work, timeout, options):
    vectors = pathlib.Path(options.vectors) if options.vectors else work / "vectors.txt"
    if not options.vectors:
        code = run([sys.executable, ROOT / "dv" / "unit" / "bch_dec" / "gen_vectors.py", vectors],
                   work / "vectors.log", timeout, ROOT)
        if code != 0 or "TEST PASSED" not in (work / "vectors.log").read_text(errors="replace"):
            stop(f"the vector generator failed, see {work / 'vectors.log'}")
    if not vectors.is_file():
        stop(f"vectors {vectors} are missing")

    code, text = simulate(runtime, image, [f"+vectors={vectors}", f"+seed={options.seed}"],
                          work / "sim.log", timeout, work)
    summary = re.findall(r"compared (\d+) vectors, (\d+) mismatches", text)
    total = re.search(r"loaded (\d+) vectors", text)
    if not summary or not total:
        stop(f"the simulation ended without a summary (code {code}), see {work / 'sim.log'}")
    compared, mismatches = (int(value) for value in summary[-1])
    passed = (code == 0 and mismatches == 0 and compared == int(total.group(1))
              and "TEST PASSED" in text and "TEST FAILED" not in text)
    return [("vectors", compared, int(total.group(1)), mismatches, passed)]


def test_tx_framer(config, runtime, image, work, timeout, options):
    rows = []
    checker = ROOT / "dv" / "unit" / "tx_framer" / "check_tx_framer.py"
    selected = options.runs.split(",") if options.runs else list(config["runs"])
    for name in selected:
        if name not in config["runs"]:
            stop(f"no run {name}, pick from {', '.join(config['runs'])}")
        folder = work / name
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "trace.txt").unlink(missing_ok=True)
        arguments = list(config["runs"][name])
        if options.frames:
            arguments = [item for item in arguments if not item.startswith("+frames=")]
            arguments.append(f"+frames={options.frames}")
        code, text = simulate(runtime, image, arguments, folder / "sim.log", timeout, folder)
        if code != 0 or "TEST PASSED" not in text:
            say(f"{name}: the simulation failed (code {code}), see {folder / 'sim.log'}")
            errors = re.search(r"TEST FAILED with (\d+) errors", text)
            rows.append((name, 0, 0, int(errors.group(1)) if errors else 1, False))
            continue

        check = run([sys.executable, checker, folder], folder / "check.log", timeout, ROOT)
        result = (folder / "check.log").read_text(errors="replace")
        for line in result.splitlines():
            if "mismatch" in line or "not reached" in line or "FAILED" in line:
                say(f"{name}: {line.strip()}")
        cycles = re.search(r"checking (\d+) cycles", result)
        failed = re.search(r"TEST FAILED: (\d+) mismatches", result)
        if not cycles or not (failed or "TEST PASSED" in result):
            say(f"{name}: the checker ended without a verdict (code {check}), see "
                f"{folder / 'check.log'}")
            rows.append((name, 0, 0, 1, False))
            continue
        mismatches = int(failed.group(1)) if failed else 0
        passed = check == 0 and mismatches == 0 and "TEST PASSED" in result
        frames = len(re.findall(r"(?m)^frame \d+ T[34]:", result))
        say(f"{name}: {frames} frames checked row by row")
        rows.append((name, int(cycles.group(1)), int(cycles.group(1)), mismatches, passed))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("--work", default=str(ROOT / "build" / "syn"))
    parser.add_argument("--variant", default="base")
    parser.add_argument("--timeout", type=int, default=7200, help="seconds for each tool run")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors", help="decoder vectors to use instead of new ones")
    parser.add_argument("--runs", help="transmit framer runs, comma separated")
    parser.add_argument("--frames", type=int, help="transmit framer frames of each run")
    options = parser.parse_args()

    if options.unit not in UNITS:
        stop(f"no netlist test for {options.unit}, only for {', '.join(UNITS)}")
    config = UNITS[options.unit]
    compiler, runtime = find_simulator()
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        stop("FLOW_HOME is not set, so the cell models cannot be found")

    work_home = pathlib.Path(options.work)
    results = work_home / "results" / "asap7" / options.unit / options.variant
    netlist = find_netlist(results)
    if netlist is None:
        stop(f"no synthesis netlist in {results}, run make -C syn synth UNIT={options.unit}")
    warn_if_stale(netlist)
    cells = find_cells(flow_home)

    work = work_home / "netlist" / options.unit
    work.mkdir(parents=True, exist_ok=True)
    work_lock = lock_work(work)
    start = time.time()
    image = compile_netlist(compiler, config, netlist, cells, work, options.timeout)
    if options.unit == "plm_bch_dec":
        rows = test_decoder(config, runtime, image, work, options.timeout, options)
    else:
        rows = test_tx_framer(config, runtime, image, work, options.timeout, options)

    # Summarize every run
    say(f"{options.unit} after {time.time() - start:.0f} s:")
    for name, compared, total, mismatches, passed in rows:
        unit = "vectors" if options.unit == "plm_bch_dec" else "cycles"
        verdict = "passed" if passed else "FAILED"
        say(f"  {name}: compared {compared} of {total} {unit}, {mismatches} mismatches, {verdict}")
    compared = sum(row[1] for row in rows)
    mismatches = sum(row[3] for row in rows)
    say(f"compared {compared}, mismatches {mismatches}")
    work_lock.close()
    if all(row[4] for row in rows):
        say("TEST PASSED")
        return 0
    say("TEST FAILED")
    return 1


if __name__ == "__main__":
    sys.exit(main())
