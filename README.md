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
  counters, DC removal and an AGC that adapts only on noise-floor samples.
- A 64-entry burst plan ring written over AXI4-Lite, validated at issue, with
  one report per committed entry in ring order and an interrupt.
- Matched filter, segmented differential UW correlator, a noise floor that
  never learns from planned occupancy and recovers from a noise step, a signal
  test that keeps strong random payload from being declared, and a
  running-maximum peak search with a lower bound between bursts.
- Fractional timing and frequency from the UW, Farrow interpolation with a
  Gardner loop, pilot-aided phase with a decision-directed loop, both loops
  corrected at a fixed symbol lag so that the symbols depend on the samples
  alone and not on their spacing in clocks.
- Data-aided and payload-moment Es/N0, fade flag, erasure of payload symbols
  inside a deep fade, max-log demapping of the three constellations with 5, 6
  or 7-bit LLRs.
- Three LLR banks with depuncturing of five code rates and clean ownership
  between demodulator and decoder, drop when all banks are full.
- A QPP-interleaved turbo decoder with 2, 4 or 8 sliding-window log-MAP engines
  in lockstep, a conflict-free lane network and clock-gated engines, an
  iteration cap from the SNR-margin table and an early stop on a CRC pass with
  agreeing hard decisions.
- CRC-24 check and report and payload packets with full backpressure.

Not built: the later items of the requirements (eight-carrier front end, soft
combining, successive cancellation, diversity, beacon mode).

## Layout

| folder | content |
| --- | --- |
| `rtl/` | RTL, `erh_top.f` file list, `include/` shared constants, `common/` wrappers, `macros/` simulation models of the PDK memories |
| `dv/` | testbenches, bound checkers, test list, known issues, mutant table |
| `model/` | NumPy reference model and table generator |
| `formal/` | SymbiYosys proofs of bank ownership and report order |
| `doc/` | specification (reStructuredText) |
| `syn/` | timing constraints |
| `sw/` | C register header |
| `tools/` | everything specific to the commercial tools, see `tools/README.rst` |

## Running

The test command is `make ci`, which `.ci/run` calls after installing the
Python packages of `model/requirements.txt`. It runs the targets below except
`long` and `synth`, with the proofs beside the simulations.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the six shipped builds |
| `make elab` | synthesis lint of the default build: no latch, loop, undriven or multiply driven net |
| `make test` | table check, model self-test, and every `unit` and `top` test of `dv/tests.list` in the simulator |
| `make mutants` | every fault of `dv/mutants/mutants.tsv` against its test |
| `make equiv` | the equivalence proofs of the mutants that no test can catch |
| `make formal` | the SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage over the `unit` and `top` tiers |
| `make long` | the `long` tier |
| `make synth` | full-size synthesis at the slow corner |

Tests listed in `dv/known_issues.list` run and report, but do not fail the
run.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| decoder loss at FER 1e-2, QPSK 1/3, K = 1,024 | at most 0.25 dB | 0.090 dB, 2,000 bursts per point | `make accuracy ACCURACY_ARGS="--only K=1024"` |
| decoder loss at FER 1e-2, 16APSK 3/4, K = 1,024 | at most 0.25 dB | 0.063 dB, 2,000 bursts per point | `make accuracy ACCURACY_ARGS="--only K=1024"` |
| decoder loss at FER 1e-2, QPSK 1/3, K = 6,144 | at most 0.25 dB | -0.021 dB from 1,000 bursts per point, the 2,000-burst run not made | `make accuracy ACCURACY_ARGS="--bursts 1000 --only K=6144"` |
| decoder loss at FER 1e-2, 16APSK 3/4, K = 6,144 | at most 0.25 dB | 0.018 dB from 1,000 bursts per point, the 2,000-burst run not made | `make accuracy ACCURACY_ARGS="--bursts 1000 --only K=6144"` |
| RTL decoder bit-exact to the model | 200 bursts | 200 distinct blocks of every size and MODCOD with the stopping rule, plus one block in each of about 150 decoder tests | `make long` (`dec_mix200`), `make test` (`dec_*`) |
| LLRs bit-exact to the model at the top level | every burst | every LLR of 10 top-level runs, symbols of 13 synchronizer runs | `make test` (`top_llr_chain_*`, `sync_model_*`) |
| 8 iterations plus hand-over, K = 6,144, 8 engines | under 17,496 cycles | 14,955 cycles (41.5 us), 14,990 with the stop check on every natural half-iteration | `make test` (`iter_budget`, `iter_budget_stop`) |
| half-iteration length | L plus about 150 | L + 112 natural, L + 123 interleaved, plus 5 clocks for the stop check | `make test` (`iter_*` checker) |
| missed detection, -1 dB, 3 % offset, 2,000 bursts | at most 1 % | 8 (0.4 %) | `make test` (`detect_target`) |
| false alarms, 5,000 noise-only apertures | at most 5 | 2 | `make test` (`detect_target`) |
| throughput, 50 bursts of 16APSK 3/4, K = 6,144, 8-symbol guards | none dropped, last byte within 60 us | none dropped, worst 45.7 us | `make long` (`top_throughput`) |
| Es/N0 bias, -2 to 16 dB | within 0.3 dB | within 0.16 dB | `make long` (`snr_demap_sweep`) |
| Es/N0 standard deviation, 0 to 16 dB | at most 0.5 dB | at most 0.49 dB | `make long` (`snr_demap_sweep`) |
| Es/N0 standard deviation, -2 dB | at most 0.5 dB | 0.63 to 0.71 dB over two runs, missed | `make long` (`snr_demap_sweep`) |
| whole-turn phase slips, QPSK 1/3, -1 dB | under 0.2 % of bursts | 4 of 40 bursts over 1.1 rad, missed | `make long` (`sync_lowsnr`) |
| line and branch coverage, unit and top tiers | 90 % each | 98.9 % lines, 97.5 % branches, 27 of 27 cover points | `make coverage` |
| slow-corner timing, default build | 2,780 ps | met by the synthesis estimate, 13 ps spare, 484,779 cells, 144 + 3 + 18 memory macros | `make synth` |

Place and route (`make pnr`) is not built.

The known issues give the reasons for every missed figure.
