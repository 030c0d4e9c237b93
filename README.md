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
| Two-write code switch with countdown, refusal of writes while pending | built, tested at the top level, both directions |
| Receive side of a code switch: schedule, announcement, override, mixed pair | built, tested at the top level under random errors, with forged and destroyed header copies and through the frame-count wrap |
| Receive framer: search at 512 offsets, lock, loss, slip, relock | built, tested at the top level with a channel that drops, inserts and flips bits |
| Window flush at a slip or loss, delivery of the block in progress at a loss | built, tested at the top level |
| Syndrome engine, window memory with merged flip queues | built, tested at unit and top level |
| Eight closed-form component decoders, syndrome store, scheduler, router | built, tested at unit and top level |
| Deframer with bad-block flag, untrusted count and own-code check | built, tested at the top level, also with lines built to trip each rule |
| Constant latency in valid line words on a line with any gaps | built, tested at the top level |
| `TX_INJECT` one-shot bit flip | built, tested end to end through the far-end receiver and its counters |
| Register file, interrupts, saturating counters with snapshot, soft resets | built, tested at unit and top level (saturation at unit level only) |

## Using it

You need Verilator 5, slang, Yosys with `read_slang`, and Python 3 with NumPy
and galois (`make setup` installs the Python packages). CI runs `bash .ci/run`,
which installs what it needs (also ccache, which only saves time) and then
calls the test command below.

| Command | What it does |
|---|---|
| `make ci` | The test command: lint, elab and every test, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers with reasons in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design flat and rejects latches, combinational loops, used nets without a driver and multiply driven nets; `syn/check_undriven.py` finds variables that no process drives |
| `make test` | Unit and top-level tests, the mutant runs included |
| `make test-long` | 420-block residual-error runs in both codes with the stored-syndrome check, outside CI |
| `make synth` | OpenROAD flow synthesis and timing of each unit at full size, outside CI (`UNIT=<name>` for one) |
| `make -C syn netlist UNIT=<name>` | Icarus simulation of a unit's synthesis netlist against the reference model (`plm_bch_dec`, `plm_tx_framer`), outside CI |
| `make model` | Murphi models of the syndrome store protocol and of the code switch announcement, outside CI (needs the `rumur` package) |

