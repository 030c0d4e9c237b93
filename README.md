# Palmira-FEC

Palmira-FEC is a 200G line framer with a hard-decision staircase FEC codec for
a coherent DSP. It frames a 512-bit AXI4-Stream client into 480 by 480 staircase
blocks, encodes them with one of two run-time shortened BCH codes over GF(2^10)
(t=3 at 6.7% and t=4 at 9.1% overhead) and sends them as 512-bit line words at
450 MHz, which is 230.4 Gb/s and exactly one block per microsecond. The
receiver finds the frame, decodes a six-block window with eight component
decoders and hands the payload back to the client with a per-block bad flag.
Firmware controls the block over APB4.

```
 tx client AXIS ─► plm_tx_framer ─────► plm_stair_encoder ─────────► tx line (512b + valid)
   (tready)        intake FIFO, overhead,   column and row parity,
                   row packing, switching   gearbox
 APB4 ─► plm_regfile (shadows, counters, irq)
 rx line ─► plm_rx_framer ─► plm_syndrome_engine ─► plm_window_mem ─► plm_deframer ─► rx client AXIS
            hunt, lock, slip,    row and column          8 block slots,     count, fill,       (tuser = bad,
            code schedule        syndromes               flip queues        flags               tlast)
                                      │                       ▲
                                      ▼                       │ flips
                                 plm_syn_store ◄──► plm_sched ─► plm_bch_dec x8 ─► plm_corr_router
```

The port list, frame format, register map and every timing rule are in
[doc/interface.rst](doc/interface.rst). The review findings on the
architecture, and the test or run that covers each one, are in
[doc/design_review.rst](doc/design_review.rst). The register header for
software is [sw/include/plm_fec_regs.h](sw/include/plm_fec_regs.h).

## Features

| Feature | State |
|---|---|
| Client intake FIFO of 512 words, data-first fill, count in the next frame's overhead | built, tested at the top level |
| Alignment word and three CRC-16 frame-field copies | built, tested at the top level |
| Staircase encoder for both codes, gearbox to a continuous line | built, tested at unit and top level |
| Two-write code switch with countdown, refusal of writes while pending | built, tested at the top level (transmit side) |
| `TX_INJECT` one-shot bit flip | built, tested at the top level (transmit side) |
| Register file, interrupts, saturating counters with snapshot, soft resets | built, tested at unit and top level |
| Receive framer: search at 512 offsets, lock, loss, slip, code schedule | built, tested at unit level, lock tested at the top level |
| Syndrome engine, window memory with merged flip queues | built, tested at unit and top level |
| Eight closed-form component decoders, syndrome store, scheduler, router | built, tested at unit and top level |
| Deframer with bad-block flag and constant latency at any bit offset | built, tested at the top level |
| Receive side of a code switch, slip recovery and relock timing | built in the framer, not yet tested end to end |

## Using it

You need Verilator 5, slang, Yosys with `read_slang`, and Python 3 with NumPy
and galois (`make setup` installs the Python packages). CI runs `bash .ci/run`,
which installs what it needs and then calls the test command below.

| Command | What it does |
|---|---|
| `make ci` | The test command: lint, elab and every test, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers with reasons in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and, module by module, rejects latches, loops, undriven and multiply driven nets (loops across modules are caught by the lint) |
| `make test` | Unit and top-level tests, the mutant runs included |
| `make test-long` | 420-block residual-error runs in both codes, outside CI |
| `make synth` | OpenROAD flow synthesis and timing of each unit at full size, outside CI (`UNIT=<name>` for one) |
| `make model` | Murphi model of the decode pipeline, outside CI (needs the `rumur` package) |

