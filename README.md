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
  never learns from planned occupancy and recovers from a noise step, and a
  running-maximum peak search with a lower bound between bursts.
- Fractional timing and frequency from the UW, Farrow interpolation with a
  Gardner loop, pilot-aided phase with a decision-directed loop.
- Data-aided and payload-moment Es/N0, fade flag, max-log demapping of the
  three constellations with 5, 6 or 7-bit LLRs.
- Three LLR banks with depuncturing of five code rates and clean ownership
  between demodulator and decoder, drop when all banks are full.
- A QPP-interleaved turbo decoder with 2, 4 or 8 sliding-window log-MAP engines
  in lockstep, a conflict-free lane network and clock-gated engines.
- CRC-24 check and report and payload packets with full backpressure.

Not built yet: the iteration cap from the SNR-margin table and the early stop
on a CRC pass (every block runs ITER_CAP iterations), and the eight-carrier
front end and the other later items of the requirements.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | RTL, `erh_top.f` file list, `include/` shared constants, `common/` wrappers, `macros/` simulation models of the PDK memories |
| `dv/` | testbenches, bound checkers, test list, known issues, mutant table |
| `model/` | NumPy reference model and table generator |
| `doc/` | specification (reStructuredText) |
| `syn/` | timing constraints |
| `sw/` | C register header |
| `tools/` | everything specific to the commercial tools, see `tools/README.rst` |

## Running

The test command is `make lint test elab mutants`, which `.ci/run` calls after
installing the Python packages of `model/requirements.txt`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the six shipped builds |
| `make test` | table check, model self-test, and every `unit` and `top` test of `dv/tests.list` in the simulator |
| `make elab` | synthesis lint of the default build: no latch, loop, undriven or multiply driven net |
| `make mutants` | every fault of `dv/mutants/mutants.tsv` against its test |
| `make long` | the `long` tier |
| `make synth` | full-size synthesis at the slow corner |

Tests listed in `dv/known_issues.list` run and report, but do not fail the
run.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| 8 iterations plus hand-over, K = 6,144, 8 engines | under 17,496 cycles | 14,955 cycles (41.5 us) | `make test` (`iter_budget`) |
| half-iteration length | L plus about 150 | L + 112 natural, L + 123 interleaved | `make test` (`iter_*` checker) |
| missed detection, -1 dB, 3 % offset, 2,000 bursts | at most 1 % | 7 (0.35 %) | `make test` (`detect_target`) |
| false alarms, 5,000 noise-only apertures | at most 5 | 2 | `make test` (`detect_target`) |
| Es/N0 standard deviation, 0 to 16 dB | at most 0.5 dB | at most 0.47 dB | `make long` (`snr_demap_sweep`) |
| Es/N0 standard deviation, -2 dB | at most 0.5 dB | 0.63 and 0.70 dB, missed | `make long` (`snr_demap_sweep`) |
| whole-turn phase slips, QPSK 1/3, -1 dB | under 0.2 % of bursts | 3 of 40, missed | `make long` (`sync_lowsnr`) |
| slow-corner timing, default build | 2,780 ps | met by the synthesis estimate, 4 ps spare, 393,680 cells | `make synth` |

Decoder accuracy (target 1) has had only smoke runs of `model/accuracy.py`,
and the throughput run of target 3 has not been made. The known issues give
the reasons for every missed figure.
