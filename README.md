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
- A frequency chosen before the phase loop starts, over a hold of up to four
  pilot blocks (FREQ_PILOTS per MODCOD) in a 2,048-word symbol buffer, from a
  candidate grid scored on the UW, the pilots and, for QPSK, the fourth powers
  of the held payload.
- Data-aided, payload-moment and floor-aided Es/N0, the last from a noise
  reference that the detector keeps outside planned bursts, a pilot fade flag
  and a noise-aware erasure of payload symbols inside a deep fade, max-log
  demapping of the three constellations with 5, 6 or 7-bit LLRs.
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
| `dv/` | testbenches, bound checkers, random top-level traffic, gate-level harness, test list, known issues, mutant table |
| `model/` | NumPy reference model and table generator |
| `formal/` | SymbiYosys proofs of bank ownership and report order |
| `doc/` | specification (reStructuredText) |
| `syn/` | timing constraints, the layout configuration and run list, the layout report reader |
| `sw/` | C register header |
| `tools/` | everything specific to the commercial tools, see `tools/README.rst` |

## Running

The test command is `make ci`, which `.ci/run` calls after installing the
Python packages of `model/requirements.txt`. It runs the targets below down to
`coverage`, with the proofs beside the simulations. The tool behind each step
is named in `tools/README.rst`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the six shipped builds |
| `make elab` | synthesis lint of the default build: no latch, loop, undriven or multiply driven net |
| `make test` | table check, model self-test, and every `unit` and `top` test of `dv/tests.list` in the simulator |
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
| `make accuracy`, `make sync-study`, `make snr-study`, `make fade-study`, `make short-study`, `make frontend-loss`, `make dc-study`, `make dc-loss`, `make erase-decode` | model studies behind the accuracy, slip, Es/N0, fade flag, deep-fade, short-burst, front-end loss, DC removal and erasure figures |
| `make fade-points`, `make frontend-points`, `make traffic-thresholds` | the Es/N0 points of the deep-fade and front-end loss tests and the decoding thresholds of the random traffic at each LLR width, written into testbench includes |

