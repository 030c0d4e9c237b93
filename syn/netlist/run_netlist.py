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

# Strict macro models, shared with the RTL tests, and their count
MACRO_FOLDER = ROOT / "rtl" / "common" / "sim"
MACRO_MODELS = 10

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

# Outputs checked after reset, by unit
# Every output of the netlist must be named here. A control output must be known in every cycle
# after reset, a qualified output whenever its one-bit qualifier is set, and a data output is not
# checked.
RESET_OUTPUTS = {
    "plm_bch_dec": {
        "control": ["valid_o"],
        "qualified": {"code_o": "valid_o", "tag_o": "valid_o", "result_o": "valid_o"},
        "data": [],
    },
    "plm_tx_framer": {
        "control": ["client_tready_o", "stat_o"],
        "qualified": {},
        "data": ["row_o"],
    },
    "plm_regfile": {
        "control": ["apb_pready_o", "apb_pslverr_o", "irq_o", "tx_reset_o", "rx_reset_o",
                    "tx_req_o", "tx_code_next_o", "rx_passes_o"],
        "qualified": {"apb_prdata_o": "apb_pready_o"},
        "data": [],
    },
    "plm_rx_ctrl": {
        "control": ["head_o", "blocks_o", "forming_pair_o", "pairs_o", "stat_o"],
        "qualified": {},
        "data": [],
    },
    "plm_sched": {
        "control": ["issue_o", "loop_empty_o", "summary_clear_o", "skipped_inc_o", "late_pass_o",
                    "pass_busy_o"],
        "qualified": {"issue_slot_o": "issue_o", "issue_group_o": "issue_o"},
        "data": [],
    },
    "plm_syn_bank": {
        "control": ["upd_room_o", "upd_level_o", "summary_nonzero_o", "slot_idle_o", "idle_o"],
        "qualified": {},
        "data": ["issue_data_o", "issue_merged_o"],
    },
    "plm_wm_bank": {
        "control": ["room_o", "pending_o", "corr_ones_o", "corr_zeros_o"],
        "qualified": {},
        "data": ["read_data_o"],
        # Random flips land on words that were never written, whose counts are unknown
        "random": False,
    },
    "plm_deframer": {
        "control": ["read_valid_o", "client_tvalid_o", "bad_block_o"],
        "qualified": {"client_tuser_o": "client_tvalid_o", "client_tlast_o": "client_tvalid_o"},
        "data": ["read_slot_o", "read_halfrow_o", "client_tdata_o"],
    },
}

# Cycles of the reset check
RESET_CYCLES = 8
IDLE_CYCLES = 200
RANDOM_CYCLES = 2000

# Register file unit test, ported to Icarus when the netlist test starts
REGFILE = {
    "testbench": "tb_plm_regfile.sv",
    "top": "tb_plm_regfile",
    "macros": False,
}

# Window memory bank, arrivals, deliveries and flips against a reference of its contents
WM_BANK = {
    "testbench": "plm_wm_bank_netlist_tb.sv",
    "top": "plm_wm_bank_netlist_tb",
    "macros": True,
    "arguments": ["+rounds=24"],
}

# Pass scheduler, block periods against a router model, judged by the timing rules
SCHED = {
    "testbench": "plm_sched_netlist_tb.sv",
    "top": "plm_sched_netlist_tb",
    "macros": False,
    "arguments": ["+periods=60"],
}

# Receive control, framer traffic with slips, losses and resets, judged by the slot rules
RX_CTRL = {
    "testbench": "plm_rx_ctrl_netlist_tb.sv",
    "top": "plm_rx_ctrl_netlist_tb",
    "macros": False,
    "arguments": ["+full_cycles=6000", "+short_cycles=16000"],
}

# Deframer, block periods of the receive core with slips and a loss, against the model's deliveries
DEFRAMER = {
    "testbench": "plm_deframer_netlist_tb.sv",
    "top": "plm_deframer_netlist_tb",
    "macros": False,
    "arguments": ["+gap_percent=3"],
}

# Syndrome store bank, reads, arrivals, updates, write-backs and summaries against its contents
SYN_BANK = {
    "testbench": "plm_syn_bank_netlist_tb.sv",
    "top": "plm_syn_bank_netlist_tb",
    "macros": True,
    "arguments": ["+windows=16"],
}

UNITS = {
    "plm_bch_dec": DECODER,
    "plm_tx_framer": TX_FRAMER,
    "plm_regfile": REGFILE,
    "plm_wm_bank": WM_BANK,
    "plm_sched": SCHED,
    "plm_rx_ctrl": RX_CTRL,
    "plm_deframer": DEFRAMER,
    "plm_syn_bank": SYN_BANK,
}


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


