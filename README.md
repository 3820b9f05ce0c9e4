# Erhu-DEMOD

Erhu-DEMOD is a burst-mode satellite return-link receiver in Verilog-2005. It
takes one carrier of up to 45 Msym/s at two samples per symbol, detects and
synchronizes the bursts that a host plans into apertures, demaps QPSK, 8PSK and
16APSK, decodes the punctured turbo code with parallel log-MAP engines, checks
the CRC-24 and sends one report per planned aperture, with the payload of every
decoded burst, on a 64-bit AXI4-Stream. It runs on one clock at 360 MHz, four
clocks per input sample.

```
 samples -> erh_ingest -> erh_detect ---> erh_sync -> erh_snr -> erh_demap -> erh_llrbuf (3 banks)
                ^            ^    |           ^                                   |
                |            |    +-----------+ detections                        v
 AXI4-Lite <-> erh_plan <----+ outcomes             erh_iter + erh_qpp + erh_siso x ENGINES
                |                                                                 |
                +------------ report records in ring order --> erh_out <----------+
                                                                  |
                                                                  +--> m_axis_out
```

## Features

- AXI4-Stream sample input with an 8-entry FIFO, overrun and saturation
  counters, DC removal and an AGC that adapts only on noise-floor samples and
  holds ahead of every committed aperture.
- A 64-entry burst plan ring written over AXI4-Lite, validated ahead of the
  detector with up to three entries waiting, so that the next aperture is
  armed in the clock after the current one resolves (the third clock when
  entries nested inside it resolve with it), and one report per committed
  entry in ring order and an interrupt.
- Matched filter, segmented differential UW correlator, a noise floor that
  never learns from planned occupancy and recovers from a noise step, a signal
  test that keeps strong random payload from being declared, and a
  running-maximum peak search with a lower bound between bursts.
- Fractional timing and frequency from the UW, Farrow interpolation with a
  Gardner loop, pilot-aided phase with a decision-directed loop, both loops
  corrected at a fixed symbol lag so that the symbols depend on the samples
  alone and not on their spacing in clocks.
- A frequency chosen before the phase loop starts, over a hold of up to four
  pilot blocks (FREQ_PILOTS per MODCOD) in a 2,048-word symbol buffer, from a
  candidate grid scored on the UW, the pilots and, for QPSK, the fourth powers
  of the held payload.
- Data-aided, payload-moment and floor-aided Es/N0, the last from a noise
  reference that the detector keeps outside planned bursts, with a report bit
  (ESN0_REF) that tells which estimate the host reads, a pilot fade flag
  and a noise-aware erasure of payload symbols inside a deep fade, max-log
  demapping of the three constellations with 5, 6 or 7-bit LLRs.
- Three LLR banks with depuncturing of five code rates and clean ownership
  between demodulator and decoder, drop when all banks are full.
- A QPP-interleaved turbo decoder with 2, 4 or 8 sliding-window log-MAP engines
  in lockstep, a conflict-free lane network and clock-gated engines, an
  iteration cap from the SNR-margin table and an early stop on a CRC pass with
  agreeing hard decisions.
- CRC-24 check and report and payload packets with full backpressure.
- Every hard block of the layout registered at its pins, and every bound
  checker of the design running in the top-level tests.

Not built: the later items of the requirements (eight-carrier front end, soft
combining, successive cancellation, diversity, beacon mode).

## Layout

| folder | content |
| --- | --- |
| `rtl/` | RTL, `erh_top.f` file list, `include/` shared constants, `common/` wrappers, `macros/` simulation models of the PDK memories |
| `dv/` | testbenches, bound checkers, random top-level traffic, gate-level harness, test list, known issues, mutant table |
| `model/` | NumPy reference model and table generator |
| `formal/` | SymbiYosys proofs of bank ownership and report order |
| `doc/` | specification (reStructuredText) |
| `syn/` | timing constraints, the layout configuration and run list, the layout report reader |
| `sw/` | C register header |
| `tools/` | everything specific to the commercial tools, see `tools/README.rst` |

## Running

The test command is `make ci`, which `.ci/run` calls after installing make,
lcov and Python's venv module where they are missing. The model's packages
(`model/requirements.txt`) are installed by `make venv` into `build/venv`,
whose `python3` every Python step of the Makefile and of `dv/tests.list` runs.
`make ci` runs the targets below down to `coverage`, with the proofs beside the
simulations. The tool behind each step is named in `tools/README.rst`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the six shipped builds |
| `make elab` | synthesis lint of the default build: no latch, loop, undriven or multiply driven net |
| `make test` | table check, model self-test, and every `unit` and `top` test of `dv/tests.list` in the simulator (`ONLY="names"` for some tests, `JOBS=n` simulations at once, every core by default) |
| `make mutants` | every fault of `dv/mutants/mutants.tsv` against its test (`MUTANTS="M01 snr"` for some ids or units) |
| `make equiv` | the equivalence proofs of the mutants that no test can catch |
| `make formal` | the SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage over the `unit` and `top` tiers |
| `make long` | the `long` tier |
| `make synth` | full-size synthesis at the slow corner |
| `make synth-margin` | the same synthesis with the clock 280 ps shorter |
| `make pnr` | unit-by-unit layout, routed-netlist equivalence and gate-level checks |
| `make pnr-run RUN=name` | one layout run of `syn/runs.list` made again, with its summary line |
| `make gate` | the gate-level runs of `make pnr` alone |
| `make accuracy`, `make false-alarms`, `make sync-study`, `make snr-study`, `make fade-study`, `make short-study`, `make frontend-loss`, `make dc-study`, `make dc-loss`, `make erase-decode` | model studies behind the accuracy, false-alarm, slip, Es/N0, fade flag, deep-fade, short-burst, front-end loss, DC removal and erasure figures |
| `make fade-points`, `make frontend-points`, `make traffic-thresholds` | the Es/N0 points of the deep-fade and front-end loss tests and the decoding thresholds of the random traffic at each LLR width, written into testbench includes |

