# Veronica-AE

Veronica-AE is a radiation-tolerant trigger-concentrator block for the front-end ASIC of a high-granularity calorimeter.
Every bunch crossing (nine cycles of a 360 MHz clock) it takes a 48-cell frame from each of up to three sensor modules, compresses each module with a quantized convolution and dense encoder or reduces it by a top-N or threshold selection, and sends the result on up to eight 32-bit lanes.
Fixed-size records leave exactly L crossings after their input crossing, and threshold records share the rest of the lanes with a guaranteed minimum per module.
Control state is triplicated and the encoder weights sit in SECDED-protected banks with a scrubber.

```
               i_mod_valid / i_mod_data (x N_MODULES)
                          |
                 +--------v--------+      +-------------+
 i_bx_strobe --->|  vae_timer      |----->| phase, BX,  |
 i_bcr --------->|  crossing timer |      | crossing    |
                 +-----------------+      +------+------+
                          |                      |
                 +--------v--------+             |
                 |   vae_input     | aligners, delay lines, BX check,
                 |                 | decode and calibrate
                 +--------+--------+
                          | cell stream + tag (16 cells per cycle)
            +-------------+--------------+
            |                            |
   +--------v--------+          +--------v--------+
   |    vae_conv     |          |   vae_select    | top-N sorter,
   +--------+--------+          |                 | threshold compaction
            |                   +--------+--------+
   +--------v--------+                   |
   |    vae_dense    |                   |
   +--------+--------+                   |
            | latents                    | top-N words, threshold entries
            +-------------+--------------+
                          |
                 +--------v--------+
                 |   vae_sched     | fixed rings, threshold buffer,
                 |                 | allocator, formatter
                 +--------+--------+
                          |
                  o_lane_data / o_lane_strobe (N_LANES x 32)

 APB <--> vae_cfg (registers, triplicated settings, SECDED weight banks,
          scrubber, swap control)       vae_health (counters, watchdog, o_irq)
```

## Features

- Three module links of six 64-bit words per crossing, with header search, CRC-8, lock and loss, per-module delay lines (0 to 6 crossings) and a BX check.
- Decode of the 4E3M cell code to 22-bit linear, per-cell 8-bit calibration with saturation.
- Convolution (3x3, stride 2, 4 filters, 144 MACs per cycle) and dense layer (48 to 16, 256 MACs per cycle) time-multiplexed over the modules, with 4-bit latents.
- Top-N (N 1 to 12) and threshold selection per module, chosen at run time.
- N_LANES output lanes with a crossing header, fixed slots for encoder and top-N records, and a threshold pool shared by guarantee, deficit round robin and fill, with per-module truncation.
- Settings and weight-bank swaps only at crossing boundaries, or within 3 cycles while the timer is stopped before the first strobe, with an over-commit check.
- Triplicated control state with voting and refresh, SECDED weight banks with a scrubber, counters, a latency watchdog and an interrupt.
- Parameters N_MODULES (1 to 3, default 3) and N_LANES (4 to 8, default 7).

The ports and registers are specified in the [Veronica-AE interface specification](doc/interface.rst), and the C register header is [sw/vae_regs.h](sw/vae_regs.h).

## Release 1.2

Release 1.2 (2026-12-22) mends three faults found at the ports of both blocks (rows P-1 to P-3 of the [design review](doc/design_review.rst)).
The RTL of both blocks is that of commit 6ba6216, and only these files differ from release 1.1:

| file | block | change |
|---|---|---|
| rtl/sched/vae_ring.sv, rtl/sched/vae_sched.sv | concentrator | a fixed record is bound only at its own age under the output-active latency, and a record that an L decrease left and no later record replaced counts on `FIXED_DISCARD` in phase 8 of the crossing before its due crossing |
| rtl/cfg/vae_swap.sv | concentrator | `SWAP_STATUS` shows a refusal and its reason from the cycle X of the swap |
| rtl/cfg/vae_apb.sv, rtl/common/vae_apb_completer.sv | both | an APB access phase with no decode behind it, because a reset cut its transfer or fell in its setup phase, completes with PSLVERR |

Each changed unit or slice was laid out again from scratch, so no ECO or metal-change script exists.
The figures are in the results tables, each with the make target that measured it, and a row or paragraph that comes from an older run names its commit.

The release passed:

- `make ci` on a clean clone of commit 987e4fb with an empty HOME (see Running), with every model test, unit script, top-level case, proof and mutant of both blocks and their coverage
- the cases of the three mends, each of which fails on the RTL of release 1.1 and passes on this RTL (the design review names them)
- every target of the requirements and of the event buffer's plan in the results tables, except those listed below
- `make synth` of each block on this RTL, with setup met at WC before placement and every triplicated register keeping its three copies, and hold met at BC for the concentrator
- the gate-level checks of both netlists: reset from X with every control output known, the concentrator's `topn` case with its flops started at 0 or 1, and the event buffer's `l1a_flood` case with its flops started at 0 or 1 and at X
- `make sweep` and `make sweep BLOCK=evb` on this RTL, with all 15 and all 12 builds
- `make pnr` for 19 units and slices, each with every net routed, no router DRC violation and no negative setup or hold slack at WC and BC. Those whose RTL changed in this release (sched_ring, cfg_apb, cfg_swap and evb_cfg) and evb_pack, which had no result in release 1.1, were laid out on it. The others' RTL is unchanged since their runs (tables under Layout and Event buffer layout).

The release did not pass:

- a layout of either whole block. Each is past what this machine can route, and so are the concentrator's dense, sched and cfg units even at their smallest sizes, so they are laid out as units and slices, and some logic is in no layout (`weakness:pnr-slices`, `target:evb-layout`).
- the concentrator's `topn` case on the synthesized netlist with every flop started at X, because a three-valued simulation cannot resolve one BX bit that resets for either value of its voted copy (`gate:case_topn_x`). No routed netlist has been simulated.
- hold at BC before clock-tree synthesis in `make synth BLOCK=evb` on the store macro data pins, which the flow's hold repair closes in the layout of the store
- two scheduler proofs, sched_region and sched_words, which are complete with four descriptor slots but bounded at 27 and 36 cycles with sixteen, the size of the design (`weakness:bounded-proofs`)
- the CI time aim of half an hour on two cores (`weakness:ci-two-cores`)
- the uplink framer with FEC, which the requirements ask for next to the event buffer and which is not built (`feature:uplink-framer`)

No top-level case makes the latency watchdog count, because no stimulus that the specification allows makes a record late or missing (`weakness:watchdog-top-level`).
The known-issues list holds no data corruption and no hang of either block.

Release 1.0 (2026-12-21) was the concentrator alone, with the RTL of commit 7cc1ffd, and release 1.1 (2026-12-21) added the event buffer, with its RTL of commit e13febe. The README of commit cd515e1 records what each passed.

