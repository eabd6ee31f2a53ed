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
- Settings and weight-bank swaps only at crossing boundaries, with an over-commit check.
- Triplicated control state with voting and refresh, SECDED weight banks with a scrubber, counters, a latency watchdog and an interrupt.
- Parameters N_MODULES (1 to 3, default 3) and N_LANES (4 to 8, default 7).

The ports and registers are specified in [doc/interface.rst](doc/interface.rst), and the C register header is [sw/vae_regs.h](sw/vae_regs.h).

## Running

The test command is `make ci`, which runs `lint`, `elab`, `test`, `formal`, `mutants` and `coverage`.
`.ci/run` installs the Python packages (numpy, pytest, onnx, onnxruntime) into a virtual environment and runs it. One run took 37 minutes on 8 cores, a little over the half-hour aim, most of it in the 100,000-crossing case under coverage and in the mutants.
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices, and Python 3.11 must be on PATH.

| target | what it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the default build |
| `make elab` | Yosys reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | model self-tests, unit testbenches and top-level cases against the reference model |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutants of the units that have joined CI |
| `make coverage` | line and branch coverage of the RTL over the top-level cases |
| `make sweep` | lint, elab and a top-level case for every N_MODULES and N_LANES (outside `make ci`, because it does not fit the CI time aim) |
| `make mutants-equiv` | the eqy proofs of the two mutants recorded as equivalent (outside `make ci`) |
| `make synth` | synthesis for ASAP7 with the OpenROAD flow and timing at 2778 ps |

## Measured results

Each figure was measured by the make target in its row on the default build (N_MODULES 3, N_LANES 7) unless the row says otherwise.

| figure | target | measured | make target |
|---|---|---|---|
| fixed records leaving at exactly L, over 100,056 crossings with a BCR, a realignment and a link loss | all | 200,004 checked, 0 off | `make test` (top:fixed_latency_100k) |
| lane utilization while demand exceeds the pool, one module flooding | >= 95% | 100.0% over 201 crossings | `make test` (top:thr_flood) |
| truncations of the other modules under that flood | 0 | 0 | `make test` (top:thr_flood, top:thr_flood_quota) |
| showers with every integer latent within 1 LSB of the float network (10,000 showers, 8.9% of latents at the rails) | >= 99% | 100.0% | `make test` (dv/model test_shower_accuracy) |
| float encoder against onnxruntime, worst relative difference | <= 1e-4 | 0 | `make test` (dv/model test_float_matches_onnxruntime) |
| lane words differing from the model with one upset per crossing and one single-bit weight error per 64 crossings (2,100 upsets, 33 weight errors) | 0 | 0, SEU and SCRUB_FIX counters equal to the injections | `make test` (top:tmr_upsets) |
| longest time between two scrubs of one weight word | < 256 crossings | 145 crossings (one pass every 1,304 cycles, checked through SCRUB_PASS reads) | `make test` (top:tmr_upsets) |
| RTL line and branch coverage over the top-level cases | >= 90% | 99.6% of lines, 99.0% of branches (one exclusion with its reason in dv/coverage_exclusions.txt) | `make coverage` |
| test plan cover points hit | all | 24 of 24 | `make coverage` |
| mutants killed | 30, at most 2 waived | 27 killed, 2 proved equivalent with eqy (`make mutants-equiv`), 1 waived with its reason (dv/mutants/mutants.tsv) | `make mutants` |
| setup slack at 2778 ps, slow corner (717,887 cells, 92,559 flops) | >= 0 | -540.7 ps, all from i_bx_strobe; +110.6 ps flop to flop | `make synth` |
| triplicated copies kept by synthesis | all | 279 registers, 11,737 flops per copy, none lost | `make synth` |
| proofs | all pass, depth stated | 6 pass, see doc/formal.rst | `make formal` |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