def compile_netlist(compiler, config, netlist, cells, work, timeout, package=True):
    sources = [ROOT / "rtl" / "pkg" / "plm_pkg.sv"] if package else []
    sources += [HERE / config["testbench"], netlist]
    if config["macros"]:
        models = sorted(MACRO_FOLDER.glob("*.v"))
        if len(models) != MACRO_MODELS:
            stop(f"expected {MACRO_MODELS} macro models in {MACRO_FOLDER}, found {len(models)}")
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
    return line.startswith((
        "netlist:", "tx_framer:", "regfile:", "MISMATCH", "ERROR", "macro ", "FATAL"))


def simulate(runtime, image, arguments, log, timeout, cwd, echo=progress):
    code = run([runtime, "-n", image, *arguments], log, timeout, cwd, echo=echo)
    return code, log.read_text(errors="replace")


def test_models(compiler, runtime, work, timeout):
    # Show that the strict macro models leave undefined reads unknown before trusting them
    folder = work / "models"
    folder.mkdir(parents=True, exist_ok=True)
    models = sorted(MACRO_FOLDER.glob("*.v"))
    if len(models) != MACRO_MODELS:
        stop(f"expected {MACRO_MODELS} macro models in {MACRO_FOLDER}, found {len(models)}")
    image = folder / "sim.vvp"
    image.unlink(missing_ok=True)
    code = run([compiler, "-g2012", "-s", "plm_macro_models_tb", "-o", image,
                HERE / "plm_macro_models_tb.sv", *models], folder / "compile.log", timeout, folder)
    if code != 0 or not image.is_file() or (folder / "compile.log").read_text().strip():
        stop(f"the macro model check did not compile, see {folder / 'compile.log'}")
    # Leave out the collision counts that the check provokes on purpose
    code, text = simulate(runtime, image, [], folder / "sim.log", timeout, folder,
                          echo=lambda line: progress(line) and not line.startswith("macro "))
    summary = re.search(r"macro models, (\d+) checks, (\d+) errors", text)
    if not summary:
        stop(f"the macro model check ended without a summary (code {code}), see "
             f"{folder / 'sim.log'}")
    passed = code == 0 and int(summary.group(2)) == 0 and "TEST PASSED" in text
    return [("models", int(summary.group(1)), int(summary.group(1)), int(summary.group(2)), passed)]


def read_ports(netlist, unit):
    # Read the port declarations of the unit's module in the netlist
    declaration = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
    ports = []
    inside = False
    with open(netlist, errors="replace") as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"\s*module\s+{re.escape(unit)}\s*\(", line) is not None
                continue
            if line.strip().startswith("endmodule"):
                break
            found = declaration.match(line)
            if found:
                direction, high, low, name = found.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports.append((direction, name, width))
    if not ports:
        stop(f"no port declarations of module {unit} in {netlist}")
    return ports


def base_name(port):
    # Name an unpacked array element (escaped, such as \upd_i[0]) by its array
    return re.sub(r"\[\d+\]$", "", port.lstrip("\\"))