A single test runs with `python3 dv/run_tests.py <name>`. Its logs and trace
stay in `build/test/<name>/`, and `PLM_BUILD=<folder>` moves them. The runner
builds each testbench once, runs the longest work first and uses the cores
that the process may run on. Simulations start from random register values,
with a seed taken from the test's name. A failing test listed with its reason
in `dv/lists/known_failures.txt` is reported but does not fail the run.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, with the shipped file list `rtl/plm_fec.f`; RAM and reset-gate wrappers in `rtl/common/` |
| `dv/model/` | Python reference model and the transmit, receive and control trace checkers |
| `dv/tb/` | Top-level testbench with its bus-functional models, line channel and stored-syndrome checker |
| `dv/unit/` | Testbenches of single units |
| `dv/lists/` | Test lists read by `dv/run_tests.py`, and the known failures |
| `dv/mutants/` | Planted-fault table and runner |
| `doc/` | Specification and review record |
| `model/` | Murphi models of the syndrome store protocol and of the code switch |
| `sw/include/` | C register header |
| `syn/` | Elaboration script, one flow config and SDC for unit-by-unit synthesis |

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Line to client latency, continuous line | constant, at most 3,375 cycles | 3,179 cycles for every word of every unmarked block, across switches, slips, relock, `RX_PASSES` changes and bit offsets | `top_rx`, `top_link` and `top_ctrl` lists |
| Latency on a line with gaps | constant in valid words plus cycles | 3,164 valid words plus 15 cycles for every timed word | `rx_gaps_boundary`, `rx_gaps_count`, `rx_gaps_pass`, `rx_t4_offset` |
| Relock after a slip | within 4 block periods | at most 897 valid words (1.99 periods) over 12 slips, at random bit positions and at word offsets 0 and 511 | `rx_slip_drop_t3`, `rx_slip_insert_t4`, `rx_slip_word_edge`, `rx_slip_random`, `rx_slip_pending` |
| Residual errors, t=3 at 2.0e-3, five passes | none over 400 blocks | none over 420 blocks | `make test-long` (`rx_long_t3`) |
| Residual errors, t=4 at 3.0e-3, five passes | none over 400 blocks | none over 420 blocks | `make test-long` (`rx_long_t4`) |
| Pass length, t=3 at 2.0e-3 (median / 99% / max) | issue within cycle 406 | 390 / 398 / 404 cycles, last issue at most cycle 378 | `make test-long`, `dv/unit/rx_decode/margin_report.py` |
| Pass length, t=4 at 3.0e-3 (median / 99% / max) | issue within cycle 406 | 411 / 423 / 426 cycles, last issue at most cycle 393 | `make test-long`, `dv/unit/rx_decode/margin_report.py` |
| Freeze cycles in one pass, t=3 / t=4 (median / max) | counted against the deadline | 9 / 23 and 30 / 44 | `make test-long` |
| Skipped decoder groups | none | 0 in random errors at the target rates and in four dense cases with up to 30 crossing updates of one group in one store bank; 2 after five inverted rows (known issue) | `rx_decode_t4`, `rx_decode_dense_skip`, `rx_decode_dense_eight`, `rx_decode_dense_two_banks`, `rx_decode_dense_split`, `rx_decode_inverted_rows` |
| Client words a frame, saturating client | 421 (t=3), 412 (t=4) | 421, 412 | `tx_t3_saturate`, `tx_t4_saturate` |
| Steady 200 Gb/s client held off | never | never | `tx_steady_200g` |
| Setup slack at the slow corner after synthesis, per unit, 450 MHz | no negative slack | +147 ps (`plm_wm_bank`) to +1,260 ps (`plm_syndrome_engine`) over eleven units; `plm_syn_bank` fails by 219.7 ps on its input to output ready path; window memory +225.4 ps, store -429.9 ps on its departing-pair summary with the unbuffered reset left out; no wires; router, decode loop, receive core and top not measured | `make synth`, table in `syn/README.rst` |
| Planted faults caught | 30, at most two waived | 29 of 30 killed; m011 survives and is waived | `make test` (`mutants`) |
| `.ci/run` time, clean clone | about 10 minutes on this machine, 45 minutes on two cores | 41 minutes on 8 cores with an empty compiler cache (`mutants` 23 minutes, `elab` 23 minutes, `tb_top` build 11 minutes), 125 passed, 0 failed, 6 known failures; 185 CPU-minutes of builds, tests and checks, so at least 93 minutes on two cores (estimated, not run) | `bash .ci/run`, CPU totals from `dv/run_tests.py` |

## Known issues

