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
[doc/design_review.rst](doc/design_review.rst). The cover points that show
each rule of the specification exercised, and the tests that reach them, are in
[doc/test_plan.rst](doc/test_plan.rst). The register header for
software is [sw/include/plm_fec_regs.h](sw/include/plm_fec_regs.h).

## Features

| Feature | State |
|---|---|
| Client intake FIFO of 512 words, data-first fill, count in the next frame's overhead | built, tested at the top level (`top_tx` list) |
| Alignment word and three CRC-16 frame-field copies | built, tested at the top level (`top_tx` and `top_rx` lists) |
| Staircase encoder for both codes, gearbox to a continuous line | built, tested at unit and top level (`stair_encoder` and `top_tx` lists) |
| Two-write code switch with countdown, refusal of writes while pending | built, tested at the top level in both directions (`tx_switch_*`, `tx_refuse`) |
| Receive side of a code switch: schedule, announcement, override, mixed pair | built, tested at the top level under random errors, with forged and destroyed header copies and through the frame-count wrap (`rx_switch_*`, `rx_forge_*`, `rx_wrap_*`) |
| Receive framer: search at 512 offsets, lock, loss, slip, relock | built, tested at unit level and at the top level with a channel that drops, inserts and flips bits (`rx_framer` list, `rx_slip_*`, `rx_loss_relock`, `rx_false_frame`) |
| Window flush at a slip or loss, delivery of the block in progress at a loss | built, tested at the top level (`ctrl_slip_mid_pass_*`, `ctrl_loss_mid_pass_*`, `rx_loss_relock`) |
| Syndrome engine, window memory with narrow flip FIFOs per bank | built, tested at unit and top level (`syndrome_engine`, `window_mem`, `rx_core` and `top_rx` lists) |
| Eight closed-form component decoders, syndrome store with update FIFOs, credit-issued scheduler, pipelined router | built, tested at unit and top level (`bch_dec`, `syn_store`, `corr_router`, `rx_decode`, `rx_core` and `top_rx` lists). The decode loop holds no shared enable. Every pass ends by the next block boundary whatever the error pattern, because the router admits a group only while its work can settle and drops the rest of the pass otherwise (`rx_decode_row_set*`, `rx_dense_cols_*`) |
| Deframer with bad-block flag, untrusted count and own-code check | built, tested at the top level, also with lines built to trip each rule (`rx_count_untrusted`, `rx_own_code`) |
| Constant latency in valid line words on a line with any gaps | built, tested at the top level (`rx_gaps_*`) |
| `TX_INJECT` one-shot bit flip | built, tested end to end through the far-end receiver and its counters (`tx_inject`, `ctrl_inject_*`) |
| Register file, interrupts, saturating counters with snapshot, soft resets whose first cycle does not wait for the clear to spread | built, tested at unit and top level (`regfile` and `top_ctrl` lists, saturation at unit level only) |

## Using it

You need Verilator 5 with `verilator_coverage`, slang, Yosys with
`read_slang` and `yosys-abc`, SymbiYosys (`sby`) with Yices (`make formal`),
eqy (the mutant run proves one mutant equivalent with it), and Python 3 with
NumPy and galois (`make setup` installs the Python packages). CI runs
`bash .ci/run`, which installs the Python packages, Verilator, Yosys and make
from Debian where they are missing, and ccache, which only saves time. It stops
with a failure when slang, eqy, sby or Yices is missing, because Debian has
none of them. It then calls the test command below.