## Running

The test command is `make ci`. It runs `lint`, `elab`, the model tests, the unit scripts, the top-level cases of both blocks, the proofs and the mutants side by side under one `make -j$(JOBS)`, and then `coverage` once all of them have passed.
Each runner takes the slots of its further jobs from make's job server, so together they stay at `JOBS` slots (default `nproc`), and a failing check does not stop the others.
`.ci/run` installs the Python packages (numpy, pytest, onnx, onnxruntime) into a virtual environment and runs it.
One run of `.ci/run` on a clean clone of commit 987e4fb with an empty HOME passed in 25.9 minutes on the 8-core machine with `JOBS` at its default of 8, beside layouts, the concentrator's synthesis and both sweeps, which ran at low priority: 213 model tests, 14 unit scripts, 83 concentrator and 66 event buffer top-level cases, 10 proofs and 57 mutants killed. The concentrator's RTL has 100.0% of 1,223 lines and 100.0% of 1,235 branches covered with 25 of 25 cover points hit, and the event buffer's 100.0% of 733 lines and 99.8% of 800 branches with 46 of 46. The run took 152 CPU minutes of its own. The later commits change documents only.
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices and Bitwuzla, Verible, and Python 3.11 must be on PATH.

The top-level cases share one pool of `JOBS` slots (default `nproc`), and each case starts as soon as its stimulus and its build are ready.
The 100,000-crossing case (top:fixed_latency_100k) is generated, built and run first, in a build without coverage, while the other cases run with coverage beside it.
For this reason the coverage figures do not include that case.
`make test` runs the unit scripts beside the top-level cases of both blocks in the same way, and unit scripts, proofs and mutants start longest first.