| Item | Reason |
|---|---|
| Tests listed in `dv/lists/known_failures.txt` fail | Groups with more than 8 half-rows of flips skip decoder groups (`rx_decode_inverted_rows`, `ctrl_rx_count_t4`), and dense groups issued last end a pass after the boundary (`rx_decode_deadline_eight`, `_two_banks`, `_issue`, `_t3`) |
| Decoder groups are skipped when a group flips more than 8 half-rows | The window memory takes 8 flips a cycle, so a group whose corrections reach more than 8 half-rows freezes the loop for the extra steps. After five inverted rows in T4 this skips 2 groups. Widening to 16 flip lanes needs flip queues of 32 entries, which would add about 131,000 flops and, by the figures of `plm_wm_flip_queue`, about 7.4 million cells to the window memory |
| A pass can end after the block boundary when its last groups are dense | The issue deadline budgets 8 queued updates a store bank, and neither it nor the final drain counts the hand-over steps of groups still in the decoders. Split dense groups issued last (up to 30 updates of one bank a group) leave a bank with up to 30 queued updates and end the pass after the boundary even when the last issue comes at cycle 380: `rx_decode_deadline_eight`, `_two_banks`, `_issue` and `_t3` fail on `PassEmptyAtBoundary`, `rx_decode_deadline_four` ends one cycle before the store is copied. No group is skipped and the next pass takes the queued updates into its reads, so the unit tests find no other difference, but a late pass is not counted in `RX_CNT_SKIPPED`. The top-level stored-syndrome checker restarts its pass count at the boundary and would merge a late pass into the next |
| The store queues cost about 43,000 more flops than before | The 32-entry merging pool a bank and the 8-slot router register are sized for 30 crossing updates of one group in one bank |
| The router, decode loop, receive core and whole top have no synthesis figure | The router passes the memory check, but ABC was still mapping its 936,725 generic gates when the run was stopped after 90 minutes (the second attempt, after the memory check failed the first). Most of them are the crossbar from 32 candidates into the 256 slots of the router register. Merging the candidates of one bank and slot before the crossbar (they share one position) should cut it about threefold. The decode loop, receive core and top contain the router |
| The decode loop's shared enable is estimated to miss 450 MHz by about 300 ps | Timed once on the store netlist joined with the loop's glue and flop stubs for the router and decoders, outside `make synth`: the bank ready reaches the router at 1,192 ps and the enable needs 1,155 ps back to the bank head registers, 177 ps over the cycle before the router's own logic. Registering the issue into the store (one more cycle of read latency and a new deadline budget) or moving the bank head a cycle after an issue would cut the loop. Neither was made, because both change loop timing and need the decode tests again. `plm_syn_bank` on its own fails by 219.7 ps on `push_i` to `push_ready_o` after one attempt (sorted-ones compare, from -256.0 ps) |
| The syndrome store's departing-pair summary misses 450 MHz by 429.9 ps | Timed outside `make synth` on the store netlist with the unbuffered reset left out: from `forming_pair_i` through the departing slot's sum, the slot select in each bank and the 15-bit count into `count_q`, 17 levels. Capturing each bank's masked row vector at the boundary and counting in the existing second stage would keep the summary's timing at the boundary plus 3. Not attempted |
| The netlist test does not show that the RAM macros must hold their output between reads | The transmit framer's netlist also passed a short run with macro models that drive X while not reading, and no run reads and writes one macro address at the same edge, so the read-old-word rule is not exercised. Only `plm_bch_dec` and `plm_tx_framer` have a netlist test |
| The elab checks are shown at full size only for a loop | A loop planted across two deframer modules made `make elab` fail. Planted latch, undriven and multiply driven cases were shown to fail only on a small design, because the full-size runs ran out of memory on the loaded machine |
| `make elab` takes 21 minutes and 11.7 GB | Measured alone on the final tree (1,317 CPU-seconds). Most of it is the reader and the process passes over the flat design, which grew with the decoder table trees and the wider store queues |
| The transmit frame count never reaches its wrap in a test | The count starts at 0 after every reset and a switch target is at most 1,023 frames ahead. The receive side is tested through the wrap with generated lines (`rx_wrap_switch`, `rx_wrap_switch_zero`) |
| Coverage and formal targets are not in CI | They follow now that every feature runs at the top level |
| `.ci/run` misses both time targets | It needs 185 CPU-minutes, so two cores take at least 93 minutes, and 8 cores took 41. The Verilator models dominate: the generated C++ of `tb_top` is about 230 MB and that of the receive-core unit bench 168 MB, and every mutant rebuilds one testbench. Smaller models need RTL or testbench work, not script changes |
| Mutant m011 is waived | It removes a check that the syndrome check stage repeats. The equivalence is argued in `dv/mutants/waivers.txt`, not proved with eqy |
| Corrected-bit counters at the top level are compared with the model only at snapshots in quiet stretches | Increments that land in the cycle of a snapshot or clear cannot be aimed at from the ports |
| Counter saturation and `CNT_SATURATED` are not reached at the top level | Traffic cannot reach 2^32 in a test; the register file's unit test covers them |
| Set-versus-clear order of the receive interrupt sources is not tested at the top level | Their set edge is not fixed by the specification, so it cannot be aimed at |
| The stored-syndrome checker waits for slots with queued flips instead of accounting for them | Pairs whose blocks are not settled are checked at a later boundary; none waited in the runs so far |
| The Murphi models are cut down | The syndrome store model allows one corrected position per codeword and two banks; the code switch model uses countdowns of 2 and 3 frames and a frame count modulo 8 (`model/README.rst`) |
| The decoder's unit test takes more than a minute on first run | Vector generation with galois and the Verilator build dominate |