def write_reset_bench(unit, ports, path):
    # Generate a testbench that starts the netlist from X, resets it and checks its outputs
    classes = RESET_OUTPUTS[unit]
    control = set(classes["control"])
    qualified = classes["qualified"]
    data = set(classes["data"])
    inputs = [port for port in ports if port[0] == "input"]
    outputs = [port for port in ports if port[0] == "output"]
    names = {port[1] for port in ports}
    for required in ("clk_i", "rst_ni"):
        if required not in names:
            stop(f"{unit} has no {required} port in the netlist")
    unknown = sorted({base_name(name) for _, name, _ in outputs} - control - data - set(qualified))
    if unknown:
        stop(f"outputs of {unit} not classed as control, qualified or data: {', '.join(unknown)}")
    missing = sorted((control | data | set(qualified)) - {base_name(name) for _, name, _ in outputs})
    if missing:
        stop(f"outputs of {unit} named for the reset check but not in the netlist: "
             f"{', '.join(missing)}")

    lines = ["// Reset check netlist testbench, written by syn/netlist/run_netlist.py", "",
             "`timescale 1ns / 1ps", "", "module plm_reset_netlist_tb;", "",
             "  reg clk_i;", "  reg rst_ni;", "  integer seed;", "  integer cycle;",
             "  integer errors;", "  integer checks;", "  reg [8*16-1:0] phase;", ""]
    signal = {}
    for index, (direction, name, width) in enumerate(ports):
        if name in ("clk_i", "rst_ni"):
            signal[name] = name
            continue
        signal[name] = f"{'in' if direction == 'input' else 'out'}_{index}"
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {signal[name]};  // {name}")
    lines += ["", f"  {unit} dut ("]
    connections = [f"      .{name}{' ' if name.startswith(chr(92)) else ''}({signal[name]})"
                   for _, name, _ in ports]
    lines += [",\n".join(connections), "  );", ""]

    # Drive every input but the clock and reset
    lines += ["  task drive_inputs(input integer random);", "    begin"]
    for direction, name, width in inputs:
        if name in ("clk_i", "rst_ni"):
            continue
        for low in range(0, width, 32):
            high = min(width, low + 32) - 1
            lines.append(f"      {signal[name]}[{high}:{low}] = random ? $random(seed) : 0;")
    lines += ["    end", "  endtask", ""]

    # Check every control output, and each qualified output under its qualifier
    lines += ["  task check_outputs;", "    begin", "      checks = checks + 1;"]
    by_base = {}
    for _, name, _ in outputs:
        by_base.setdefault(base_name(name), []).append(name)
    for _, name, _ in outputs:
        base = base_name(name)
        shown_name = name.lstrip("\\")
        condition = None
        if base in control:
            condition = f"^{signal[name]} === 1'bx"
        elif base in qualified:
            qualifier = by_base[qualified[base]]
            if len(qualifier) != 1:
                stop(f"qualifier {qualified[base]} of {unit} is not one port")
            condition = f"{signal[qualifier[0]]} !== 1'b0 && ^{signal[name]} === 1'bx"
        if condition:
            lines += [f"      if ({condition}) begin", "        errors = errors + 1;",
                      "        if (errors <= 40)",
                      f'          $display("MISMATCH %0s cycle %0d {shown_name}: unknown value %b",'
                      f" phase, cycle, {signal[name]});", "      end"]
    lines += ["    end", "  endtask", ""]

    random_cycles = RANDOM_CYCLES if classes.get("random", True) else 0
    lines += [
        "  initial clk_i = 1'b0;", "  always #5 clk_i = ~clk_i;", "",
        "  initial begin",
        "    if (!$value$plusargs(\"seed=%d\", seed)) seed = 1;",
        "    errors = 0;", "    checks = 0;", "    cycle = 0;",
        "    rst_ni = 1'b0;", "    drive_inputs(0);",
        f'    $display("netlist: {unit} from X, reset for {RESET_CYCLES} cycles");',
        f"    repeat ({RESET_CYCLES}) @(negedge clk_i);",
        "    rst_ni = 1'b1;",
        '    phase = "idle";',
        f"    for (cycle = 0; cycle < {IDLE_CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge clk_i);", "      check_outputs;", "    end",
        f'    $display("netlist: {IDLE_CYCLES} idle cycles after reset, %0d errors", errors);',
        '    phase = "random";',
        f"    for (cycle = 0; cycle < {random_cycles}; cycle = cycle + 1) begin",
        "      drive_inputs(1);", "      @(negedge clk_i);", "      check_outputs;", "    end",
        f'    $display("netlist: {random_cycles} cycles of random inputs, %0d errors", errors);',
        '    $display("netlist: compared %0d cycles, %0d mismatches", checks, errors);',
        '    if (errors == 0) $display("TEST PASSED");',
        '    else $display("TEST FAILED with %0d errors", errors);',
        "    $finish;", "  end", "", "endmodule", ""]
    path.write_text("\n".join(lines))


def test_reset(unit, compiler, runtime, netlist, cells, work, timeout, options):
    # Start from X, reset, and check the control outputs in idle and random cycles
    folder = work / "reset"
    folder.mkdir(parents=True, exist_ok=True)
    bench = folder / "plm_reset_netlist_tb.v"
    write_reset_bench(unit, read_ports(netlist, unit), bench)
    expected = IDLE_CYCLES + (RANDOM_CYCLES if RESET_OUTPUTS[unit].get("random", True) else 0)
    if expected == IDLE_CYCLES:
        say(f"reset: no random cycles for {unit}, see RESET_OUTPUTS")
    config = {"testbench": bench, "top": "plm_reset_netlist_tb", "macros": True}
    image = compile_netlist(compiler, config, netlist, cells, folder, timeout, package=False)
    code, text = simulate(runtime, image, [f"+seed={options.seed}"], folder / "sim.log", timeout,
                          folder)
    summary = re.findall(r"compared (\d+) cycles, (\d+) mismatches", text)
    if not summary:
        say(f"reset: the simulation ended without a summary (code {code}), see "
            f"{folder / 'sim.log'}")
        return [("reset", 0, 0, 1, False)]
    compared, mismatches = (int(value) for value in summary[-1])
    passed = code == 0 and mismatches == 0 and "TEST PASSED" in text and compared == expected
    return [("reset", compared, expected, mismatches, passed)]