| target | what it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the default build of each block (`make lint-vae` or `make lint-evb` for one block), and a check that every RTL file is unchanged by `verible-verilog-format` with the flags in rtl/lint/verible_format.flags |
| `make elab` | Yosys reads each whole block (the event buffer with its RAM macros as black boxes) and refuses latches, loops, undriven and multiply driven nets (`make elab-vae` or `make elab-evb` for one block) |
| `make test` | model self-tests, unit testbenches and top-level cases of both blocks against their reference models |
| `make formal` | SymbiYosys proofs |
| `make formal-deep` | the two bounded scheduler proofs to 90 cycles, one record lifetime (outside `make ci`, hours per proof) |
| `make mutants` | the mutants of the units that have joined CI |
| `make coverage` | line and branch coverage of the RTL over the top-level cases, and the test plan cover points, for each block |
| `make sweep` | lint, elab and a top-level case for every N_MODULES and N_LANES, or with `BLOCK=evb` for every N_MODULES and EVENTS of the event buffer (outside `make ci`, because it does not fit the CI time aim) |
| `make mutants-equiv` | the eqy proofs of the two mutants recorded as equivalent (outside `make ci`) |
| `make synth` | synthesis for ASAP7 with the OpenROAD flow and timing at 2778 ps (`BLOCK=evb` for the event buffer) |
| `make pnr UNIT=name` | place and route of one unit for ASAP7 with the OpenROAD flow at WC and BC, and its table from syn/pnr_report.py (units: timer_health, input, conv, dense, select, sched, cfg, and the slices sched_ring, sched_tbuf, sched_alloc, sched_format, dense_column, cfg_apb, cfg_swap, cfg_settings, cfg_wbank, cfg_wbank_group, cfg_wbank_set and cfg_wbank_dense, and the event buffer's units evb_ring, evb_store_readout, evb_pack and evb_cfg) |

### Parameter sweep

`make sweep` was last run whole on 2026-12-22 with `JOBS=3` on commit 1e19709, whose RTL, model and sweep cases are those of main (55 min at low priority beside a layout, a synthesis and a CI run).
Every build passed lint, elab and its case (top:sweep_mM_lL).

| build | lint | elab | case | result |
|---|---|---|---|---|
| N_MODULES=1 N_LANES=4 | pass | pass | pass | pass |
| N_MODULES=1 N_LANES=5 | pass | pass | pass | pass |
| N_MODULES=1 N_LANES=6 | pass | pass | pass | pass |
| N_MODULES=1 N_LANES=7 | pass | pass | pass | pass |
| N_MODULES=1 N_LANES=8 | pass | pass | pass | pass |
| N_MODULES=2 N_LANES=4 | pass | pass | pass | pass |
| N_MODULES=2 N_LANES=5 | pass | pass | pass | pass |
| N_MODULES=2 N_LANES=6 | pass | pass | pass | pass |
| N_MODULES=2 N_LANES=7 | pass | pass | pass | pass |
| N_MODULES=2 N_LANES=8 | pass | pass | pass | pass |
| N_MODULES=3 N_LANES=4 | pass | pass | pass | pass |
| N_MODULES=3 N_LANES=5 | pass | pass | pass | pass |
| N_MODULES=3 N_LANES=6 | pass | pass | pass | pass |
| N_MODULES=3 N_LANES=7 | pass | pass | pass | pass |
| N_MODULES=3 N_LANES=8 | pass | pass | pass | pass |

## Measured results

Each figure was measured by the make target in its row on the default build (N_MODULES 3, N_LANES 7) unless the row says otherwise.

| figure | target | measured | make target |
|---|---|---|---|
| fixed records leaving at exactly L, over 100,064 crossings with a BCR, a realignment and a link loss | all | 200,004 checked, 0 off | `make test` (top:fixed_latency_100k) |
| lane utilization while demand exceeds the pool, one module flooding | >= 95% | 100.0% over 201 crossings | `make test` (top:thr_flood) |
| truncations of the other modules under that flood | 0 | 0 | `make test` (top:thr_flood, top:thr_flood_quota) |
| showers with every integer latent within 1 LSB of the float network (10,000 showers, 8.9% of latents at the rails) | >= 99% | 100.0% | `make test` (dv/model test_shower_accuracy) |
| float encoder against onnxruntime, worst relative difference | <= 1e-4 | 0 | `make test` (dv/model test_float_matches_onnxruntime) |
| lane words differing from the model with one upset per crossing and one single-bit weight error per 64 crossings (2,100 upsets, 33 weight errors) | 0 | 0, SEU and SCRUB_FIX counters equal to the injections | `make test` (top:tmr_upsets) |
| longest time between two scrubs of one weight word | < 256 crossings | 145 crossings (one pass every 1,304 cycles, checked through SCRUB_PASS reads) | `make test` (top:tmr_upsets) |
| L from 6 to 16 (default 8), and L changed under traffic, also twice in a row | every record at its L | pass | `make test` (top:enc_latency_6, top:enc_latency_16, top:latency_8_to_6, top:latency_6_to_16, top:latency_two_swaps) |
| encoder rate: three modules through conv (144 MACs per cycle) and dense (256 MACs per cycle) in each nine-cycle crossing | every latent of every module equal to the model | pass | `make test` (top:enc_showers, top:full_scale) |
| top-N with N from 1 to 12 | every record equal to the model | pass, N = 1 and N = 12 among the cover points | `make test` (top:topn), `make coverage` |
| over-committing configuration refused at the swap, old one kept | refused | pass, and `SWAP_STATUS` shows the refusal from the cycle of the swap | `make test` (top:refused_swaps, top:stall_refused_bank, top:swap_status_in_x) |
| double-bit weight error zeroes that crossing's latents and sets an error bit | zero latents, bit set, no other change | pass | `make test` (top:double_bit, top:scrub_double) |
| corner cases: BCR in flight, bank swap while dense holds a crossing, every cell at full scale, quotas changed under flood, a module realigning while the others run | equal to the model | pass | `make test` (top:bcr_in_flight, top:bank_swap_dense, top:full_scale, top:thr_flood_quota, top:link_errors, top:realign_word_cycle) |
| reset in mid-traffic, an APB access in the first cycle after reset ends, and accesses held across a reset, which complete with PSLVERR | equal to the model | pass | `make test` (top:reset_mid_traffic, top:apb_after_reset, top:reset_stalled_access, top:apb_reset_cut) |
| RTL line and branch coverage over the top-level cases (82 cases, top:fixed_latency_100k runs without coverage) | >= 90% | 100.0% of 1,223 lines, 100.0% of 1,235 branches (14 excluded lines, each with its reason in dv/coverage_exclusions.txt) | `make coverage` |
| test plan cover points hit | all | 25 of 25 | `make coverage` |
| mutants killed | 30, at most 2 waived | 27 killed, 2 proved equivalent with eqy (`make mutants-equiv`), 1 waived with its reason (dv/mutants/mutants.tsv) | `make mutants` |
| Verilator -Wall and slang on each shipped build, every waiver with a reason | clean | clean on the default build (one Verilator waiver and one slang flag, each with its reason) and on all 15 sweep builds | `make lint`, `make sweep` |
| latches, combinational loops, undriven and multiply driven nets | none | none on the default build and on all 15 sweep builds | `make elab`, `make sweep` |
| N_MODULES 1 to 3 and N_LANES 4 to 8 | every build passes | 15 of 15 (table under Parameter sweep) | `make sweep` |
| CI run time on a clean clone | half an hour | 25.9 min on the 8-core machine with `JOBS=8` beside layouts, a synthesis and both sweeps at low priority, 152 CPU minutes, so about an hour and a quarter on two cores (`weakness:ci-two-cores`) | `.ci/run` (`make ci`) |
| setup slack at 2778 ps, slow corner (WC) | >= 0 | +320.2 ps, 0 failing endpoints, worst from the strobe port register through the timer's phase multiplexer into the formatter's lane registers and the allocator's DRR registers in u_sched; +519.5 ps from the inputs | `make synth` |
| hold slack at the fast corner (BC), before clock-tree synthesis | >= 0 | +16.7 ps | `make synth` |
| triplicated registers that keep their three copies | all | 284 of 284 (11,743 flops per copy) | `make synth` |
| synthesized netlist against the model in one top-level case, in Icarus with the ASAP7 cell models | pass | gate:case_topn passes with the flops started at 0 or 1; with the flops at X it fails (`gate:case_topn_x`) | `make pnr UNIT=gate` |
| synthesized netlist started from X leaves reset with every control output known and the lanes at zero | pass | gate:reset_held and gate:reset_random pass | `make pnr UNIT=gate` |
| worst setup and hold slack at 2778 ps at WC and BC, each unit or slice laid out | >= 0 | met in all 15 runs in the table under Layout, one per unit or slice; sched_alloc missed it in two earlier runs with a former wrapper | `make pnr UNIT=name` |
| unrouted nets and router DRC violations, each unit or slice laid out | 0 | 0 unrouted and 0 DRC in all 15 | `make pnr UNIT=name` |
| units laid out and passing | all seven | timer with health, input, conv and select whole, dense by its latent-column slice, sched by its four slices (sched_ring, sched_tbuf, sched_alloc, sched_format), cfg by cfg_apb, cfg_settings, cfg_swap, cfg_wbank_group, cfg_wbank_set and cfg_wbank_dense; some logic of dense, sched and cfg is in no slice (`weakness:pnr-slices`) | `make pnr` |
| proofs | all pass, depth stated | 7 pass: tmr_voter, bank_swap, sched_slots, sched_guarantee and sched_scan complete by k-induction; sched_region and sched_words complete with four descriptor slots and bounded at 27 and 36 cycles with sixteen (see [Proofs](doc/formal.rst) and `weakness:bounded-proofs`); `make formal-deep` to 90 cycles did not finish | `make formal` |

The `make synth` rows come from a run with the eight units kept as hierarchy on commit 76865ee, whose RTL and syn/ files are those of main (713,731 cells, 94,081 flops, 96,415 um2, 1 h 10 min for the whole target on 2026-12-22 beside three layouts, the sweeps and test runs).
The worst setup paths run from the strobe port register through the timer's phase into the formatter's lane registers and the allocator's DRR registers, because the allocator's scan and counts are built as trees. A run on commit d0738cd, before that change, met setup by only +4.0 ps on the path into the allocator scan (`weakness:timing-margin`).

| unit | cells | area (um2) | flops | triplicated flops | worst setup slack at WC (ps) | worst hold slack at BC (ps) |
|---|---|---|---|---|---|---|
| u_timer | 794 | 125.2 | 168 | 168 | +1454.8 | +55.2 |
| u_input | 66,799 | 9,580.5 | 11,215 | 987 | +519.5 | +29.8 |
| u_conv | 54,398 | 7,210.6 | 4,625 | 1,005 | +1560.6 | +16.7 |
| u_dense | 100,016 | 12,925.4 | 7,010 | 1,206 | +1372.8 | +16.7 |
| u_select | 19,735 | 2,902.2 | 3,332 | 1,365 | +1394.6 | +16.7 |
| u_sched | 281,338 | 37,915.8 | 40,978 | 21,210 | +320.2 | +30.8 |
| u_cfg | 185,945 | 24,965.9 | 25,532 | 8,067 | +1107.1 | +31.0 |
| u_health | 4,684 | 785.3 | 1,215 | 1,215 | +736.2 | +46.1 |
| top level | 22 | 3.7 | 6 | 6 | +965.3 | +27.8 |

The gate-level checks were last run on 2026-12-22 on the 713,731-cell netlist of the `make synth` run on commit 76865ee, the netlist of this release, by dv/gate/run_gate.py (the script of `make gate` and `make pnr UNIT=gate`) with one job at a time beside a layout (27 min, 8.3 GB peak in the Icarus builds). In Icarus the netlist leaves reset from X with every control output known and the lanes at zero, with the inputs held and with random inputs (gate:reset_held, gate:reset_random, 200 cycles after reset each). It passes the `topn` top-level case against the reference model with its flops started at 0 or 1 (gate:case_topn, 240 crossings, 1,680 lane words and 211 APB results and completion cycles, 19 min of simulation). With the flops started at X the case fails on a BX bit that the three-valued simulation cannot resolve (`gate:case_topn_x` under Known issues).

Sched, dense and cfg are too large to lay out whole on this machine, so the whole units will not be laid out, and each is covered by slices instead.
Their cell and flop counts come from the synthesis step of `make pnr UNIT=name`, which synthesizes the slice alone and flat. The counts of sched_ring, cfg_apb and cfg_swap come from their runs under Layout on the RTL of this release. The whole-unit counts come from that step on commit 22136b5, before later changes to the RTL of sched and cfg.

| unit (whole, cells) | slice | top and parameters | cells | flops |
|---|---|---|---|---|
| sched (88,330 at N_MODULES 1, N_LANES 4) | sched_ring | vae_ring, N_MODULES 1 | 34,191 | 6,499 |
| | sched_tbuf | vae_tbuf, N_MODULES 1 | 30,586 | 6,937 |
| | sched_alloc | vae_alloc_slice (syn/vae_alloc_slice.sv), N_MODULES 1, N_LANES 4, vae_alloc behind its queue registers, which are loaded through a narrow port | 31,563 | 2,766 |
| | sched_format | vae_format, N_MODULES 1, N_LANES 4 | 8,039 | 556 |
| dense (100,025) | dense_column | vae_dense_slice (syn/vae_dense_slice.sv), COLUMN 0, one latent column of vae_dense | 10,545 | 1,820 |
| cfg (181,623 at N_MODULES 1, N_LANES 4) | cfg_apb | vae_apb, N_MODULES 1, N_LANES 4 | 2,935 | 185 |
| | cfg_swap | vae_swap, N_MODULES 1, N_LANES 4 | 320 | 63 |
| | cfg_settings | vae_mod_settings, MODULE_INDEX 0, N_LANES 4 | 8,789 | 2,538 |
| | cfg_wbank | vae_wbank, both weight banks, too large to lay out | 124,739 | 17,529 |
| | cfg_wbank_group | vae_wbank_words, BASE 0, WORDS 48, one of the six groups of 48 dense slice words | 17,233 | 1,872 |
| | cfg_wbank_set | vae_wbank_set, the conv, bias and shift words of one bank with their decoders | 10,934 | 1,297 |
| | cfg_wbank_dense | vae_wbank_dense_slice (syn/vae_wbank_dense_slice.sv), the dense slice read behind one group of 48 bank words that is written through one codeword port, utilization 30% | 22,843 | 5,330 |

sched_alloc meets setup with +672.7 ps at WC and hold with +32.7 ps at BC before layout (OpenSTA run by hand on the netlist of the synthesis step of `make pnr UNIT=sched_alloc`, ideal clock), and 96 input bits reach its queue registers. The wrapper before it fed the 1,258 queue register bits straight from ports (28,166 cells, +623.3 ps and +13.7 ps), and the first two sched_alloc runs under Layout used that wrapper. cfg_wbank_dense counted 14,192 cells and 3,458 flops without its wrapper. OpenSTA on the netlist of the synthesis step of the new wrapper (run by hand, ideal clock) gives +1,493.0 ps setup at WC and +17.2 ps hold at BC, and only the 48 bits of the write port reach flops from inputs. The runs of each slice are described under Layout.

### Layout

Each run below is one `make pnr UNIT=name`, run on 2026-12-21 or 2026-12-22, with slack at 2778 ps from the flow's final reports as printed by syn/pnr_report.py.
The reset is timed like any other input in every run.
A unit laid out alone sees its inputs launched from an ideal clock edge while its own flops sit behind the clock tree, so the hold repair adds buffers on inputs that feed flops directly, and syn/pnr_hold.tcl lets it add up to 60% new buffers instead of the default 20%.

| unit | top and parameters | commit | cells (synthesis / layout) | area (um2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | unrouted | DRC | hold buffers | time | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| timer_health | vae_timer_health, N_MODULES 3 | d0738cd | 5,554 / 6,266 | 998.0 | 44.0% | +457.9 / +788.2 | +39.4 / +18.8 | 0 | 0 | 41 | 35 min | pass |
| dense_column | vae_dense_slice, COLUMN 0 | 84fdda1 | 10,545 / 13,185 | 1,826.2 | 46.3% | +909.3 / +992.2 | +35.3 / +8.0 | 0 | 0 | 2,416 | 43 min | pass |
| sched_format | vae_format, N_MODULES 1, N_LANES 4 | 84fdda1 | 8,039 / 9,498 | 1,060.3 | 45.8% | +821.0 / +1,370.7 | +23.1 / +13.7 | 0 | 0 | 1,339 | 43 min | pass |
| cfg_settings | vae_mod_settings, MODULE_INDEX 0, N_LANES 4 | 84fdda1 | 8,789 / 9,598 | 1,686.4 | 43.3% | +461.8 / +739.9 | +54.9 / +20.8 | 0 | 0 | 215 | 46 min | pass |
| select | vae_select | copy of 3a0e8d8, select logic as now | 19,995 / 22,077 | 3,174.1 | 43.3% | +968.5 / +1,457.9 | +32.6 / +2.7 | 0 | 0 | 2,221 | 2 h 29 min of flow steps, 8.0 GB peak | pass |
| cfg_apb | vae_apb, N_MODULES 1, N_LANES 4, utilization 30% | 9c742d4 | 2,935 / 3,979 | 423.2 | 37.6% | +575.0 / +840.8 | +4.1 / +9.8 | 0 | 0 | 9 | 30 min with two threads beside three layouts and a synthesis, 2.0 GB peak | pass |
| cfg_swap | vae_swap, N_MODULES 1, N_LANES 4 | 9c742d4 | 320 / 381 | 54.4 | 45.7% | +738.0 / +916.5 | +0.7 / +9.9 | 0 | 0 | 6 | 4 min with one thread | pass |
| input | vae_input, N_MODULES 1 | 1ef9629 | 36,554 / 40,495 | 5,367.6 | 43.7% | +31.0 / +1,024.5 | +78.0 / +26.1 | 0 | 0 | 4,734 | 1 h 37 min, 12.1 GB peak | pass |
| sched_ring | vae_ring, N_MODULES 1 | 76865ee | 34,191 / 36,891 | 5,326.4 | 43.4% | +9.4 / +481.4 | +109.8 / +42.9 | 0 | 0 | 4,498 | 1 h 36 min with four threads beside three layouts, two syntheses and test runs, 12.6 GB peak in detailed routing | pass |
| conv | vae_conv | 1f1ec9e | 55,260 / 66,087 | 8,237.2 | 45.3% | +518.3 / +1,210.9 | +36.5 / +5.3 | 0 | 0 | 11,591 | 2 h 47 min with six threads, 18.5 GB peak in detailed routing | pass |
| sched_tbuf | vae_tbuf, N_MODULES 1 | 7cc1ffd | 30,586 / 34,943 | 5,228.4 | 44.4% | +76.9 / +608.0 | +83.9 / +31.4 | 0 | 0 | 3,992 | 2 h 08 min with four threads beside a layout, a synthesis and the sweep, 11.9 GB peak in detailed routing | pass |
| cfg_wbank_set | vae_wbank_set, the conv, bias and shift words of one bank | 7cc1ffd | 10,934 / 10,552 | 1,541.9 | 40.5% | +233.4 / +673.5 | +56.2 / +21.5 | 0 | 0 | 215 | 1 h 58 min with two threads beside two layouts, a synthesis and the sweep, 4.5 GB peak | pass |
| cfg_wbank_dense | vae_wbank_dense_slice (syn/vae_wbank_dense_slice.sv), utilization 30% | b2b91ab | 22,843 / 24,905 | 4,209.5 | 32.4% | +1,182.4 / +1,534.3 | +38.8 / +6.9 | 0 | 0 | 655 | 1 h 44 min of flow steps over two starts, the second from global routing with three threads, 10.5 GB peak in detailed routing | pass |
| cfg_wbank_group | vae_wbank_words, BASE 0, WORDS 48 | 5e6b6db | 17,233 / 16,565 | 2,150.7 | 40.4% | +103.0 / +536.9 | +64.0 / +25.9 | 0 | 0 | 558 | 1 h 26 min for the third start, from global routing with four threads, 7.1 GB peak | pass |
| sched_alloc | vae_alloc_slice (syn/vae_alloc_slice.sv), N_MODULES 1, N_LANES 4 | 8c32017 | 31,563 / 31,386 | 3,864.6 | 41.0% | +249.5 / +760.3 | +84.6 / +31.7 | 0 | 0 | 1,319 | 1 h 13 min with four threads beside test runs, a synthesis and gate-level simulations, 10.2 GB peak in detailed routing | pass |

The first cfg_apb run stopped in I/O placement because its 1,410 ports outnumbered the pin sites of a die at 40% utilization, so cfg_apb is laid out at 30%.
The first dense_column run stopped in clock-tree synthesis, where the hold repair reached the default buffer limit with 1,025 endpoints still failing, and that led to syn/pnr_hold.tcl.
The select run was stopped twice in detailed routing, once at the end of a session and once by the kernel's out-of-memory killer while a synthesis and a gate-level simulation ran beside it, and its third start went on from global routing. It was laid out on a copy of commit 3a0e8d8 with the changes of that time, whose select logic, package and shared modules used by select are the same as in this release. Three select assertions have since been disabled in reset, which synthesis does not read.
For every run in the table, `git diff` from its commit to this release shows no change in the RTL files of its unit, apart from those select assertions.
sched_ring, cfg_apb and cfg_swap were laid out again on the RTL of this release and passed in their first starts. sched_ring's worst setup path at WC, +9.4 ps, runs from the input `i_enc_tag` to the output `o_fixed_discard` through the replacement compare and the sum of both kinds of discard, so it is a port-to-port path timed against the SDC's budgets on each side, and it is where the ring is tightest. sched_ring's 4,498 hold buffers are counted by instance name in its final netlist, because the buffer count in the flow's log of the hold repair restarts during the repair and ends at 7.
cfg_wbank_set was started twice before and stopped by hand in detailed routing each time to free memory, and its third start passed.
sched_tbuf passed in its first start.
sched_alloc did not pass in its first two runs, on commits 7cc1ffd and b054711 with the former wrapper. The first, at 40% utilization and density 0.55 and resumed after a stop by hand in global routing, passed clock-tree synthesis with setup met by +147.2 ps and 15,518 hold buffers (31.4% new), nearly all on the paths from input ports into the wrapper's queue registers. Global routing then stopped with overflow on every layer after 30 iterations (7,334 in all, at most 30 horizontal and 28 vertical). The second, at 30% and density 0.40, stopped in clock-tree synthesis when the hold repair reached its buffer limit with 17,904 buffers and -47.5 ps left on the same paths. The wrapper now loads those registers through a narrow port (commit 1a3b7d0). With it the third run, at the default 40% and density 0.55, passed in its first start on a clean copy of commit 8c32017, whose vae_alloc and wrapper are those of commit 1a3b7d0, with 1,319 hold buffers and 0 violations after the fifth detailed-routing iteration. A run of this wrapper started in the session before was cut off in detailed routing by a machine restart and has no result.
cfg_wbank_dense passed in its fifth start with its present wrapper, which went on from the global routing of the fourth. Its design files are unchanged since commit b2b91ab.
cfg_wbank_group passed in its third start on 2026-12-21, which went on from the global routing of the second with four threads. Its first start was stopped by hand in detailed routing to free memory, and its second was still in detailed routing at the end of the session before, with 629 violations at 80% of its fourth detailed-routing iteration. The third went from 6,125 violations after the first iteration to none after the seventh. Its RTL file, rtl/cfg/vae_wbank_words.sv, is unchanged since commit 5e6b6db.

cfg_wbank_dense stopped in clock-tree synthesis in its first two runs (commits eda8386 and 542ebc9), because its 1,872 codeword bits ran from ports straight into flops, while the SDC launches every input from the ideal clock edge and the flops sit about 300 ps down the clock tree. The hold repair reached its limit of 60% new buffers with 11,384 buffers and -119.7 ps left in the first run, and with 12,966 buffers and -121.8 ps in the second, where the wrapper registered the codewords in front. The wrapper syn/vae_wbank_dense_slice.sv now holds one group of 48 bank words (vae_wbank_words), written through one codeword port, in front of the slice read, as the banks do in the design, so only 48 bits of the write port reach flops from inputs (22,843 cells). Four starts with this wrapper were stopped by hand to free memory, the fourth after clock-tree synthesis with 655 hold buffers and global routing.

vae_alloc builds its counts and word sums as balanced trees, because the first timing check of the sched_alloc slice failed setup by -496.1 ps on a truncation count that added 33 terms in one chain and a scan about 2.2 ns deep. eqy, run by hand with the registers matched by name, proves the new allocator equal to the old one at N_MODULES 1 with N_LANES 4 and at N_MODULES 3 with N_LANES 7.

## Event buffer

The event buffer (`vae_evb_top`, file list rtl/evb.f) is a second block in this repository and is used on its own.
It keeps the full-resolution cell codes of every module for the level-1 trigger latency, and on a level-1 accept (L1A) it copies the accepted crossing into an event store as one zero-suppressed packet with a CRC-32 trailer.
The stored packets leave in L1A order on a 32-bit stream with valid, ready and last.
It has its own links, timer, APB port and counters, and it shares the concentrator's timer, aligner, triplicated register, voter, SECDED encoder and decoder and frame format, which are unchanged.

```
 i_mod_valid / i_mod_data (x N_MODULES)        i_l1a
        |                                        |
 +------v-------+   rows    +--------------+   +--v-------------+
 | vae_evb_input|---------->| vae_evb_ring | <-| vae_evb_trigger| event counter, misses,
 | aligners,    |           | 512 crossings|   | descriptor     | o_busy
 | capture and  |           | 9 macros     |   | queue          |
 | write regs   |           +------+-------+   +--+----------+--+
 +--------------+                  | checked rows   | copy     ^ done, free
                            +------v-------+       |          |
                            | vae_evb_pack |<------+          |
                            | zero suppress|------------------+
                            | pack, CRC-32 |
                            +------+-------+
                                   | rows of ten words
                            +------v-------+      +-----------------+
                            | vae_evb_store|----->| vae_evb_readout | read-ahead buffer,
                            | 2 macros     |      |                 | skid register
                            +--------------+      +--------+--------+
                                                           |
                                     o_ro_data / o_ro_valid / o_ro_last, i_ro_ready

 APB <--> vae_evb_cfg (registers, triplicated shadow and active settings, apply, counters, o_irq)
 vae_timer (crossing timer locked to i_bx_strobe), vae_ram_1rw (one-port RAM wrapper)
```

- One aligner per module, with a capture register and a write register per module, so a frame that completes while its row is still being written never mixes with the next one.
- A latency ring of 512 crossings in nine one-port SECDED macros (fakeram7_2048x39 in synthesis), written in phases 0 to 3 with the tag word last, read in phases 4 to 8, with module delays 0 to 6, a tag and start check per row and single-bit correction. A relock that cuts a row write marks the row's tag word, so a cut row is never mixed with words of an earlier run.
- L1A latency 8 to 500 crossings, a 24-bit event counter, misses counted and reported in the next header, L1A errors counted, and `o_busy` at a programmable store occupancy.
- One event copied per crossing on its own cycle count, through one zero-suppression pipeline that takes the modules in successive cycles, with the settings of one crossing: off, raw or zero-suppressed (code above a per-cell threshold) per module, 7-bit codes packed continuously, a CRC-32 computed by the copy and stored with the packet, and a header-only packet when a relock cuts the copy.
- An event store of two one-port macros (fakeram7_256x256 in synthesis), each row of which holds five SECDED words of a ten-word store row, for EVENTS packets of up to 45 words, and a readout that takes framing and length from the triplicated descriptor, sends a double-bit word as zero and sends a word in every ready cycle while a second packet is stored behind the one being sent.
- Shadow settings with an apply command at a crossing boundary, triplicated control state, counters and an interrupt.
- Parameters N_MODULES (1 to 3, default 3) and EVENTS (4, 8, 16 or 32, default 32).

The ports, registers, packet format and timing are specified in the [event buffer interface specification](doc/evb_interface.rst), the register header is [sw/vae_evb_regs.h](sw/vae_evb_regs.h), and the cases and testbench are described in [event buffer verification](doc/evb_verification.rst).
`make ci` runs the event buffer's lint, elab, unit scripts, top-level cases, proofs, mutants and coverage beside the concentrator's.
`make synth BLOCK=evb` synthesizes it with its macros in build/synth_evb.

### Shared register modules

The event buffer's APB handshake, counters, interrupt status and apply request are built from four modules in rtl/common, which a later block with its own register map can use as they are.
Each keeps its state in vae_tmr_reg instances and gives one mismatch output for the block's SEU counter.
The concentrator keeps its own versions in vae_apb and vae_health, which have not been moved onto them.

| module | parameters | the block gives | the block gets |
|---|---|---|---|
| vae_apb_completer | DECODE_W, ADDR_W, DATA_W | the APB inputs, its decode word, a decode error and the read word in the setup phase, and a stall and a write refusal in the access phase | PREADY, PSLVERR, PRDATA, the held decode word and the write strobe |
| vae_ctr_bank | COUNTERS, COUNTER_W, STEP_W | an increment per counter and the clear | the saturating counts |
| vae_status_bank | STATUS_W, STATUS_MASK | the set bits, the write-one-to-clear bits and the enable write | the status and enable words and `o_irq` |
| vae_apply_control | LEAD | the apply strobe and the boundary | the load strobe, the pending flag and the stall of shadow writes |

- A read and a transfer with a decode error complete in their first access cycle. A write without a decode error waits while the block holds the stall, and ends with PSLVERR if the block refuses it.
- PRDATA is sampled in the setup phase and reads zero after a decode error.
- An access phase with no transfer behind it, because a reset cut the transfer or fell in its setup phase, completes with PSLVERR and PRDATA zero once PREADY is back.
- A status bit that is set and cleared in the same cycle stays set. Only the bits of STATUS_MASK are stored.
- `o_irq` follows the status and enable words of the cycle before and is low in the first cycle after reset.
- The load comes at the first boundary that is at least LEAD cycles after the cycle of the apply strobe.

### Event buffer results

Each figure was measured by the make target in its row on the default build (N_MODULES 3, EVENTS 32) unless the row says otherwise.

| figure | target | measured | make target |
|---|---|---|---|
| every valid L1A gives one packet in L1A order or one counted miss reported in the next header, over 100,000 crossings with L1As at 1 in 40 crossings on average, bursts past the store depth, random backpressure with long stalls, a BCR, a link loss, a realignment and an L1_LATENCY change | all | 2,675 packets and 5 misses for 2,680 valid L1As (39 L1A errors), every packet equal to the model and every gap in the event numbers equal to the next header's miss field | `make test` (evb:long_100k) |
| packets equal to the bit-exact model, every CRC checked by the testbench receiver | all | 26,870 packets in 66 cases equal to the model word for word, each at its first-word cycle, 20,039 APB results, and `o_irq` compared in every cycle | `make test` (every evb case) |
| cycles carrying a word while ready is high and a packet is stored | >= 95% | 99.9% (34,265 of 34,285 cycles) in evb:long_100k, with L1As at 1 in 40 crossings on average and bursts past the store depth, and ready low for a random 0 to 60% of cycles, or for 20 to 200 crossings at a time in about one stretch in ten; 100.0% in evb:l1a_flood, with an L1A in every crossing while ready is low until the store is full, and ready high for the drain | `make test` (evb:long_100k, evb:l1a_flood) |
| sampled L1A to the first header word, empty store, ready high | at most 45 cycles, exact figure in the specification | 37 cycles for a 45-word packet (the specification's P1 + 23 + R), and every first word of every case at the cycle the model gives | `make test` (evb:packet_sizes, every evb case) |
| packets differing from the model with one TMR upset per crossing and one single-bit RAM error per 64 crossings over the ring and the store | 0 | 0 of 326 packets, with 2,980 upsets and 46 RAM errors over 3,020 crossings | `make test` (evb:upsets) |
| double-bit errors in ring words, the BX word and stored words (header, length and trailer included) | the flags and zero words of the specification and nothing else | pass, the receiver's CRC check fails exactly on the packets with a zeroed word | `make test` (evb:ram_errors) |
| unit testbenches (ring with input and timer, trigger, copy, store with readout, registers) | pass | 5 of 5 | `make test` |
| proofs: queue order, accepted plus missed equals valid, the copy reads the right row, no read before the copy is complete, the stream holds while stalled | all pass, depth stated | 3 proofs with 4 tasks pass, all complete at small sizes ([Proofs](doc/formal.rst)) | `make formal` |
| mutants of the event buffer's units, drawn with the script over its units, half in control logic | 30, at most 2 waived | 30 drawn (M32 to M61 in dv/mutants/mutants.tsv, 16 in control logic), 30 killed by their unit scripts, none waived | `make mutants` |
| RTL line and branch coverage over the event buffer's cases (evb:long_100k runs without coverage) | >= 90% | 100.0% of 733 lines, 99.8% of 800 branches (28 excluded lines, 26 of them in constant functions and 2 unreachable array-bound clamps, each with its reason in dv/coverage_exclusions.txt); the two branches not taken are the saturation of the shared aligner's good-frame streak, which the concentrator's cases take, and the `if` of the early return in the copy's near_count function (vae_evb_pack.sv line 74), whose line is counted as hit, which was not looked into further | `make coverage` |
| test plan cover points hit | all | 46 of 46 | `make coverage` |
| setup slack at 2778 ps at WC, before placement | >= 0 | +649.6 ps, 0 failing endpoints, worst from `i_mod_data` into the input unit's capture registers | `make synth BLOCK=evb` |
| hold slack at BC, before clock-tree synthesis | >= 0 after layout | -20.9 ps on 320 endpoints, all of them data pins of the store macros driven straight from the copy's store port flops; closed in the layout of the store (+7.8 ps at BC in evb_store_readout under Layout) | `make synth BLOCK=evb`, `make pnr UNIT=evb_store_readout` |
| synthesized netlist in Icarus with the ASAP7 cell models and behavioural models of the RAM macros: reset from X with every control output known and `o_ro_data` at zero, and one top-level case against the model | pass | gate:evb_reset_held and gate:evb_reset_random pass; gate:evb_case_l1a_flood passes with the flops started at 0 or 1 and gate:evb_case_l1a_flood_x with them at X, each with 47 packets equal word for word, every CRC checked, and 28 APB results and completion cycles | `make gate BLOCK=evb` |
| layout of the whole block with its macros at 360 MHz, every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | pass | the whole block is past what this machine can route, so four units are laid out at N_MODULES 1 and EVENTS 4 (`target:evb-layout`): evb_ring and evb_store_readout pass with all five macros, and evb_pack and evb_cfg pass; table under Event buffer layout | `make pnr UNIT=name` |

`make synth BLOCK=evb` was last run on commit 04c3b41, whose RTL is the RTL of the event buffer on main (18 min for the target beside three layouts and test runs): 137,181 cells, 25,840 flops, 11 macros and 56,330 um2, with 165 of 165 triplicated registers keeping their three copies.
The closure changes took it down from the 168,360 cells, 31,644 flops, 19 macros and 89,053 um2 of the run on commit 6030f48, before them. The store went from ten fakeram7_2048x39 macros (33,941 um2 for u_store) to two fakeram7_256x256 (5,910 um2), and the copy's one shared zero-suppression pipeline took u_pack from 92,932 cells and 16,852 flops to 61,784 cells and 11,048 flops.
Setup is met with +649.6 ps at WC and no failing endpoint. Before clock-tree synthesis, hold at BC fails by -20.9 ps on 320 endpoints, the 32 data bits of each of the ten words of a store row, whose macro pins are driven straight from the copy's store port flops and ask for 50 ps of hold. The layout of the store closes them with the flow's hold repair (evb_store_readout under Layout below).

| unit | cells | area (um2) | flops | macros | triplicated flops | worst setup slack at WC (ps) | worst hold slack at BC (ps) |
|---|---|---|---|---|---|---|---|
| u_timer | 815 | 127.5 | 168 | 0 | 168 | +1687.0 | +53.5 |
| u_input | 11,197 | 1,978.2 | 3,234 | 0 | 270 | +649.6 | +30.8 |
| u_ring | 13,372 | 32,017.0 | 1,867 | 9 | 657 | +1405.8 | +22.2 |
| u_trigger | 4,561 | 732.2 | 1,068 | 0 | 1,068 | +1518.6 | +27.8 |
| u_pack | 61,784 | 9,219.2 | 11,048 | 0 | 6,549 | +1555.8 | +29.0 |
| u_store | 3,024 | 5,910.2 | 0 | 2 | 0 | +1662.7 | -20.9 |
| u_readout | 8,784 | 1,064.0 | 863 | 0 | 159 | +1522.2 | +31.0 |
| u_cfg | 33,628 | 5,278.2 | 7,586 | 0 | 7,554 | +1008.9 | +36.5 |
| top level | 16 | 3.4 | 6 | 0 | 6 | +960.3 | +27.8 |

`make gate BLOCK=evb` was last run on 2026-12-22 on the netlist of the `make synth BLOCK=evb` run on commit 04c3b41, whose RTL is the event buffer's RTL on main, with the testbench of that commit (15 min for the target at low priority beside three layouts and test runs, 1.8 GB peak per process in the Icarus build of the case testbench). That synthesis run wrote its netlist and then stopped on the hold check of its report, which the layout of the store closes.
The PDK's Verilog views of fakeram7_2048x39 and fakeram7_256x256 write the OR of the new word and the old one, so dv/gate/vae_gate_ram.sv takes their place in these checks.
It has each macro's pins, gives the word in the cycle after its read, writes the whole word, starts with random contents and gives random data after a cycle without a read, as the RTL model of vae_ram_1rw does.
From a start with every flop at X the netlist leaves reset with every control output known, `o_ro_valid` low and `o_ro_data` at zero, with the inputs held and with random inputs (gate:evb_reset_held, gate:evb_reset_random, 200 cycles after reset each), and none of the 11 macros sees an unknown enable, write enable or address after reset.
It passes the `l1a_flood` case against the reference model with its flops started at 0 or 1 (gate:evb_case_l1a_flood, 12 min of simulation) and with them at X (gate:evb_case_l1a_flood_x, 11 min), with `o_irq` compared in every cycle.
That case has raw and zero-suppressed modules, an L1A in every crossing while `i_ro_ready` is low until the store is full and past it, then a drain under random backpressure, and the testbench compared 47 packets word for word with every CRC checked, 28 APB results and completion cycles and 123 `o_irq` and `o_busy` levels in each run.
Other cases were run by hand only on earlier netlists (`weakness:evb-gate`), and no routed netlist has been simulated.

### Event buffer parameter sweep

`make sweep BLOCK=evb` was run on 2026-12-22 with `JOBS=3` on commit 68d9111, whose RTL and sweep cases are those of main (23 min at low priority beside layouts, a synthesis and a CI run).
Every build passed lint, elab and its case (evb:sweep_mM_eE), which has raw and zero-suppressed modules, a burst of L1As past the store depth on a stalled stream, random backpressure, one upset, one single-bit store error and the counters read.

| build | lint | elab | case | result |
|---|---|---|---|---|
| N_MODULES=1 EVENTS=4 | pass | pass | pass | pass |
| N_MODULES=1 EVENTS=8 | pass | pass | pass | pass |
| N_MODULES=1 EVENTS=16 | pass | pass | pass | pass |
| N_MODULES=1 EVENTS=32 | pass | pass | pass | pass |
| N_MODULES=2 EVENTS=4 | pass | pass | pass | pass |
| N_MODULES=2 EVENTS=8 | pass | pass | pass | pass |
| N_MODULES=2 EVENTS=16 | pass | pass | pass | pass |
| N_MODULES=2 EVENTS=32 | pass | pass | pass | pass |
| N_MODULES=3 EVENTS=4 | pass | pass | pass | pass |
| N_MODULES=3 EVENTS=8 | pass | pass | pass | pass |
| N_MODULES=3 EVENTS=16 | pass | pass | pass | pass |
| N_MODULES=3 EVENTS=32 | pass | pass | pass | pass |

### Event buffer layout

The whole event buffer is past what this machine can route, at its default size and still at its smallest, N_MODULES 1 and EVENTS 4, where the flow's synthesis step counts 78,790 cells on commit 2b59a10 (41,027 of them in the copy).
`make pnr` therefore lays out four of its units at that size, from the same config.mk and SDC as the concentrator's units, and between them they hold all five macros and the large logic.
The input unit (3,765 cells at that size), the trigger (1,934), the timer (829) and the top level are in no layout, and a path between two units is timed only against the SDC's port budgets on each side (`target:evb-layout`).
The flow's macro placer places the macros with the 2 um halo of config.mk, and the platform's power grid straps each macro on M4 and M5.
The hold repair keeps 30 ps to spare in these runs (HOLD_SLACK_MARGIN in syn/config.mk), because the first ring run lost 15 ps of its repaired hold in routing on an input path into a macro data pin.

| unit | top and parameters | commit | cells (synthesis / layout) | area (um2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | unrouted | DRC | hold buffers | time | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| evb_ring | vae_evb_ring, N_MODULES 1, its three fakeram7_2048x39, utilization 25% | b5ae86e | 6,004 / 11,587 | 11,466.5 | 26.0% | +5.2 / +1,042.7 | +83.2 / +10.9 | 0 | 0 | 5,181 | 2 h 02 min from clock-tree synthesis | pass |
| evb_store_readout | vae_evb_store_readout (syn/vae_evb_store_readout.sv), EVENTS 4, the store with its two fakeram7_256x256 beside the readout | b834038 | 11,781 / 15,516 | 7,364.2 | 41.8% | +280.1 / +737.7 | +81.7 / +7.8 | 0 | 0 | 3,861 | 1 h 20 min | pass |
| evb_cfg | vae_evb_cfg, N_MODULES 1, EVENTS 4 | 9c742d4 | 13,219 / 14,066 | 2,245.2 | 42.8% | +275.9 / +665.6 | +91.6 / +34.4 | 0 | 0 | 797 | 48 min with four threads beside two layouts, two syntheses and test runs, 6.1 GB peak in detailed routing | pass |
| evb_pack | vae_evb_pack, N_MODULES 1 | 0166c62 | 38,311 / 52,187 | 7,021.4 | 48.4% | +528.0 / +1,297.8 | +76.1 / +24.4 | 0 | 0 | 14,653 | 1 h 07 min with eight threads, 17.5 GB peak in detailed routing | pass |

The ring's RTL is unchanged since commit b5ae86e, apart from its RAM wrapper, which now reaches the same fakeram7_2048x39 through one more level of generate hierarchy. The RTL of the other three units is that of the event buffer on main, evb_cfg's with the PSLVERR change of release 1.2, and evb_pack and evb_cfg were laid out on it.
The first evb_ring run, without the hold margin, routed with 0 unrouted nets and 0 DRC violations and met setup (+178.5 ps at WC, +1,119.5 at BC), but missed hold at BC by -15.0 ps on an input path from `i_row` into a macro data pin, after the repair before routing had met it. The second run went on from its placement with the margin and passes. Its worst setup path, from the input `i_crossing` to a macro address pin, meets WC by only +5.2 ps, so the ring's port budget from the timer is where a whole-block layout would be tight.
evb_store_readout ran before the margin was set and passed in its first start. Its 320 store macro data pins, which miss hold by -20.9 ps before clock-tree synthesis in `make synth BLOCK=evb`, meet it after the flow's hold repair. In this unit they are fed from its input ports through the SECDED encoders, where the block feeds them from the copy's store port flops.
evb_cfg passed in its first start on the RTL of release 1.2, and its detailed routing went from 3,014 violations after the first iteration to none. Its earlier run, on commit 1724a55, was still in detailed routing when that session ended.
evb_pack passed in its second start, on the RTL of release 1.2, whose copy is that of commit e13febe, with the machine otherwise idle. Its detailed routing went from 17,056 violations after the first iteration to none. The first start, on commit e13febe beside four other runs with four threads, was still in detailed routing when that session ended.

## Known issues

The list is in [Known issues](doc/known_issues.rst).