A single test runs with `python3 dv/run_tests.py <name>`. Its logs and trace
stay in `build/test/<name>/`. Simulations start from random register values,
with a seed taken from the test's name.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, with the shipped file list `rtl/plm_fec.f` |
| `dv/model/` | Python reference model and the transmit and receive trace checkers |
| `dv/tb/` | Top-level testbench with its bus-functional models and line channel |
| `dv/unit/` | Testbenches of single units |
| `dv/lists/` | Test lists read by `dv/run_tests.py` |
| `dv/mutants/` | Planted-fault table and runner |
| `doc/` | Specification and review record |
| `model/` | Murphi model of the syndrome store protocol |
| `sw/include/` | C register header |
| `syn/` | Elaboration script, one flow config and SDC for unit-by-unit synthesis |

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Line to client latency, continuous line | constant, at most 3,375 cycles | 3,179 cycles for every word, across `RX_PASSES` changes and bit offsets | `rx_core_passes_t3`, `rx_core_passes_t4`, `rx_passes_change` |
| Residual errors, t=3 at 2.0e-3, five passes | none over 400 blocks | none over 420 blocks (393 with errors) | `make test-long` (`rx_long_t3`) |
| Residual errors, t=4 at 3.0e-3, five passes | none over 400 blocks | none over 420 blocks (393 with errors) | `make test-long` (`rx_long_t4`) |
| Longest pass, t=3 / t=4 at the target rates | within a 449-cycle period | 404 / 426 cycles | `make test-long` |
| Freeze cycles in one pass, t=3 / t=4 | counted against the deadline | at most 23 / 44 | `make test-long` |
| Skipped decoder groups | none | 0 | `make test-long`, `rx_decode_t4` |
| Client words a frame, saturating client | 421 (t=3), 412 (t=4) | 421, 412 | `tx_t3_saturate`, `tx_t4_saturate` |
| Steady 200 Gb/s client held off | never | never | `tx_steady_200g` |
| Relock after a slip | within 4 block periods | not measured | none yet |
| Setup slack at the slow corner after synthesis, per unit, 450 MHz | no negative slack | +328 ps (plm_tx_framer) to +1,260 ps (plm_syndrome_engine), no wires | `make synth`, table in `syn/README.rst` |
| Planted faults caught | 30, at most two waived | 28 of 30 killed, m011 and m030 waived | `make test` (`mutants`) |

## Known issues

| Item | Reason |
|---|---|
| Receive side of a code switch, slips and loss of lock are not tested at the top level | The receive checker does not model slips, and the switch tests cover the transmit side only |
| Relock time after a slip is not measured | Needs the slip tests above |
| Only six units are synthesized, after synthesis only, without wires or layout | The window memory, decode loop, deframer and the whole top are not yet run; `plm_bch_dec` and `plm_rx_framer` need a raised memory limit (`syn/README.rst`) |
| Coverage and formal targets are not in CI | They follow once the switch and slip features are tested end to end |
| Mutant m011 is waived | It removes a check that the syndrome check stage repeats. The equivalence is argued in `dv/mutants/waivers.txt`, not proved with eqy |
| Mutant m030 is waived and survives | No test yet delivers a block whose decoded overhead copies pass their CRC but disagree, or carry a count above the slot count |
| No directed test of a block without a trustworthy count, or of a block whose own copies name another code | Both rules are built in the deframer and in the reference model, but no test line produces such a block |
| Relock at a new word phase after loss of lock is not tested | Marked blocks are delivered without memory reads, so no bank collision is expected, but nothing exercises it |
| Freeze margin at t=4 and 3.0e-3 is 23 cycles in the worst pass seen | Denser bursts than the random channel could skip decoder groups, which are then counted |
| With long gaps on the receive line, a pass could change row 0 of the next block before its word count is read | No assertion covers it and no test provokes it |
| Soft resets drive asynchronous reset nets from register bits | Simulation from random register values sees no falling edge on such a net, so the testbench lowers the power-on reset twice and the store RAM enables are gated with `rst_ni` |
| Corrected-bit counters are checked only against totals from the channel | Each write is not compared, because a miscorrection that is undone counts in both counters |
| The Murphi model allows one corrected position per codeword and two banks | Larger models did not finish within five minutes |
| The decoder's unit test takes more than a minute on first run | Vector generation with galois and the Verilator build dominate |