A test listed in `dv/known_issues.list` carries its reason and, on indented
`expect` lines, patterns of the failure it is expected to show, and it fails
the run only when it fails in any other way (verification chapter, section
Known issues).

## Measured results

Release 1.0. Each row names the commit it was measured on. The release RTL,
constraints and flow settings are those of a1f95d2, and later commits change
only testbenches, checkers, the model, proof settings and documents. The verification
chapter (section Results) gives every figure of the specification's goals, the
studies behind them and the misses, and the known issues give the reason for
each.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| decoder loss at FER 1e-2 against floating-point log-MAP, QPSK 1/3 and 16APSK 3/4, K = 1,024 and 6,144 | at most 0.25 dB | at most 0.090 dB, 2,000 bursts per point, in the model, which did not change for release 1.0 | `make accuracy` |
| RTL decoder bit-exact to the model | 200 bursts | 200 of 200 (c001960) | `make test` (`dec_mix200`) |
| missed detection at -1 dB, 3 % offset, random timing | at most 1 % of 2,000 | 8 (0.4 %) (c001960) | `make test` (`detect_target`) |
| false alarms in 5,000 noise-only apertures of 128 samples, noise at the detector input at 25 LSB rms per component or above (interface specification, section Front-end conditioning) | at most 5 | 2 (c001960) | `make test` (`detect_target`) |
| false alarms in 5,000 noise-only apertures of 2,048 samples, the longest aperture, noise as above | at most 5 | missed: 18 (3.6 per 1,000) with `DET_K` at its reset value, which is set for 128-sample apertures (c001960) | `make test` (`detect_target_2048`), `make false-alarms` |
| throughput, 50 bursts of 16APSK 3/4, K = 6,144, 8-symbol guards | none dropped, last byte within 60 us | none dropped, worst 46.42 us (3f504c9) | `make long` (`top_throughput`) |
| Es/N0 bias, -2 to 16 dB, reports with ESN0_REF set | within 0.3 dB | within 0.15 dB through the whole chain (worst -0.142 dB, 16APSK at 0 dB), every report with ESN0_REF set (3f504c9) | `make long` (`top_snr_sweep_*`) |
| Es/N0 bias, -2 to 16 dB, without the detector's noise reference (ESN0_REF clear, as after a reset in back-to-back traffic) | within 0.3 dB | missed: 16APSK 0.28 to 0.32 dB low at 15 and 16 dB through the model chain (484fa5b); within 0.16 dB for QPSK and 16APSK in the SNR unit (484fa5b) | `make snr-study SNR_STUDY_ARGS="--chain --bursts 100"`, `make long` (`snr_demap_sweep_no_ref`) |
| Es/N0 standard deviation, -2 to 16 dB, reports with ESN0_REF set | at most 0.5 dB | at most 0.33 dB through the whole chain, at -2 dB, and 0.23 dB from 0 dB up (3f504c9) | `make long` (`top_snr_sweep_*`) |
| Es/N0 standard deviation, -2 to 16 dB, without the detector's noise reference | at most 0.5 dB | missed: 0.70 to 0.79 dB at -2 dB and 0.54 to 0.56 dB for 16APSK at 0 dB in the SNR unit, at most 0.48 dB elsewhere (484fa5b); up to 0.64 dB for 16APSK 4/5 K = 256 from 8 to 12 dB through the model chain (484fa5b) | `make long` (`snr_demap_sweep_no_ref`), `make snr-study SNR_STUDY_ARGS="--chain --bursts 100"` |
| line and branch coverage, unit and top tiers | 90 % each | 99.1 % of source lines (6,592 of 6,655), 91.7 % of branches (10,749 of 11,728), 27 of 27 cover points (c001960) | `make coverage` |
| mutants | 30, at most 2 waived | 36 rows: 29 killed, 6 proved equivalent, 1 waived (c001960) | `make mutants`, `make equiv` |
| proofs of bank ownership and report order | every proof passes | every proof passes (c001960) | `make formal` |
| slow-corner timing of the default build | 2,777 ps (360 MHz) with 280 ps of margin | met by the synthesis estimate with 6 ps, and 2,497 ps with 3 ps (a1f95d2) | `make synth`, `make synth-margin` |
| layout of every run, routed netlists equal to their RTL, gate-level runs | every run | 28 of 28 runs meet every check in one call, every routed netlist proven in both steps, both gate-level runs pass (a1f95d2) | `make pnr` |

Layout. `make pnr` runs outside `make ci`. It synthesizes the block for
ASAP7 unit by unit, and the router places and routes each unit under the
OpenROAD flow scripts at 2,777 ps from one flow configuration and one
constraint file in `syn/`. Every routed netlist is proven equal to its RTL, and
the default build's synthesized netlist is run in the simulator. Every run
stays under 40,000 cells, so the top is not laid out whole, and units above
that hold their largest child as a hard block (`syn/runs.list`). The section
on layout and netlist checks of the verification chapter gives each run's
figures and the commit it used.

The known issues give the reasons for every missed figure.