def substitute(text, pattern, replacement, count, what):
    # Apply one edit of the port and fail when the unit testbench no longer matches it
    result, found = re.subn(pattern, replacement, text, flags=re.S)
    if found != count:
        stop(f"porting the register file testbench: {what} matched {found} times, not {count}")
    return result


def port_regfile_bench(path, saturation):
    # Rewrite the register file unit testbench for Icarus, which has no unpacked structs
    text = (ROOT / "dv" / "unit" / "regfile" / "tb_plm_regfile.sv").read_text()
    text = substitute(text, r"  typedef struct \{\n.*?\n  \} register_t;\n\n"
                      r"  register_t registers\[RegisterCount\];\n",
                      "  string register_name[RegisterCount];\n"
                      "  logic [11:0] register_address[RegisterCount];\n"
                      "  access_e register_access[RegisterCount];\n"
                      "  logic [31:0] register_reset_value[RegisterCount];\n", 1, "register table")
    text = substitute(text, r"registers\[(\d+)\]\s*= '\{(\"\w+\"), ([^,]+), (\w+), ([^}]+)\};",
                      r"register_name[\1] = \2; register_address[\1] = \3; "
                      r"register_access[\1] = \4; register_reset_value[\1] = \5;", 18,
                      "register rows")
    text = substitute(text, r"registers\[index\]\.(name|address|access|reset_value)",
                      r"register_\1[index]", 13, "register fields")
    text = substitute(text, r"foreach \(registers\[index\]\)", "foreach (register_address[index])",
                      4, "register loops")

    # Seed $urandom from a variable, because Icarus refuses a constant seed
    text = substitute(text, r"void'\(\$urandom\(32'd7\)\);",
                      "random_state = 7;\n    void'($urandom(random_state));", 1, "seed")
    text = substitute(text, r"(module tb_plm_regfile;\n  import plm_pkg::\*;\n)",
                      r"\1  integer random_state;\n", 1, "module header")
    if not saturation:
        text = substitute(text, r"\n    test_saturation\(\);\n", "\n", 1, "saturation call")
    path.write_text("// Register file unit testbench, ported to Icarus by syn/netlist/run_netlist.py\n"
                    + text)


def test_regfile(compiler, runtime, netlist, cells, work, timeout, options):
    # Run the unit test of the register file on the netlist
    folder = work / "regfile"
    folder.mkdir(parents=True, exist_ok=True)
    bench = folder / "tb_plm_regfile.sv"
    port_regfile_bench(bench, options.saturation)
    if not options.saturation:
        say("regfile: the saturation test is left out, it takes 16,843,010 cycles (--saturation)")
    config = dict(REGFILE, testbench=bench)
    image = compile_netlist(compiler, config, netlist, cells, folder, timeout)
    code, text = simulate(runtime, image, [], folder / "sim.log", timeout, folder)
    summary = re.search(r"regfile: (\d+) checks, (\d+) errors", text)
    if not summary:
        say(f"regfile: the simulation ended without a summary (code {code}), see "
            f"{folder / 'sim.log'}")
        return [("regfile", 0, 0, 1, False)]
    checks, errors = (int(value) for value in summary.groups())
    passed = code == 0 and errors == 0 and checks > 0 and "TEST PASSED" in text
    return [("regfile", checks, checks, errors, passed)]


def test_wm_bank(config, runtime, image, work, timeout, options):
    # Run the bank against the testbench's reference of its contents and counts
    arguments = [*config["arguments"], f"+seed={options.seed}"]
    code, text = simulate(runtime, image, arguments, work / "sim.log", timeout, work)
    summary = re.search(r"compared (\d+) reads, (\d+) flips, (\d+) mismatches", text)
    if not summary:
        say(f"wm_bank: the simulation ended without a summary (code {code}), see "
            f"{work / 'sim.log'}")
        return [("reads", 0, 0, 1, False)]
    reads, flips, mismatches = (int(value) for value in summary.groups())
    passed = code == 0 and mismatches == 0 and reads > 0 and flips > 0 and "TEST PASSED" in text
    return [("reads", reads, reads, mismatches, passed)]