Tests listed in `dv/known_issues.list` run and report, but do not fail the
run.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| decoder loss at FER 1e-2, QPSK 1/3, K = 1,024 | at most 0.25 dB | 0.090 dB, 2,000 bursts per point | `make accuracy ACCURACY_ARGS="--only K=1024"` |
| decoder loss at FER 1e-2, 16APSK 3/4, K = 1,024 | at most 0.25 dB | 0.063 dB, 2,000 bursts per point | `make accuracy ACCURACY_ARGS="--only K=1024"` |
| decoder loss at FER 1e-2, QPSK 1/3, K = 6,144 | at most 0.25 dB | 0.037 dB (spread 0.035 dB), 2,000 bursts per point | `make accuracy ACCURACY_ARGS="--only K=6144"` |
| decoder loss at FER 1e-2, 16APSK 3/4, K = 6,144 | at most 0.25 dB | 0.010 dB (spread 0.005 dB), 2,000 bursts per point | `make accuracy ACCURACY_ARGS="--only K=6144"` |
| RTL decoder bit-exact to the model | 200 bursts | 200 distinct blocks of every size and MODCOD with the stopping rule, plus one block in each of about 150 decoder tests | `make test` (`dec_mix200`, `dec_*`) |
| LLRs bit-exact to the model at the top level | every burst | every symbol and LLR of the top-level runs and random traffic seeds with the probe, and the noise reference of each of their bursts against the floor model (144 of 144 in the top tier, 129 of 129 on four long seeds), symbols of 19 synchronizer runs with and without the frequency hold | `make test` (`top_llr_chain_*`, `sync_model_*`, `top_random_traffic_*llr_chain*`), `make long` |
| front-end conditioning bit-exact to the model at the top level | every sample | every conditioned sample of the DC runs (DC_CTRL.SHIFT 0 to 15, offsets up to 220 LSB stepped between and inside bursts, writes with samples in flight) and of the random traffic probe seeds, overrun discards included | `make test`, `make long` (`top_llr_chain_dc_*`, `top_random_traffic_*llr_chain*`) |
| AGC gain inside planned bursts, entries armed, committed while ENABLE is 0, behind a search and rejected | unchanged from START to the burst's end | unchanged in every span | `make test` (`top_llr_chain_agc_hold`, `plan_hold`) |
| DC removal loss at each MODCOD's threshold plus 1 dB, estimate settled | none in the requirements; the interface specification names SHIFT 10 to 12 for traffic | at most 0.09 dB from SHIFT 10; no burst of 40 lost from SHIFT 4 (QPSK 1/3), 5 (QPSK 3/4) and 7 (8PSK and 16APSK); the Es/N0 estimate at 15.4 dB loses 1.0, 0.5 and 0.2 dB at SHIFT 7, 8 and 9 | `make dc-loss`, `make dc-study` |
| 8 iterations plus hand-over, K = 6,144, 8 engines | under 17,496 cycles | 15,052 cycles (41.8 us), 15,087 with the stop check on every natural half-iteration | `make test` (`iter_budget`, `iter_budget_stop`) |
| half-iteration length | L plus about 150 | L + 118 natural, L + 129 interleaved, plus 5 clocks for the stop check | `make test` (`iter_budget`, `iter_*` checker) |
| missed detection, -1 dB, 3 % offset, 2,000 bursts | at most 1 % | 8 (0.4 %) | `make test` (`detect_target`) |
| false alarms, 5,000 noise-only apertures | at most 5 | 2 | `make test` (`detect_target`) |
| throughput, 50 bursts of 16APSK 3/4, K = 6,144, 8-symbol guards | none dropped, last byte within 60 us | none dropped, worst 45.96 us | `make long` (`top_throughput`) |
| Es/N0 bias, -2 to 16 dB, bursts alone and back to back | within 0.3 dB | within 0.11 dB in the SNR unit, within 0.15 dB through the whole chain with a noise step between points | `make long` (`snr_demap_sweep`, `top_snr_sweep_*`) |
| Es/N0 standard deviation, -2 to 16 dB, alone and back to back | at most 0.5 dB | at most 0.30 dB at -2 dB and 0.22 dB elsewhere in the SNR unit, at most 0.33 dB at -2 dB and 0.24 dB elsewhere through the whole chain | `make long` (`snr_demap_sweep`, `top_snr_sweep_*`) |
| fade flag from each MODCOD's FER 1e-2 point: unfaded bursts flagged, and bursts with a 30 dB fade of 56 symbols across the first, middle or last pilot block (centred or starting or ending at the block) left unflagged | at most 1 % each | met by every MODCOD but QPSK 1/3 from its traffic threshold; QPSK 1/3 at 0.4 dB flags 1.8 % (K = 1,024) and 11.0 % (K = 6,144) of unfaded bursts and misses up to 3.2 %, missed; the unit bench flags none of 100 QPSK and 16APSK bursts from 2 dB and from 12.5 dB | `make snr-study SNR_STUDY_ARGS="--flag --flag-k 1024 6144"`, `make long` (`snr_demap_flag`, `snr_demap_sweep`, `top_snr_sweep_*`) |
| fade erasure, 30 dB fade of 56 symbols across a pilot block, from 2 dB above the FER 1e-2 point | at least 90 % of the faded symbols erased | 92.5 % for QPSK 1/3 at 2.4 dB, 99.9 % at 8 dB, 98.8 % for 8PSK 3/4 at 12.3 dB and 99.9 % for 16APSK 3/4 at 14.5 dB; few or none at 1.2 dB, 2 dB above the K = 1,024 point at the reset decoder setting, missed | `make test` (`snr_demap_fade`, `top_fade_deep_*`), `make erase-decode` |
| blocks lost to the erasure, unfaded, from the FER 1e-2 point | none of 1,000 | none for QPSK 1/3 at 0.4 and 2.4 dB, 8PSK 3/4 at 10.3 and 12.3 dB and 16APSK 3/4 at 12.5 dB; 19 against 17 at -1 dB, missed | `make erase-decode` |
| decoding through a 30 dB fade of 56 symbols across a pilot block, 2 dB above the FER 1e-2 point | 99 of 100 bursts | QPSK 1/3 K = 1,024 at 2.4 dB: 95, 99 and 63 with the fade on the first, middle and last block; 8PSK 3/4 K = 2,048: none; 16APSK 3/4 K = 6,144: 1, 4 and 80; the rate-3/4 codes cannot restore the fade with it erased either, missed | `make fade-study` |
| front-end loss against ideal symbols, 8PSK and 16APSK, K = 256 to 1,024, 3 % offset, random timing | chain FER at most 1 % at the ideal FER 1e-2 point plus 1 dB (the random traffic's margin) | missed: before the lowered phase shifts of bursts without pilots, met by 7 of 21 cases (losses 0.56 to 1.01 dB) and missed by all 12 cases without a pilot block (FER 1.3 % to 33 %, losses 0.94 dB to above 3 dB), 8PSK 1/2 K = 1,024 (6.5 %) and 8PSK 2/3 K = 1,024 (1.1 %), 1,000 bursts a point; with them, of 400 bursts, 8PSK 4/5 and 16APSK 4/5 at K = 256 fail 3 and 2, 8PSK 1/2, 2/3 and 16APSK 2/3 at K = 256 fail 115, 31 and 26, 16APSK 2/3 and 3/4 at K = 512 fail 71 and 12 | `make frontend-loss`, `make short-study` |
| Es/N0 without the detector's noise reference, 16APSK 2/3 and 3/4 with pilot blocks, 10 to 14 dB, offsets up to 3 % | bias within 0.3 dB, standard deviation at most 0.5 dB | bias -0.13 to -0.27 dB, standard deviation at most 0.48 dB; 22 of 1,500 bursts more than 1 dB off (70 before the decision estimate), 3 more than 1.5 dB; 0.28 to 0.32 dB low at 15 and 16 dB and 0.64 dB spread for 16APSK 4/5 K = 256, missed | `make snr-study SNR_STUDY_ARGS="--chain --bursts 100"`, `make long` (`snr_demap_sweep_no_ref`) |
| whole-turn phase slips, QPSK 1/3, -1 dB, 3 % offset | under 0.2 % of bursts | 30 of 2,000 (1.5 %) in the bit-exact model with the hold of four blocks, 32 of 3,000 (1.07 %) in the fixed-point study, 7 of 200 in the RTL (5 before the noise-aware pilot test), missed | `make sync-study SYNC_STUDY_ARGS="--model --bursts 2000"`, `make long` (`sync_lowsnr*`) |
| whole-turn slips, the other eleven MODCODs at their FER 1e-2 points | under 0.2 % of bursts | 0 or 1 of 2,000 each in the study, 0 of 2,000 in the bit-exact model for QPSK 1/2, QPSK 2/3 and 8PSK 1/2 | `make sync-study` |
| random top-level traffic | every seed passes | 15 seeds per landing, 1 of them failing as listed, and 36 in the long tier, 3 of them failing as listed; DC offsets with removal on in the front-end seeds; every build covered | `make test`, `make long` (`top_random_traffic_*`) |
| line and branch coverage, unit and top tiers | 90 % each | 98.9 % of the RTL's source lines (6,106 of 6,172, lcov), 91.6 % of branch points (9,956 of 10,874, verilator_coverage), 27 of 27 cover points; the tool's own line figure, which counts each parameter set and testbench of a module apart, is 86.5 % | `make coverage` |
| slow-corner timing, default build | 2,780 ps | met by the synthesis estimate with 2 ps to spare, 523,313 cells, on the RTL of 6a236b2; not run since the changes to the plan, front end, phase loop and SNR unit | `make synth` |
| 280 ps of margin at the slow corner | every path | 1,500 endpoints of the `make synth` ideal-clock report over 2,780 ps (worst -421.6 ps, 669 of them in erh_sync) and 4,518 more over 2,500 ps; the clock shortened to 2,500 ps was met by the synthesis estimate with 47 ps before the last changes, not repeated; missed | `make synth`, `make synth-margin` |
| layout of every unit: all nets routed, no DRC, no negative setup or hold slack at both corners | every run | missed: every run made on the RTL of 6a236b2 meets every layout check but erh_iter, which misses setup at WC by 92.6 ps at 30 % utilization and global routing at 40 %; erh_out, erh_plan and erh_sync_phase pass, the latter since the hard-block inputs are registered; detect, snr and sync keep figures of older RTL | `make pnr` |
| routed netlists equal to their RTL | every run | every routed run proven; erh_snr_calc in two steps on dbc49fe, its run on the RTL of 6a236b2 still in the checker when the figures were taken | `make pnr` |
| synthesized default netlist: `decode_k1024`, and reset from an unknown state | pass, every control output known | both pass on the netlist of the RTL of 6a236b2 (593,220 cells); not run since | `make gate` |

Layout. `make pnr` runs outside `make ci`. It synthesizes the block for
ASAP7 unit by unit, and the router places and routes each unit under the
OpenROAD flow scripts at 2,780 ps from one flow configuration and one
constraint file in `syn/`. Every routed netlist is proven equal to its RTL, and
the default build's synthesized netlist is run in the simulator. Every run
stays under 40,000 cells, so the top is not laid out whole, and units above
that hold their largest child as a hard block (`syn/runs.list`). The section
on layout and netlist checks of the verification chapter gives each run's
figures and the commit it used.

The known issues give the reasons for every missed figure.