| Command | What it does |
|---|---|
| `make ci` | The test command: lint, elab, the proofs, every test with coverage, the coverage check and the mutant runs, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build, waivers with reasons in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys reads the design flat with the component decoders as black boxes, checks each decoder width on its own, and rejects latches, combinational loops, used nets without a driver and multiply driven nets. `syn/check_undriven.py` finds variables that no process drives |
| `make test` | Unit and top-level tests with coverage, the coverage check and the mutant runs included |
| `make formal` | SymbiYosys proofs of the control units and the decode loop at small sizes (`formal/*.sby`), one line per proof, see [Proofs](#proofs) |
| `make coverage` | Lines, branches and test-plan cover points of every RTL file, from the merged data of the last test run (see Coverage below) |
| `make test-long` | 420-block residual-error runs in both codes with the stored-syndrome check, and top-level runs of more than 100 blocks with a noisy line lane, outside CI |
| `make synth` | OpenROAD flow synthesis and timing of each unit at full size, then of the receive core and the block assembled from their parts, outside CI (`UNIT=<name>` for one) |
| `make pnr UNIT=<name>` | The stock OpenROAD flow on one unit through detailed route, with the layout figures of `syn/pnr_report.py`, outside CI (see Place and route) |
| `make -C syn netlist UNIT=<name>` | Icarus simulation of a unit's synthesis netlist from X with strict macro models: a reset check of the control outputs, then the unit's main test against its reference (`plm_bch_dec`, `plm_tx_framer`, `plm_regfile`, `plm_wm_bank`, `plm_sched`, `plm_rx_ctrl`, `plm_deframer`, `plm_syn_bank`), outside CI |
| `make model` | Murphi models of the syndrome store protocol and of the code switch announcement, each with its planted faults applied to copies, outside CI (needs `rumur` and `patch`) |

A single test runs with `python3 dv/run_tests.py <name>`. Its logs and trace
stay in `build/test/<name>/`, and `PLM_BUILD=<folder>` moves them. The runner
builds each testbench once, runs the longest work first and uses the cores
that the process may run on. The mutant run starts after the tests that judge
the mutants, takes their verdicts and stimulus as its baseline, and waits until half of the cores are free so that it runs its mutants side by side. Simulations start from random register values,
with a seed taken from the test's name. A failing test listed with its reason
in `dv/lists/known_failures.txt` is reported but does not fail the run.

## Coverage

With `--coverage`, which `make ci` and `make test` pass, the runner builds every
simulation with Verilator's `--coverage-line` and `--coverage-user`. Lines and
branches are counted in the RTL only (`dv/coverage/coverage.vlt`), while cover
properties and covergroups are collected wherever they are placed. Each
simulation writes `coverage.dat` into its own folder, and after the last one the
runner merges them into `build/test/_coverage/merged.dat` (`coverage_merge`).
The `coverage` entry of `dv/lists/00_checks.list` then runs `make coverage` on
that file. A run of selected tests replaces the merged data with its own, so
`make coverage` after it fails on the missing simulations. The mutant copies
of a coverage run are built with the same options and collect nothing, so they
take the run's testbenches and compiled files as before.

`dv/coverage/check.py` prints a table of every file in `rtl/plm_fec.f` with its
lines and branches hit, merged over all tests and all instances, and every file
must reach 90 % of each. A line is hit when a statement block or a decision arm
that holds it ran. A branch is one arm of an `if`, a `case` or a conditional
operator. Code that elaboration removes (generate arms that no build selects,
functions that nothing calls) has no points, so it is neither hit nor missed.
The check fails when the merged data is missing, when a source under `rtl/` or
`dv/` changed after the merge, when a simulation of the lists is not in it, or
when a line of the data or of the exclusions cannot be parsed.

Cover points are the names in the first column of the cover point tables of
`doc/test_plan.rst`. Each is looked up in the data by its `PLM_COVER` label or
by its covergroup or coverpoint name. A cover property must be hit at least
once, and a covergroup or coverpoint in every one of its bins. A name that is
not in the data fails the check like a point that was never hit.

Exclusions are listed in `dv/coverage/exclusions.txt`, one a line with a class
and a reason. A code exclusion names a file and a text that its line contains,
so that it follows the line through edits, and may name one arm of that line. A
function exclusion names a file and a function. The check fails on an exclusion
that matches nothing, and on one of class `unreachable`, `default` or
`elaboration` that a test has hit. The generated table package `rtl/rx/plm_bch_tables_pkg.sv` is excluded as a
whole, because `bch_dec_tables` compares it with its generator.

The table below comes from `python3 dv/coverage/check.py --markdown` on the merged data of one
`bash .ci/run` on a clean clone (all 156 simulations of the lists merged). Files that
the table leaves out are excluded as a whole. Cover points are counted under the unit that holds
them, and the bound testbench modules under `plm_tb_cover` and `plm_tb_cover_decode`. Four cover
points are excluded with their reasons (134 of 134 counted points hit).

| Unit | Lines | Branches | Cover points |
|---|---|---|---|
| `plm_bch_pkg` | 26/26 (100.0 %) | 2/2 (100.0 %) | none |
| `plm_rx_decode_pkg` | 37/37 (100.0 %) | 14/14 (100.0 %) | none |
| `plm_ram_sp` | 12/12 (100.0 %) | 8/8 (100.0 %) | none |
| `plm_ram_1r1w` | 12/12 (100.0 %) | 8/8 (100.0 %) | none |
| `plm_tx_fifo` | 14/14 (100.0 %) | 8/8 (100.0 %) | none |
| `plm_tx_packer` | 82/82 (100.0 %) | 39/39 (100.0 %) | none |
| `plm_tx_framer` | 153/153 (100.0 %) | 70/70 (100.0 %) | 17/17 |
| `plm_stair_encoder` | 156/156 (100.0 %) | 45/45 (100.0 %) | none |
| `plm_rx_hunt` | 94/94 (100.0 %) | 33/33 (100.0 %) | none |
| `plm_rx_align` | 114/114 (100.0 %) | 31/31 (100.0 %) | none |
| `plm_rx_sched` | 57/57 (100.0 %) | 21/21 (100.0 %) | 12/12 |
| `plm_rx_framer` | 216/216 (100.0 %) | 71/71 (100.0 %) | 13/13 |
| `plm_wm_flip_queue` | 63/63 (100.0 %) | 10/10 (100.0 %) | none |
| `plm_wm_bank` | 137/138 (99.3 %) | 51/52 (98.1 %) | none |
| `plm_window_mem` | 111/111 (100.0 %) | 33/33 (100.0 %) | none |
| `plm_rx_ctrl` | 71/71 (100.0 %) | 38/38 (100.0 %) | none |
| `plm_dfr_overhead` | 46/46 (100.0 %) | 16/16 (100.0 %) | none |
| `plm_dfr_pack` | 48/48 (100.0 %) | 23/23 (100.0 %) | none |
| `plm_deframer` | 224/224 (100.0 %) | 95/95 (100.0 %) | 5/5 |
| `plm_rx_core` | 62/62 (100.0 %) | 39/39 (100.0 %) | none |
| `plm_syndrome_engine` | 124/124 (100.0 %) | 53/53 (100.0 %) | none |
| `plm_bch_locator` | 88/88 (100.0 %) | 19/20 (95.0 %) | none |
| `plm_bch_roots` | 150/150 (100.0 %) | 52/52 (100.0 %) | none |
| `plm_bch_check` | 48/48 (100.0 %) | 19/19 (100.0 %) | none |
| `plm_bch_dec` | 11/11 (100.0 %) | 8/8 (100.0 %) | none |
| `plm_syn_bank` | 207/209 (99.0 %) | 67/69 (97.1 %) | none |
| `plm_syn_store` | 121/121 (100.0 %) | 42/42 (100.0 %) | none |
| `plm_sched` | 103/103 (100.0 %) | 40/40 (100.0 %) | none |
| `plm_route_fifo` | 38/38 (100.0 %) | 18/18 (100.0 %) | none |
| `plm_corr_router` | 393/396 (99.2 %) | 103/104 (99.0 %) | none |
| `plm_rx_decode` | 28/28 (100.0 %) | 9/9 (100.0 %) | none |
| `plm_regfile` | 176/176 (100.0 %) | 79/79 (100.0 %) | 32/32 |
| `plm_fec_top` | 3/3 (100.0 %) | 2/2 (100.0 %) | none |
| `plm_tb_cover` | | | 48/48 |
| `plm_tb_cover_decode` | | | 7/7 |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, with the shipped file list `rtl/plm_fec.f`, and the RAM and reset-gate wrappers in `rtl/common/` |
| `dv/model/` | Python reference model and the transmit, receive and control trace checkers |
| `dv/tb/` | Top-level testbench with its bus-functional models, line channel and stored-syndrome checker |
| `dv/unit/` | Testbenches of single units |
| `dv/lists/` | Test lists read by `dv/run_tests.py`, and the known failures |
| `dv/mutants/` | Planted-fault table and runner |
| `doc/` | Specification and review record |
| `model/` | Murphi models of the syndrome store protocol and of the code switch |
| `sw/include/` | C register header |
| `syn/` | Elaboration script, one flow config and SDC for unit-by-unit synthesis, and the assembly of the receive core and the block |

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Line to client latency, continuous line | constant, at most 3,375 cycles | 3,179 cycles for every word of every unmarked block, across switches, slips, relock, `RX_PASSES` changes and bit offsets | `top_rx`, `top_link` and `top_ctrl` lists |
| Latency on a line with gaps | constant in valid words plus cycles | 3,164 valid words plus 15 cycles for every timed word | `rx_gaps_boundary`, `rx_gaps_count`, `rx_gaps_pass`, `rx_t4_offset` |
| Relock after a slip | within 4 block periods | at most 897 valid words (1.99 periods) over 12 slips, at random bit positions and at word offsets 0 and 511. At most 2.99 periods over 726 slips of 1 to 8 bits in the slip sweep, run once outside the lists on 160 seeds (1001 to 1080 and 2001 to 2080) | `rx_slip_drop_t3`, `rx_slip_insert_t4`, `rx_slip_word_edge`, `rx_slip_random`, `rx_slip_pending`, `rx_slip_sweep_t3`, `rx_slip_sweep_t4` |
| Residual errors, t=3 at 2.0e-3, five passes | none over 400 blocks | none over 420 blocks of seed 11, stored syndromes equal to those recomputed from memory at 418 boundaries. Over more blocks the target is missed, see [Residual block error rate](#residual-block-error-rate) | `make test-long` (`rx_long_t3`) |
| Residual errors, t=4 at 3.0e-3, five passes | none over 400 blocks | none over 420 blocks, stored syndromes equal to those recomputed from memory at 418 boundaries | `make test-long` (`rx_long_t4`) |
| Pass length, t=3 at 2.0e-3, five passes (median / 99% / max) | ends by cycle 425 | 397 / 398 / 399 cycles, last issue at most cycle 379 | `make test-long` (`rx_long_t3`), `dv/unit/rx_decode/margin_report.py` |
| Pass length, t=4 at 3.0e-3, five passes (median / 99% / max) | ends by cycle 425 | 397 / 401 / 406 cycles, last issue at most cycle 379 | `make test-long` (`rx_long_t4`), `dv/unit/rx_decode/margin_report.py` |
| Extra router cycles in one pass, t=3 / t=4 (median / 99% / max) | at most 8 | 0 / 1 / 2 and 0 / 3 / 4. Router hold cycles at most 0 and 7 | `make test-long` |
| Store read port busy while the newest pair issues, t=3 / t=4 (mean / busiest macro) | below 75 % | 21.9 % / 22.2 % and 25.4 % / 25.9 % over 420 blocks | `make test-long` (`rx_long_t3`, `rx_long_t4`) |
| Deepest bank FIFO at the target rates, t=3 / t=4 (store FIFOs of 16, flip FIFOs of 32) | reported | store 7 / 10 entries, flips 10 / 18 entries over 420 blocks | `make test-long` (`rx_long_t3`, `rx_long_t4`) |
| Overhead reads that the next pass would have changed, t=3 / t=4 | counted | 0 of 421 / 0 of 421 | `make test-long` (`rx_long_overhead_t3`, `rx_long_overhead_t4`) |
| Skipped decoder groups and late passes | none at the target rates | 0 and 0 over 414 passes in each code at the target rates, also with the router's admission bound, whose runs gave the same pass-length, router, store-port and FIFO figures as the rows above, and in the write-back, crowded-bank, inverted-row and noisy-lane cases (one line lane at 3.5 % in either code). Dense groups aimed at one store bank skip groups (known issue) but no pass is late. Every pass, also after a skip, equals the model run over the groups it applied | `rx_long_t3`, `rx_long_t4`, `rx_decode` list |
| Skipped decoder groups and late passes with one line lane stuck, random errors at 1.0e-3, `RX_PASSES` stepped from 5 to 3, 4, 2 and back to 5 | none | 0 and 0 in t=3 (lane stuck at 1) and t=4 (lane stuck at 0) over 40 frames, and with a lane at 50 % over 16 frames in t=4 with `RX_PASSES` at 3. Extra router cycles at most 1 a pass. With the store bank taken from the low five bits of the codeword, the same runs skipped 776, 891 and 274 groups and ran 20, 24 and 7 passes late | `make test` (`rx_stuck_lane_t3`, `rx_stuck_lane_t4`, `rx_noisy_lane`) |
| Residual errors with one line lane inverted at 5 %, t=3 at 2.0e-3 / t=4 at 3.0e-3, five passes | none | none over 107 and 108 blocks, compared with the sent client words, no block flagged after start-up. The stored-syndrome check compared 560 and 565 pairs at 118 and 119 boundaries | `make test-long` (`rx_long_lane_t3`, `rx_long_lane_t4`) |
| Pass length and router cycles with one line lane inverted at 5 %, t=3 / t=4 (median / 99% / max) | ends by cycle 425, at most 8 extra cycles, no skipped group or late pass | pass end 397 / 398 / 399 and 398 / 400 / 401 cycles, last issue at most cycle 379. Extra router cycles 0 / 2 / 3 and 1 / 4 / 5, router hold cycles at most 0 and 3. 0 groups skipped and 0 late passes over 114 and 115 passes | `make test-long` (`rx_long_lane_t3`, `rx_long_lane_t4`), `dv/unit/rx_decode/margin_report.py` |
| Client words a frame, saturating client | 421 (t=3), 412 (t=4) | 421, 412 | `tx_t3_saturate`, `tx_t4_saturate` |
| Steady 200 Gb/s client held off | never | never | `tx_steady_200g` |
| Setup slack at the slow corner after synthesis, 450 MHz | no negative slack | +246.8 ps for the whole block (`plm_fec_top`, 2,815,907 cells, 244,509 flops, 160 macros, 468,763.2 um2), assembled from its parts. The receive core has +234.7 ps (2,388,140 cells), the decode loop +169.7 ps (1,220,528 cells), and the units +3.0 ps (`plm_tx_framer`) to +505.3 ps (`plm_stair_encoder`). Hold at the fast corner misses by 1.6 ps in the router and the units that hold it (Known issues). Timing is taken before placement, with no wires, on commit `5a6f9ac`, whose RTL differs from this release only in assertions and cover points | `make synth`, table in `syn/README.rst` |
| Planted faults caught | 30, at most two waived | 27 of 30 killed, m036 proved equivalent by eqy, m011 and m034 survive and are waived. The six rows of the rebuilt decode loop were drawn again on the new RTL | `make test` (`mutants`) |
| `.ci/run` time, clean clone | about half an hour on 8 cores, within 60 minutes on two cores | 29 minutes 22 s on 8 cores with an empty HOME and compiler cache, while the synthesis of the receive core and the block ran beside it: lint, elab, 16 proofs, every test with coverage, the coverage check and the mutant run (489 s, 1,612 CPU-seconds), 199 passed, 0 failed, 9 known failures, 3,876 CPU-seconds in builds and 5,405 in tests and checks. Under `taskset -c 0,1` on commit `54b28ee`, on an otherwise idle machine, fewer than half of the test runner's 207 entries had finished after 48 minutes, with no failure, so the two-core limit is missed (Known issues). An earlier commit, with 190 tests, took 29 minutes 5 s there | `bash .ci/run` |
| Cost of coverage in the test run | reported | A top-level simulation takes about 2.4 times its CPU time (`ctrl_reset_tx`, 20.2 s with coverage against 8.3 s without, same seed, run side by side). The coverage builds took 1,128 CPU-seconds for the top-level testbench, 676 for the receive core, 314 for the decode loop and 270 for the syndrome store, on two cores of a machine that other builds kept at a load of about 20. Top-level builds without coverage on other branches took 1,211 to 1,481 CPU-seconds in the same hour, so the build cost is within that spread. The whole coverage run of the test lists took 3,140 CPU-seconds in builds and 2,445 in tests and checks, 127 simulations merged. Its wall time says nothing on that machine, and the whole `.ci/run` with coverage has not been timed | `dv/run_tests.py --coverage --jobs 2` on the test lists without lint, elab and the mutants |

### Residual block error rate

The 420-block runs above show one seed a code. The rate itself is counted by
the Python model, which decodes with the same five passes over the six-block
window and matches the RTL bit for bit in the top-level tests. It encodes random
frames, flips channel bits at the given rate from the ninth block on, and
compares every delivered block with what was sent. The RTL runs beside it are
the `rx_long_t3` and `rx_long_t4` configurations on further seeds, each with
401 blocks carrying errors (frames 8 to 408). A block counts as failed when it
is flagged after start-up or any payload word or count differs.

| Code and rate | Run | Seeds | Blocks with errors | Failed blocks | Block error rate | 400 blocks clean | Target (none over 400 blocks) |
|---|---|---|---|---|---|---|---|
| T3, 2.0e-3 | model | 31, 32, 33 | 105,000 | 34, every one flagged, none with a wrong payload bit | 3.2e-4 (1 in 3,090) | with probability 0.88 | missed |
| T3, 2.0e-3 | RTL | 21, 101 to 123 | 9,624 | 1 (seed 108, frame 386 flagged with every payload bit correct) | 1.0e-4 | 23 of 24 runs | missed |
| T4, 3.0e-3 | model | 41, 42 | 40,000 | 0 | below 7.5e-5 (95 % bound) | with probability 0.97 or more | met in these blocks |
| T4, 3.0e-3 | RTL | 22, 201 to 207 | 3,208 | 0 | below 9.3e-4 (95 % bound) | 8 of 8 runs | met in these runs |

The model rows were measured with the following commands:

```
python3 dv/model/residual_rate.py --code t3 --ber 2e-3 --blocks 45000 --seeds 31 32 --processes 2
python3 dv/model/residual_rate.py --code t3 --ber 2e-3 --blocks 15000 --seeds 33 --processes 1
python3 dv/model/residual_rate.py --code t4 --ber 3e-3 --blocks 20000 --seeds 41 42 --processes 2
```

The RTL rows are the `rx_long_t3_seed*` and `rx_long_t4_seed*` entries of
`make test-long` (`python3 dv/run_tests.py --lists dv/lists/long rx_long_t3_seed`
for one code). The flagged T3 blocks of the model had every bit of the block
correct when it was delivered. The two of seed 33, whose reasons the script
recorded, were flagged for a nonzero syndrome in their newer pair only, which a
later pass of the next pair cleared. The model
takes 17 ms a block in T3 and 21 ms in T4 in one process on an idle machine,
and 34 to 57 ms on the shared machine that ran these counts. The runs
`rx_long_t3` and `rx_long_t4` on seeds 11 and 12 were not run again for this
table.

## Proofs

`make formal` runs every `formal/*.sby` with SymbiYosys, several side by side
(`FORMAL_JOBS` solver processes, or the cores granted by the test runner), and
prints one line per proof with its size, mode, depth, result and time. A proof
that fails, is not decided, times out, cannot be read or holds no assertion
fails the target.

The units are proved at small sizes. Their depths, frame lengths and count
widths are parameters whose defaults are the shipped values, so only the full
size ships. Each property sits in the unit as a `PLM_PROVE` line, so every
simulation checks it as well, and the harness in `formal/` adds the
environment assumptions. The proofs of the transmit path, the register file,
the receive framer and the router input FIFO each have a cover run on the same
harness that reaches the events they are about, which shows that their
assumptions leave real traffic. The proofs of the flip FIFO, the store bank and
the scheduler have none. Unbounded proofs hold in every reachable state of the
small unit. Induction proofs hold there too, and the depth is the induction
length. A bounded proof holds for the stated number of steps from reset only.

| Property | Size | Result | Depth | Proof in `make formal` |
|---|---|---|---|---|
| Transmit FIFO: a freely chosen accepted word is the one read out at its turn, so no word is lost, duplicated or reordered. The count never passes the depth, and `tready` is low exactly when the FIFO is full, from the edge after reset. Pops are assumed only while a word is held, as the framer pops | depth 4, 2-bit words | proved | unbounded (abc pdr) | `plm_tx_fifo_data` |
| Transmit FIFO reaches full and pops a word that waited behind a full FIFO | depth 4, 2-bit words | covered | 16 | `plm_tx_fifo_reach` |
| Transmit switch: a `TX_SWITCH_AT` write is accepted exactly when (T - F) mod 2^W is within the switch range. Every frame from F to T - 1 carries the new code as `next_code` and T minus its count as `countdown`, frame T is the first in the new code with `countdown` 0, and `pending` clears in its commit cycle. A reference counts commits down from the write, so a compare across the count wrap is checked. The code, the frame field and the injection change only at a commit, and a refused switch or injection changes nothing | 2-word frames, 5-bit frame count, switch range 3 to 20 | proved | induction, 8 | `plm_tx_framer_switch` |
| Transmit switch reaches a switch across the count wrap and a refused switch while pending | as above | covered | 70 | `plm_tx_framer_reach` |
| Register file with the transmitter: a refused `TX_CODE_NEXT`, `TX_SWITCH_AT` or `TX_INJECT` write changes no register and sets `TX_REFUSED`, without `PSLVERR`. The transmitter refuses only a forwarded request, `TX_SWITCH_AT` reads back the pending target, and the pass count takes effect only at a receive block start. The transmitter's own properties hold with the register file driving it | 3-word frames, 5-bit frame count, switch range 3 to 20 | proved | induction, 8 | `plm_regfile_commit` |
| Register file reaches each kind of refusal and a switch | as above | covered | 30 | `plm_regfile_reach` |
| Receive lock: hunting locks exactly on the third good frame at one offset, with counts rising by one and the third frame agreed, counting only entries written while hunting. A reference chains runs again from a plain history of the lane results | 3-word frames, a valid line word every cycle, alignment search cut out | proved | induction, 12 | `plm_rx_framer_lock` |
| Receive loss: lock falls exactly at the fourth bad frame in a row and at no other time, and a lock starts only on a completed run | 3-word frames, any line gaps, alignment search cut out | proved | induction, 12 | `plm_rx_framer_loss` |
| Receive hunt: no run register, address or read data changes between valid line words | 3-word frames, any line gaps | proved | induction, 4 | `plm_rx_framer_gaps` |
| Receive framer reaches lock, loss and relock, on a line without gaps, which the proofs with gaps only widen | 3-word frames, a valid line word every cycle | covered | 34 | `plm_rx_framer_reach` |
| Router input FIFO with the scheduler's credits: a freely chosen group leaves at its turn with its payload, and no other group carries its mark, so no group is lost, duplicated or reordered. The scheduler's credits, the groups on their way from issue and the FIFO entries always add up to the credit total, and no group arrives at a full FIFO. The real `plm_sched` issues, the groups reach the FIFO two cycles later, and the router side pops with any stalls | depth 4, 3-bit entries, 4 credits, 8 groups a pair, 68-word blocks | proved | unbounded (abc pdr) | `plm_route_fifo_credits` |
| Router input FIFO fills, pops while full, and pops a followed group after it was full | as above | covered | 30 | `plm_route_fifo_reach` |
| Window-memory flip FIFO: the head and every queued entry equal those of a plain FIFO of the same pushes, so no flip is lost, doubled or reordered. The count never passes the depth under the room protocol, and the room flag and pointers agree with the count | depth 8, fold 2, 2 write ports, 2 cycles in flight, room mark 4, 2-bit entries | proved | induction, 4 | `plm_wm_flip_queue_order` |
| Window-memory bank fold: no two open read-modify-writes name one half-row, the pop takes only valid head entries, the operation ring and capture order hold, the slot counts equal the contents, and an arrival never meets a queued or open flip of its half-row | FIFO depth 8, fold 2, 2 write ports, 2 cycles in flight, room mark 4, flips to four half-rows | bounded, passed | 6 | `plm_wm_flip_queue_fold` |
| Store bank: the update FIFO equals a plain FIFO and never overflows under the room protocol, the fill count matches the valid flags, the slot counts equal the contents, and a plain write-back is made only with nothing pending for its entry (one freely chosen key) | FIFO depth 8, 2 writes a cycle, 2 cycles in flight, room mark 4, four keys, 2-bit values | bounded, passed | 5 | `plm_syn_bank_updates` |
| Scheduler: no read of pair j+1 before every group of pair j has left the router, the same between passes, the credits and the groups in flight add up to the credit total, nothing is in flight at the next boundary when it comes one cycle early, and no pass is late | 40-word blocks, 2 groups a pair, issue to retire 2, deadline margin 2, 4 credits, at most one router stall cycle a pass | proved | unbounded (abc pdr) | `plm_sched_interlock` |

With the alignment search cut out, its lanes are free inputs. The harness
keeps only what the search guarantees: no hit at the first step after reset
and a hit only at an offset of the lane's own span.

In the router FIFO proof a pair holds more groups than the FIFO has entries,
because the scheduler starts a pair only on an empty loop. With fewer groups
that interlock alone would keep the FIFO from filling, and a credit count
larger than the depth would still pass.

## Place and route

The block is about 2.8 million cells after synthesis, far past what this
machine can route, so `make pnr UNIT=<name>` lays it out unit by unit from the
same `syn/config.mk` and `syn/constraint.sdc` as `make synth`. Each run goes
through detailed route and the flow's final reports, and `syn/pnr_report.py`
prints the figures below. Every port has separate minimum and maximum delays,
counted from the arrival of `clk_i` at a flop of the unit, which stands for a
flop of the neighbouring unit on a balanced block clock tree
(`syn/README.rst`, Constraints and Clock insertion delay). A unit passes with
every net routed, no router DRC violation, and no negative setup or hold slack
at WC or BC at 450 MHz.

| Unit | Cells | Area (um2) | Utilization | WNS WC (ps) | TNS WC (ps) | WHS BC (ps) | WHS WC (ps) | Unrouted nets | DRC | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| `plm_wm_bank` | 15,583 | 4,843.2 | 40.6 % | +24.1 | 0 | +29.0 | +50.9 | 0 | 0 | pass |
| `plm_syn_bank` | 10,830 | 1,929.7 | 41.3 % | +23.9 | 0 | +19.8 | +59.1 | 0 | 0 | pass |
| `plm_regfile` | 3,942 | 520.8 | 43.3 % | +60.9 | 0 | +25.9 | +25.7 | 0 | 0 | pass |
| `plm_rx_ctrl` | 2,579 | 310.5 | 48.0 % | +348.4 | 0 | +22.8 | +22.2 | 0 | 0 | pass |
| `plm_sched` | 914 | 108.4 | 43.4 % | +429.2 | 0 | +36.3 | +43.7 | 0 | 0 | pass |
| `plm_deframer` | 37,656 | 5,376.9 | 40.8 % | +127.9 | 0 | +23.3 | +32.4 | 0 | 0 | pass |

These are the six units that `make pnr` lays out whole (`PNR_UNITS` in
`syn/Makefile`), run on commit `b1db731`. Their RTL and the flow settings have
not changed since, apart from an assertion of `plm_regfile`, which synthesis
leaves out, and a package constant that none of them uses. Setup at BC
passes by 108 ps or more in each. The units past 40,000 cells and the
assemblies are not laid out, so the block does not meet the sign-off of
`make pnr` (Known issues).

## Known issues

| Item | Reason |
|---|---|
| T3 at 2.0e-3 misses the residual-error target (`rx_long_t3_seed108` in `dv/lists/known_failures.txt`) | The model flags about one block in 3,100 after start-up (34 in 105,000), so about one run of 400 consecutive blocks in eight has a flagged block. The RTL flagged one block in 24 runs of 401 blocks. Every block that the model flagged had its own bits correct at delivery, and those whose reasons were recorded were flagged because the syndrome of their newer pair was still nonzero when delivery started. In the RTL run of seed 108 the block of frame 386 was flagged with all 421 words correct, and `RX_CNT_FAILED_CW` counted one codeword. No block was delivered unflagged with a wrong payload bit. See [Residual block error rate](#residual-block-error-rate) |
| Dense corrections aimed at one store bank skip groups (`rx_decode_dense_skip`, `_eight`, `_two_banks`, `_split` and the five `rx_decode_deadline_*` cases, all in `dv/lists/known_failures.txt`) | A dense group corrects t bits in each of its eight codewords, all crossing into the 15 codewords that one store bank holds, so it sends 15 updates to that bank, or 30 when half of the bits lie in the column part. The router admits a group only while its work can settle before the next boundary, and drops the rest of the pass once one group does not fit, so these cases skip 7 to 352 groups where the tests allow none. No pass is late, and every pass equals the model run over the groups it applied. The previous store, whose merging pool of 32 entries a bank missed 450 MHz, took the first of these cases without a skip (`doc/design_review.rst`, rows D6 and D7). Random errors at the target rates and a noisy line lane skip no group, because the store interleave spreads a line lane over 15 banks. The top-level tests with t errors in every column (`rx_dense_cols_*`) skip groups and pass by their own rules. Over 400 seeds of the dense sweep, run once outside the lists (`rx_dense_sweep_t3` and `rx_dense_sweep_t4` with seeds 1001 to 1200 and 2001 to 2200), no pass was late, but the latest pass ended at cycle 448, the last the design allows |
| The router's admission bound rests on service figures that are argued, not proved | The bound takes a store bank to apply one queued update every 2 cycles, at most 3 cycles behind over any stretch in which its FIFO head waits, and a window-memory bank one flip every 3 cycles. The store figure is argued from the spacing of a bank's issue reads, write-backs and arrivals (`doc/design_review.rst`, row A5) and checked in every decode-loop simulation by `StoreServiceLag`, which saw at most 2 cycles of lag in the `rx_decode` list. The window-memory figure is not checked that way. A busy window bank applies a flip every 2 cycles, but arrival writes and delivery reads close together can leave it a cycle or two behind the 3-cycle interval over its first flips, and the decode-loop testbench drains its window banks one flip a cycle. Only `ScatterBeforeBoundary` and `SummarizedSettledAtBoundary` check that admitted groups settle in time, and the proof harnesses let the router cut in any cycle but do not prove the bound. The bound is cautious for groups of the three oldest pairs, so dense errors there cut a pass early |
| The specification does not say which of two slip targets is taken | A frame with no hit at the expected offset and CRC-valid copies with the expected count at two shifts within 8 bits is a slip to either (`doc/interface.rst`, Acquisition and lock). The reference model takes the first of -8 to -1 and 1 to 8 in that order. No test puts two targets in one frame, so the RTL's choice is not compared with the model's |
| A router drop in the boundary cycle would not carry the cut into the next pass | Only the issue deadline, which stops issue well before the boundary, keeps groups of an old pass from reaching the router in that cycle. No test aims at it |
| The release of a soft reset is not timed | Recovery and removal at every clear pin are timed from `rst_ni` in the six routed units. The soft-reset trees, which start at the `CTRL` flops and run through `plm_rst_gate` into each direction, exist only in `plm_rx_core` and `plm_fec_top`. These are synthesized but not laid out, and before placement the timing report turns recovery and removal off, because the reset net is not yet buffered. So no run times the release of `CTRL.tx_reset` or `CTRL.rx_reset`. The first cycle of a soft reset does not depend on the clear: the paths through the clear pins are declared false with their reasons, the register file masks the inputs of that direction and the top gates the three port enables from the `CTRL` flops (`syn/README.rst`, Reset paths) |
| The receive-core testbench tells a marked block by where it falls in the run | A flagged block that comes before the first good word after the start or a receive reset, or in a test that slips or loses lock, is taken as marked and its words must be zero. Any other flagged block is taken as delivered as it stands, compared with the sent words for a count of differing bits, and counted as a failed block. A block flagged by its syndromes in a test that slips or loses lock would therefore fail the zero check, and an untrusted count cannot be told from a count of all slots |
| Reset guards of the assertions reach back at most 15 edges | `PLM_RESET_HELD` counts the edges since a reset in a 4-bit counter, so a check that needed more than 15 would never run. The deepest guard is 5 edges. Reset pulses that fall and rise between two edges are driven by the register file's unit test and by `ctrl_reset_sweep_t3` and `ctrl_reset_sweep_t4`. The sweep applies one reset at a time, never with an APB access in flight across `rst_ni`, because the testbench APB master is not reset, and it does not read `IRQ_STATUS` around the resets. The cover point `hard_reset_in_traffic` samples `rst_ni` at edges, so it does not count a pulse |
| The router misses hold at BC after synthesis | `make synth` gives `plm_corr_router` and the assemblies that hold it a WHS of -1.6 ps at BC, from a flop to the write data of the router's input FIFO macros, whose hold time of 50 ps exceeds the flop's clock-to-output. The flow adds hold buffers at placement, and the router is not laid out, so no run shows the repair |
| The units past 40,000 cells and the assemblies are not laid out | `make pnr` lays out six units, which pass (see [Place and route](#place-and-route)). `plm_tx_framer` and `plm_bch_dec` would need more memory than one run may use beside other work, and `plm_rx_framer`, `plm_corr_router`, `plm_syndrome_engine`, `plm_stair_encoder`, the store, the window memory, the decode loop, the receive core and the block are several times what a run can route (`syn/README.rst`, Units not laid out). Paths between units are held to one cycle by the port budgets, and no routed timing covers them. Without every unit routed, the block does not pass the sign-off of `make pnr` |
| Port delays assume a balanced block clock tree | The ports of a unit are timed from the clock arrival at one of its own flops, taken to stand for a flop of the neighbour. The routed units have insertion delays of 42 to 142 ps at BC and 86 to 238 ps at WC (`make pnr`, `syn/README.rst`, Clock insertion delay), so the block's tree must balance them, and no assembled layout shows that it does |
| The netlist main tests check only what the documents fix | The deframer's netlist test does not reach delivery after a relock, and it checks the bad-block event only between the words of the blocks around it, because its cycle is given only as the one in which the slot of word 0 reaches the output. The store bank's test checks the merged flag only in the documented cases and its FIFO fill between bounds while arrivals and write-backs share the read port (`syn/netlist/README.rst`). The register file's netlist test leaves out the counter saturation test (16.8 million cycles) unless asked. The strict macro models, which make read data unknown after a cycle without a read and on a register file read of the address written at the same edge, are used by every netlist test and by the `rx_core` and `top_rx` lists |
| The netlists of the block, the receive core and the transmit path are not simulated | Scaled from the transmit framer's Icarus run (`make -C syn netlist UNIT=plm_tx_framer`, 0.24 million cell-cycles a second), a short clean run in each code would take about 75 hours and 30 GB for `plm_fec_top` and 63 hours and 25 GB for `plm_rx_core`, beyond the machine's 24 GB, after 144 minutes of synthesis of the parts. The transmit path would take about 11 hours and has no Icarus testbench. Figures in `syn/netlist/README.rst` |
| `.ci/run` takes more than 60 minutes on two cores | Under `taskset -c 0,1` on commit `54b28ee`, fewer than half of the test runner's 207 entries (elab, the proofs, the builds and about 90 tests, with the mutant run under way) had finished after 48 minutes, with no failure. An earlier commit with 190 tests took 29 minutes 5 s. The cause of the increase, beyond the nine sweep and reset tests added since, was not analysed, and the end of that run was not awaited |
| The elab checks are shown at full size only for a loop | A loop planted across two deframer modules made `make elab` fail. Planted latch, undriven and multiply driven cases have not been run at full size, because those runs ran out of memory |
| `make elab` takes two to five minutes | In the latest two-core CI run it took 129 s and 149 CPU-seconds (282 s and 321 CPU-seconds in an earlier one), with the two decoder widths read side by side (1,317 CPU-seconds before the decoders were split off). The top is read with the eight component decoders as black boxes, each decoder width (`TAG_W`) is read and checked on its own, and its port list takes the decoders' place in the whole-design checks. A decoder run also rejects any combinational path from an input to an output, so a loop cannot pass through a decoder, and every decoder input must be connected to a defined value. A planted open `enable_i` and a planted combinational `valid_o` each made the run fail on the decode loop |
| The transmit frame count never reaches its wrap in a test | The count starts at 0 after every reset and a switch target is at most 1,023 frames ahead. The receive side is tested through the wrap with generated lines (`rx_wrap_switch`, `rx_wrap_switch_zero`). The transmit side of a switch across the wrap is proved at a 5-bit frame count (`plm_tx_framer_switch`, `make formal`), and its cover point `tx_switch_across_wrap` is excluded with this reason |
| Verilator 5.052 counts no hit for a statement that returns from a function | A function whose arms return shows them missed while they run, so `decode_address` of `plm_regfile` is excluded with this reason. Functions written with assignments are counted. Package functions that the RTL calls, such as `gf_mul` in `plm_gf_pkg`, carry no line points at all, so their coverage is not measured |
| Coverage does not see code that elaboration removes | Generate arms that no build selects and functions that run only at elaboration have no points or are excluded, so a parameter value that no build uses is not reported as missed |
| Mutants m011 and m034 are waived | m011 removes a check that the syndrome check stage repeats, and m034 turns off a router assertion that reads only decoder outputs. Both equivalences are argued in `dv/mutants/waivers.txt`, not proved with eqy. m036 is proved equivalent by eqy in every mutant run |
| The receive checker compares no counter | `dv/model/check_rx.py` prints the model's counters but does not compare them with the design's, so in the `top_rx` and `top_link` lists only the testbench's own checks of slips, skipped groups and late passes look at counters. The control checker of the `top_ctrl` list compares the counter snapshots with the model |
| Corrected-bit counters at the top level are compared with the model only at snapshots in quiet stretches | Increments that land in the cycle of a snapshot or clear cannot be aimed at from the ports |
| Counter saturation and `CNT_SATURATED` are not reached at the top level | Traffic cannot reach 2^32 in a test, so the register file's unit test reaches them |
| Set-versus-clear order of the receive interrupt sources is not tested at the top level | Their set edge is not fixed by the specification, so it cannot be aimed at |
| The stored-syndrome checker waits for slots with queued flips instead of accounting for them | Pairs whose blocks are not settled are checked at a later boundary. Each run prints how many waited (`deferred`) |
| The Murphi models are cut down | The decode pipeline model has two banks, two codewords a pair in groups of one, two window pairs in a five-slot ring and one write a bank a cycle, and leaves out the window memory FIFOs, merging inside a group, the store bank's arrival and write-back registers and the issue deadline. The code switch model uses countdowns of 2 and 3 frames and a frame count modulo 8 (`model/README.rst`) |
| The decoder's unit test takes more than a minute on first run | Vector generation with galois and the Verilator build dominate |
| The proofs cannot run the whole block at a small size | The block side (480) and the field (GF(2^10)) are package constants, not parameters, so the frame, the codec and the decode loop keep their full size. Only the control units whose depths, frame lengths and count widths are parameters are proved, at small sizes (see [Proofs](#proofs)) |
| The receive lock proof assumes a valid line word in every cycle | With gaps its induction did not close within 600 s, neither with one-cycle gaps at length 24 nor with abc pdr. `plm_rx_framer_gaps` proves that no hunt register changes between valid words, so a gap only delays the runs, and the loss proof allows any gaps |
| The fold and store bank proofs are bounded | `plm_wm_flip_queue_fold` holds for 6 steps and `plm_syn_bank_updates` for 5 (`make formal`). Their induction did not close within five minutes with yices, bitwuzla or abc pdr, and a store depth of 6 did not finish in 200 s. A fault planted in the store's merged flag fails only at step 5 |
| The flip FIFO, store bank and scheduler proofs have no cover run | Nothing shows that their assumptions leave real traffic, as the cover runs of the other proofs do |
| Some proof properties live only in the proof harnesses | The transmit FIFO's data scoreboard, the properties that span the register file and the transmitter, and the router FIFO's followed group need a freely chosen value or a second unit, so no simulation checks them. The store bank proof assumes that arrivals and write-backs reach the bank, through its internals |
| The router FIFO proof models the router side | The FIFO pops on a free input, and the scheduler's backlog input is the FIFO count only, so its deadline sees fewer groups than behind the real router's two stages. The order, credit and overflow properties do not depend on the deadline |
| The receive lock and loss proofs cut the alignment search out | Its lanes are free inputs, limited to what the search guarantees (no hit at the first step, a hit only in the lane's own span), and nothing proves those limits against `plm_rx_align` |