def test_cycles(config, runtime, image, work, timeout, options):
    # Run a unit against the testbench's reference, checked in every cycle
    arguments = [*config["arguments"], f"+seed={options.seed}"]
    code, text = simulate(runtime, image, arguments, work / "sim.log", timeout, work)
    summary = re.search(r"compared (\d+) cycles, (\d+) mismatches", text)
    if not summary:
        say(f"the simulation ended without a summary (code {code}), see {work / 'sim.log'}")
        return [("cycles", 0, 0, 1, False)]
    cycles, mismatches = (int(value) for value in summary.groups())
    passed = (code == 0 and mismatches == 0 and cycles > 0 and "TEST PASSED" in text
              and "TEST FAILED" not in text)
    return [("cycles", cycles, cycles, mismatches, passed)]


def test_deframer(config, runtime, image, work, timeout, options):
    # Build the blocks and the model's deliveries, then run the netlist through the same periods
    code = run([sys.executable, HERE / "deframer_vectors.py", work, f"--seed={options.seed}"],
               work / "vectors.log", timeout, ROOT)
    if code != 0 or "TEST PASSED" not in (work / "vectors.log").read_text(errors="replace"):
        stop(f"the deframer vectors failed, see {work / 'vectors.log'}")
    arguments = [*config["arguments"], f"+seed={options.seed}"]
    code, text = simulate(runtime, image, arguments, work / "sim.log", timeout, work)
    summary = re.search(r"compared (\d+) words, (\d+) bad blocks, (\d+) mismatches", text)
    total = re.search(r"(\d+) client words", text)
    if not summary or not total:
        say(f"the simulation ended without a summary (code {code}), see {work / 'sim.log'}")
        return [("words", 0, 0, 1, False)]
    words, _, mismatches = (int(value) for value in summary.groups())
    passed = (code == 0 and mismatches == 0 and words == int(total.group(1)) and words > 0
              and "TEST PASSED" in text and "TEST FAILED" not in text)
    return [("words", words, int(total.group(1)), mismatches, passed)]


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
    parser.add_argument("--checks", default="reset,main", help="checks to run, comma separated")
    parser.add_argument("--saturation", action="store_true",
                        help="run the register file's counter saturation test as well")
    options = parser.parse_args()

    if options.unit not in RESET_OUTPUTS:
        stop(f"no netlist test for {options.unit}, only for {', '.join(RESET_OUTPUTS)}")
    checks = options.checks.split(",")
    for name in checks:
        if name not in ("reset", "main"):
            stop(f"no check {name}, pick from reset and main")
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
    rows = test_models(compiler, runtime, work, options.timeout)
    if "reset" in checks:
        rows += test_reset(options.unit, compiler, runtime, netlist, cells, work, options.timeout,
                           options)
    if "main" in checks and options.unit not in UNITS:
        say(f"{options.unit} has no main test against the model yet, so the netlist test fails")
        rows.append(("main", 0, 0, 1, False))
    elif "main" in checks:
        config = UNITS[options.unit]
        if options.unit == "plm_regfile":
            rows += test_regfile(compiler, runtime, netlist, cells, work, options.timeout, options)
        elif options.unit == "plm_bch_dec":
            image = compile_netlist(compiler, config, netlist, cells, work, options.timeout)
            rows += test_decoder(config, runtime, image, work, options.timeout, options)
        elif options.unit == "plm_wm_bank":
            image = compile_netlist(compiler, config, netlist, cells, work, options.timeout)
            rows += test_wm_bank(config, runtime, image, work, options.timeout, options)
        elif options.unit == "plm_deframer":
            image = compile_netlist(compiler, config, netlist, cells, work, options.timeout)
            rows += test_deframer(config, runtime, image, work, options.timeout, options)
        elif options.unit in ("plm_sched", "plm_rx_ctrl", "plm_syn_bank"):
            image = compile_netlist(compiler, config, netlist, cells, work, options.timeout)
            rows += test_cycles(config, runtime, image, work, options.timeout, options)
        else:
            image = compile_netlist(compiler, config, netlist, cells, work, options.timeout)
            rows += test_tx_framer(config, runtime, image, work, options.timeout, options)

    # Summarize every run
    say(f"{options.unit} after {time.time() - start:.0f} s:")
    for name, compared, total, mismatches, passed in rows:
        unit = {"vectors": "vectors", "models": "checks", "regfile": "checks",
                "reads": "reads", "words": "client words"}.get(name, "cycles")
        verdict = "passed" if passed else "FAILED"
        if name == "main":
            say(f"  main: no main test for {options.unit}, {verdict}")
            continue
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
