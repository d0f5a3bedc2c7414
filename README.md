# Zermatt-DSP

Zermatt-DSP is a dual-polarization coherent receiver DSP block in
Verilog-2005. It takes four 8-bit ADC lanes (XI, XQ, YI, YQ) at two samples
per symbol and delivers 6-bit max-log LLRs for DP-QPSK or DP-16QAM, P
symbols per polarization per clock on one 400 MHz clock. At the default
P = 64 this is 25.6 GBd and 204.8 Gb/s raw in 16QAM.

```
          +---------+   +------+   +----+   +------+   +------+   +-----+   +-----+   +-------+
ADC  ---->| ingress |-->| cdeq |-->| tr |-->| mimo |-->| sync |-->| foe |-->| cpr |-->| demap |--> LLR
4 x 2P x 8|  deskew |   | FFT  |   |    |   | 2x2  |   | tags |   | NCO |   | BPS |   |       |   2 x P x 4 x 6
          +---------+   +------+   +----+   +------+   +------+   +-----+   +-----+   +-------+
                                     |        ^  ^  |      ^                  |
                           synth_freq|   taps |  |  +------+ correlator      +--> training check
                                     v        |  +-- alignment shift
                                           +-------+
                                           | adapt |            mon: LOS, LOL, frequency
                                           +-------+            ctl: APB4, commit engine, sequencer, irq
```

## Features

- zm_ingress: lane deskew of 0 to 16 samples, DC removal, Gram-Schmidt IQ
  orthogonalization and AGC per polarization.
- zm_cdeq: overlap-save dispersion compensation with a 4P-point FFT and IFFT
  per polarization and two coefficient banks loaded over APB.
- zm_tr: cubic Farrow interpolator, Godard detector and a PI loop that
  steers the sampling synthesizer, with a frequency-acquisition aid from the
  band-edge phasor's angle, a recentering term and a compensation of the
  synthesizer word path (`TR_PATH`).
- zm_mimo: 2x2 T/2-spaced butterfly FIR with a rotation stage ahead of it, a
  polarization tracker after it and frame alignment at its input.
- zm_adapt: CMA, radius-directed updates, pilot-aided DD-LMS, tracker and
  rotation-stage updates (with a rate path, low-pass start taps and DD-LMS
  from CPR on above P=8), leakage, tap centering, convergence detection and
  singularity detection with Y-row re-seed, row exchange and Y-row shift.
- zm_sync, zm_foe, zm_cpr and zm_demap: training correlation with
  polarization-swap detection, superframe counting and frame tags,
  frequency-offset estimation and NCO, blind phase search with quadrant
  references, and max-log demapping with pilot noise variance.
- zm_mon: LOS, watchdog and LOL, pilot SNR, EVM and MSE per polarization, a
  training-symbol BER estimate, the coarse and fine frequency readout and a
  4,096-entry capture buffer of raw ADC samples or cpr output symbols,
  written one whole beat per clock. The loss-of-lock EVM counts only pilots
  seen in DD or LOCKED.
- zm_ctl: shadow, pending and active banks with one commit on a programmed
  superframe and a token that travels with the data, and an acquisition
  sequencer with per-state timeouts and automatic recovery.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy,
OpenSTA, the ASAP7 platform of the OpenROAD flow scripts (`$FLOW_HOME`) and
Python 3.11 with the packages pinned in `requirements.txt` (cocotb 2.1,
pyuvm, NumPy, SciPy, pytest). Simulation builds go through ccache where it
is installed (`.ci/run` installs it), so the Verilator run-time library is
compiled once per set of flags. Builds and test runs go to `build/`, and
every simulator build and run adds its wall and CPU time to
`build/sim/times.txt`.

The test command is `make test`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four builds, each alone and with its bound checkers |
| `make test` | every unit and top-level test that fits CI (`python3 -m pytest -n <cores> dv/tests`) |
| `make test-p64` | the P=64 cdeq cases on their own build (`P64_JOBS` workers, 2 by default) |
| `make test-p64-top` | the P=64 top-level smoke test and seed 8511 of the accuracy channel from reset (CI runs it once, after lint) |
| `make targets` | the acquisition (20 seeds at P=8 and at P=64), the accuracy and acquisition target on the whole accuracy channel from reset at P=64 (20 seeds), cycle-slip and 50-commit reconfiguration targets and the accuracy seeds at P=4 and P=64 (outside CI) |
| `make speed` | simulated beats per second of the P=8 top level |
| `make elab` | Yosys elaboration, with no latch, loop, undriven or multiply driven net, and every unit output straight from a flop |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutant rows of the units listed in `dv/mutants/joined.txt` |
| `make coverage` | line, branch and cover-property coverage of the runs of `ZM_COVERAGE=1 make test` |
| `make synth` | Yosys and OpenSTA on ASAP7 at the slow corner, every unit of the default and main builds, several at once (`SYNTH_JOBS`) |
| `make pnr` | the OpenROAD flow on ASAP7 for every unit at the small build's parameters, with a sign-off check of each layout (outside CI) |
| `make gates` | small-build netlists from unknown values in Icarus, then the top-level smoke test with one netlist at a time (outside CI) |
| `.ci/run` | every CI step on `nproc` cores, with the wall time of each step and the CPU time of all |

`make pnr` lays out every unit at the small build (P=4) from one
configuration (`syn/pnr/config.mk`) and one set of constraints
(`syn/pnr/constraint.sdc`). zm_ctl, zm_demap and zm_mon are laid out
whole. Every other unit is past 40,000 cells at P=4, so it is laid out by
the modules that make up most of it, each alone with the parameters that
the unit gives it:

| Unit | Laid out as |
|---|---|
| zm_ingress | `zm_ingress_lane` (deskew and DC removal of one ADC component) and `zm_ingress_sample` (Gram-Schmidt and AGC of one sample) |
| zm_cdeq | `zm_cdeq_fft_stage` (one forward FFT stage) and `zm_cdeq_coef_bin` (one coefficient bin) |
| zm_tr | `zm_tr_farrow_lane` (one cubic Farrow lane) |
| zm_mimo | `zm_mimo_dot` (one four-product Booth term of the FIR) |
| zm_adapt | `zm_adapt_grad_coef` (the block sum of one FIR coefficient) and `zm_adapt_dd` (the decision-directed error) |
| zm_sync | `zm_sync_lane` (the coarse correlation of one candidate lane) |
| zm_foe | `zm_foe_lane` (the NCO rotation of one lane) |
| zm_cpr | `zm_cpr_hold` (the 128-symbol hold), `zm_cpr_window_phase`, `zm_cpr_dist_pair` and `zm_cpr_dist_lane` (one test phase's window sums, rotation pair and distance lane) |

The logic between these modules is in no layout (see the known issues).
A layout passes when every net is routed, the router leaves no DRC
violation and no setup or hold slack is negative at WC or BC, and
`make pnr` fails unless all 17 pass. It runs `PNR_JOBS` layouts at once,
one per 12 GB of memory. zm_cdeq_fft_stage, zm_demap and zm_mon, whose
detailed routing takes 10 to 15 GB, run one after another in one of
those slots, and zm_adapt_dd and zm_cpr_hold, which take 17 to 21 GB,
run alone at the end. Set `PNR_UNITS` to lay out some of them, for
example `make pnr PNR_UNITS=zm_mon`.

| Build | P | NTAPS | NPHASES | File list |
|---|---|---|---|---|
| main | 8 | 15 | 32 | `rtl/build_main.f` |
| small | 4 | 25 | 16 | `rtl/build_small.f` |
| mid | 16 | 7 | 64 | `rtl/build_mid.f` |
| default | 64 | 15 | 32 | `rtl/build_default.f` |

The chain, streams and commit are described in `doc/architecture.rst`, the
ports, registers and request outcomes in `doc/interface.rst`, and each unit
in `doc/units/`. `doc/testplan.rst` holds the features, cover points and
tests, `doc/design_review.rst` the plan review, and `doc/verification.rst`
the proofs, mutants, synthesis, layout and every measurement.

## Measured results

Figures are from the main build (P=8) unless the row says otherwise. Each
check links to its section of the verification document, which holds the
conditions and the rest of the figures.

| Target or check | Figure | Make target or test |
|---|---|---|
| [Accuracy](doc/verification.rst#requirement-targets), 16QAM at 18 dB, within 0.4 dB of the float model and 1.2 dB of the channel | met: 17.04 / 17.17 dB against 17.27 / 17.23 dB for the float model at the reset settings (seed 8101), and met on seeds 8102, 8103, 8104 and 7001 | `test_top_accuracy`, `make targets` (`test_top_accuracy_seeds`) |
| [Accuracy at P=4 and P=64](doc/verification.rst#requirement-targets), the accuracy channel without CD, lock within four superframes, no restart and 16.8 dB | P=4 met on seeds 8111 to 8114: LOCKED at 2.04 to 2.10 superframes, 17.30 to 17.41 dB; P=64 met on 8111, 8113 and 8114: LOCKED at 3.03 to 3.17 superframes, no restart, 17.31 to 17.55 dB; not met on 8112, LOCKED at 3.06 superframes with no restart but 16.83 / 16.67 dB (expected failure) | `test_top_accuracy_small`, `make targets` (`test_top_accuracy_small_seeds`, `test_top_accuracy_p64`) |
| [Acquisition](doc/verification.rst#requirement-targets), lock within four superframes on 19 of 20 seeds | met: 19 of 20, LOCKED at 1.97 to 3.97 superframes (8211 the last), with DD waiting for a pilot EVM result; 8200 enters LOCKED at beat 8197, 5 beats past the bound, since the cpr hold grew to 128 symbols | `make targets` (`test_top_acquisition_19_of_20`) |
| [Accuracy and acquisition at P=64](doc/verification.rst#accuracy-at-p-64), the whole accuracy channel with 1,000 ps/nm at the default build from reset, 19 of 20 seeds lock within four superframes of the first ADC beat, each lock held, within 0.4 dB of the float model and 1.2 dB of the channel | met: 20 of 20 enter LOCKED at 3.75 to 3.81 superframes and hold it, 17.27 to 17.70 dB, at most 0.39 dB below the float model | `make targets` (`test_top_reset_accuracy_p64`), seed 8511 in CI |
| [Acquisition at P=64](doc/verification.rst#accuracy-at-p-64), the accuracy channel without CD at the default build, 19 of 20 seeds lock within four superframes and hold LOCKED | met: 19 of 20 at 3.03 to 3.06 superframes; 8419 restarts with cause EVM at the end of the first 64-pilot block | `make targets` (`test_top_acquisition_p64_19_of_20`) |
| [Cycle slips](doc/verification.rst#requirement-targets), none uncorrected in 10^6 symbols per seed at 16 dB | met: 8301 to 8304 pass, each from its first LOCKED (3.00 to 4.03 superframes) with no restart, no half turn and no rotated block, at `MON_LOL.EVM_MAX` 25 %, `CPR_CTRL.HALF` 15 and `CPR_CTRL.LOCK_SCORE` 63 for a 16 dB link | `make targets` (`test_top_cycle_slips`) |
| [Reconfiguration](doc/verification.rst#requirement-targets), 50 random commits at 22 dB | not met: no loss of lock, every commit on its programmed superframe, every boundary bit-exact, but 3 symbol errors in 51 output superframes (expected failure) | `make targets` (`test_top_reconfig[RandomCommits]`) |
| [Coverage](doc/verification.rst#coverage) (90 %) | 98.1 % of lines, 97.8 % of branches, 8 of 8 cover properties, every unit at 89 % or more, zm_mimo the lowest because the functions of its start taps, which only builds above P=8 call, are counted and never run (counters in the P=8 builds only) | `make coverage` |
| [Formal](doc/verification.rst#formal-proofs) | commit stage, commit engine, sequencer progress bound, token order through each unit from ingress to demap on its RTL at P = 4, and token order through a model of the chain, all proved (unbounded) | `make formal` |
| [Mutants](doc/verification.rst#status) | rows of every unit run in CI, 08, 09, 11 and 25 proved equivalent with eqy, 13 and 28 waived | `make mutants` |
| [Lint and elaboration](doc/verification.rst#measured-runs) | lint 1,024 s (each build alone and with its bound checkers) and elab 497 s of wall time in the last CI run; every unit output comes straight from a flop but five of zm_adapt | `make lint`, `make elab` |
| [Synthesis](doc/verification.rst#results-of-the-default-and-main-builds), every unit of the default build (P=64) and the main build (P=8), 2.5 ns at the slow corner before placement | no failing endpoint; worst slack +520 ps at P=64 (zm_mon capture write enable), +710 ps in zm_cpr (14,896,500 cells), +779 ps in zm_ingress after its coefficient copies were kept apart; +56 ps at P=8 (zm_tr interpolator select into its 64 Farrow lanes); one plain run took 3 hours 13 minutes with two units at a time | `make synth` |
| [Layout](doc/verification.rst#layout) of every unit at P=4, 2.5 ns, WC and BC | all 17 layouts pass: zm_demap whole (39,296 cells, WC +469.9 / +84.0 ps, BC +1,542.7 / +30.0 ps), zm_mon whole with hold repaired to 40 ps (33,155 cells, WC +613.4 / +63.4 ps, BC +1,356.3 / +7.5 ps), zm_ctl whole, and the modules of the larger units, the closest zm_cpr_hold (59,916 cells, WC setup +5.8 ps) and zm_ingress_lane (BC hold +2.4 ps); 12 run on the present make pnr, 5 earlier with nothing changed since | `make pnr` |
| [CI time](doc/verification.rst#measured-runs) (aim ten minutes, at most 7,200 s of CPU) | 2,736 s on 8 cores and 16,278 s of CPU on a machine about twice as slow as before (`make speed` 1,427 against 3,177 beats per second); 1,593 s and 8,857 s on the faster machine at an earlier commit; 4,622 s on two cores and 8,831 s of CPU at an older commit | `.ci/run` |
| [Gate-level reset](doc/verification.rst#gate-level-reset-check) from X | every control output known in every unit; zm_cpr (585,587 cells, whole, 5.5 GB in Icarus), zm_demap, zm_mimo, zm_adapt, zm_ingress and zm_tr on the present RTL, the other units on earlier RTL that later changes left as it was | `make gates` |
| [Gate-level smoke test](doc/verification.rst#gate-level-smoke-test) | passes with each unit's netlist, zm_cpr, zm_demap, zm_mimo, zm_ingress, zm_tr and the three zm_adapt pieces (2,931,428 cells in all) on the present RTL, the others on earlier RTL that later changes left as it was; each zm_adapt piece also passes the blind QPSK acquisition with adaptation on, its boundary equal to the model, at P=4, where the rules above P=8 do not exist | `make gates`, `make gates-blind` |
| [Directed reconfiguration](doc/verification.rst#reconfiguration-traffic-and-reset) and token order | all 10 directed cases pass, token on the same beat at every unit under `zm_token_chk` | `test_top_reconfig`, `test_top_token` |
| [Fixed-tap acquisition](doc/verification.rst#acquisition-and-smoke-tests), QPSK and 16QAM at 20 dB | lock after 2.79 superframes, every unit boundary bit-exact, 0 bit errors in QPSK and bit errors within the white-noise bound in 16QAM | `test_top_acquire` |
| [Blind acquisition](doc/verification.rst#acquisition-and-smoke-tests) | QPSK at 20 dB 19.51 / 19.42 dB with 0 bit errors, 16QAM at 22 dB 20.74 / 20.61 dB | `test_top_blind` |
| [Adaptation options](doc/verification.rst#equalization-and-adaptation) after blind acquisition | centering from taps three symbols off centre: three shifts in CMA, centroid within 0.105 taps after them, 0 bit errors; leakage: tap energy 0.009 dB from the leakage rule (tolerance 0.25 dB); blocks of four beats: zm_mimo and zm_adapt bit-exact, output SNR 0.03 / 0.07 dB short of the blind margin (expected failure) | `test_top_blind` |
| [Smoke tests](doc/verification.rst#acquisition-and-smoke-tests) at P=4, 16 and 64 | lock, every boundary bit-exact, 0 bit errors | `test_top_smoke`, `make test-p64-top` |
| [Timing range](doc/verification.rst#timing-recovery), sender at exactly +/-200 ppm, ten superframes after lock | no restart or slip, word within 0.60 ppm of the sender, interpolator offset within 0.30 samples and recentred within 0.05 samples | `test_top_directed[TimingRangeEdgeUp]`, `[TimingRangeEdgeDown]` |
| [Recovery](doc/verification.rst#restarts-and-recovery) from LOS, watchdog, frame loss, pilot EVM, singularity and slips | each restarts with its cause and relocks within 1.65 to 3.30 superframes | `test_top_recovery`, `test_top_directed`, `test_top_blind` |
| [Corrupted training, EVM blocks and COMMIT strobes](doc/verification.rst#restarts-and-recovery) | one corrupted training counts one miss with no restart; three in a row restart FRAME from LOCKED 5 clocks after the third miss; `EVM_SHIFT` lowered inside a block gives no restart on a 30 dB link; with `EVM_MAX` 1 DD holds with no LOCKED until the limit is raised; a `COMMIT` write with `pstrb` 0 arms, refuses and flags nothing | `test_top_causes` |
| [Cause order](doc/verification.rst#restarts-and-recovery) of a dead input between gaps, a weak input and a slip while a miss is counted | WAIT 7 clocks after the fourth dead beat with cause LOS; a SLIP restart, then WAIT 3 clocks after the first low-power strobe with cause LOS; the held slip restarts the sequencer 5 clocks after the next training check passes | `test_top_causes` |
| [Frequency ramp](doc/verification.rst#frequency-and-phase-recovery) from +0.05 to -0.05 Rs over four superframes while locked, blind | no restart, no uncorrectable or timing slip, 0 bit errors | `test_top_directed[FrequencyRampThroughZero]` |
| [Monitoring](doc/verification.rst#monitoring) | pilot SNR 16.09 / 15.67 dB at 16 dB (float 16.06 / 15.13 dB), training BER inside the 99.9 % interval, captures equal to the driven and cpr streams | `test_top_mon`, `test_mon_against_model` |
| [Reset](doc/verification.rst#reconfiguration-traffic-and-reset) in mid-traffic | every unit equal to its model from the first clock after reset, top level relocks 2.16 superframes after the host restarts acquisition, 0 bit errors | `test_reset_units`, `test_top_reset` |
| [Simulation speed](doc/verification.rst#testbench) (2,000 beats per second) | 3,177 to 3,228 beats per process second on the earlier machine; 1,427 (1,903 for the simulator alone) on the slower machine of the last CI run, below the target | `make speed` |

## Known issues

Each line is a missed target, a failing test kept in the suite as an
expected failure (which still runs), a test left out of CI, a feature not
yet built or a limit, with its reason. Each title links to its detail in
the verification document.

- [Half turn at a reference](doc/verification.rst#half-turn-at-a-reference). zm_cpr still ends its lock on a half-turn reference error and the sequencer restarts, which cost 3.88 superframes once at the reset phase-search window on a 16 dB link where a correction would lose one pilot interval, because the correction needs zm_mon and the sequencer to change as well.
- [Symbol errors under random commits](doc/verification.rst#symbol-errors-under-random-commits). The reconfiguration target is not met (expected failure), because 3 symbol errors fall in 51 superframes, all far from any commit and at a rate that white noise at the present implementation loss explains.
- [Errors before a tracker step commit](doc/verification.rst#errors-before-a-tracker-step-commit). `TrackerStepUnder16qam` is an expected failure, because its first output superframe, before the commit, has 2 symbol errors where white noise gives 0.07.
- [Simulation speed in CI](doc/verification.rst#simulation-speed-in-ci). `SpeedFull` is an expected failure in CI only, because coverage counters and seven other workers once brought the bench below 2,000 beats per second. On the slower machine of the last CI run, `make speed` itself read 1,427 beats per process second, below the target, with the simulator alone at 1,903.
- [Accuracy at P=64](doc/verification.rst#accuracy-at-p-64). `test_top_accuracy_p64[8112]` is an expected failure, because its Y output reads 16.67 dB in the superframe measured, 0.13 dB under the target and 0.87 dB under the float model, in a dip between 16.2 and 17.8 dB by eighths of a superframe whose cause was not found. At P=64 the outputs read about 16 dB in the first superframe after LOCKED, 1.5 dB above the reset pilot EVM limit, so a 64-pilot block can still end a lock (seed 8419 of the channel without CD, 1 of the 40 runs of the two acquisition targets).
- [Targets outside CI](doc/verification.rst#targets-outside-ci). The acquisition, cycle-slip and 50-commit targets run only from `make targets`, because they do not fit the CI time, and acquisition seed 8200 locks 5 beats past the four-superframe bound (19 of 20 are met), 8 clocks later than with the one-block cpr hold.
- [Short EVM blocks in DD](doc/verification.rst#short-evm-blocks-in-dd). DD waits for a pilot EVM result of eight pilots before LOCKED, which costs about 75 clocks at P = 8, and 64 beats more for each block that does not pass, and which a link within about 3 dB of the `EVM_MAX` limit can pass by chance before the first full block ends its lock with cause EVM.
- [CI time](doc/verification.rst#measured-runs). The last CI run took 16,278 s of CPU and 2,736 s of wall time on a machine that ran `make speed` at 1,427 beats per process second against 3,177 before, where the run before took 8,857 s of CPU, so CI is above the 7,200 s aim on either machine and would take at least 136 minutes on two cores of the slower one, past the 120-minute limit, and no two-core run was made.
- [Cases outside CI](doc/verification.rst#continuous-integration). The P=64 cdeq cases (`make test-p64`) and the P=4 and P=16 top-level smoke tests (`make test-sizes`) run outside CI to cut its CPU time, and both targets passed before the move.
- [P=64 top level in CI](doc/verification.rst#p-64-top-level). It runs once and without coverage, because its build takes about 1,200 s of CPU and 6.7 GB.
- [Verilator cost of the Booth rows](doc/verification.rst#p-64-top-level). The radix-8 Booth rows of zm_mimo halve its cells but raise the Verilator memory, so CI starts the P=64 top level only after the P=64 lint (350 s of CPU, 6.8 GB) has ended.
- [Step sizes that lose lock](doc/verification.rst#step-sizes-that-lose-lock). A faster `MU_TRK` or `MU_DD` than the reset value can lose lock in 16QAM, because the tracker gains spread more, so the 50-commit run draws only slower shifts.
- [Phase-search lock count](doc/verification.rst#phase-search-lock-count). At the reset phase-search window a 16 dB link can stay in CPR, because the slip score keeps zm_cpr from locking while one polarization slips every few pilots and the equalizer leaves CMA only after the lock, so such a link needs `CPR_CTRL.HALF` 15 with the score check off (`LOCK_SCORE` 63).
- [Fixed taps across a frequency sign change](doc/verification.rst#fixed-taps-across-a-frequency-sign-change). Fixed taps serve one band only, so the sign-change test writes one tap set for both signs, and each turn costs one restart with cause SLIP.
- [Word-path compensation](doc/verification.rst#word-path-compensation). The timing loop is compensated exactly only when `TR_PATH` matches the word path, because the compensation assumes that path.
- [Timing aid](doc/verification.rst#timing-aid). The aid slows lock at P=4 to 16 to about 100 blocks, so clear `TR_CTRL.AID` where the PI loop alone pulls in, and far past the rails of the synthesizer word (about 890 ppm) the timing phase can be lost without a slip flag.
- [Frequency ramp rate by P](doc/verification.rst#frequency-ramp-rate-by-p). The ramp through zero runs at P=8 only, and by the rule of the zm_foe aid the fastest ramp it follows falls with P, to about 0.031 Rs a superframe at P=64 against the 0.025 of the case, which has not been run.
- [Return from beyond the timing range](doc/verification.rst#return-from-beyond-the-timing-range). After four superframes at 500 ppm, past the rail of the synthesizer word, and the return to +190 ppm the integrator takes about three superframes to unwind and the sequencer waits in CPR until its timeout, so `TimingBeyondRange` sets the acquisition timeouts to four superframes, where the reset timeouts last 1,024 superframes at P=8.
- [Distance precision of the phase search](doc/verification.rst#distance-precision-of-the-phase-search). The cpr distance lanes keep the 12-bit rotation, because a 7- or 8-bit rotation lost 0.18 dB on Y at 16 dB in the float receiver, and the mirror-phase sharing that made them 30 % smaller rests on an exhaustive simulation against the former RTL that is not kept, because no proof finished.
- [Place of the interpolator slip](doc/verification.rst#place-of-the-interpolator-slip). The test lands the slip on a timing block boundary but does not choose its place in the frame.
- [Synthesizer word in the testbench](doc/verification.rst#synthesizer-word-in-the-testbench). A word can reach the samples up to eight beats late, because the ADC driver makes beats eight at a time, and the word-path unit tests leave this out.
- [Frequency aid at low SNR](doc/verification.rst#frequency-aid-at-low-snr). The foe aid stays on and the word jitters by about 1e-4 Rs, because the lock count cannot fill.
- [Loss-of-lock EVM limit at low SNR](doc/verification.rst#loss-of-lock-evm-limit-at-low-snr). The reset `MON_LOL.EVM_MAX` keeps the sequencer out of LOCKED below about 14.5 dB pilot SNR, so the host must raise it for such links.
- [Cause order with long gaps](doc/verification.rst#cause-order-with-long-gaps). The three cause-order rules run in `test_top_causes`, but the specification states no order of LOS against a slip for a dead input whose beats arrive further apart than the chain latency to zm_cpr, and such gaps were run only once, outside the suite.
- [Monitor windows and capture depth](doc/verification.rst#monitor-windows-and-capture-depth). The P=64 capture macros are used at half depth, because no shallower macro exists, and the 16QAM training BER reads about two thirds of the data BER.
- [Coarse frame search margin](doc/verification.rst#coarse-frame-search-margin). The training clears the threshold by only 0.14 at 10 dB, because the three-bit code search lowers the ratio by about 0.1, and the Y row shift corrects only offsets of one or two symbols.
- [Regressor lane overlap](doc/verification.rst#regressor-lane-overlap). zm_adapt gives wrong FIR gradients on a regressor bus without the lane overlap of zm_mimo, as the specification states.
- [Output SNR with blocks of four beats](doc/verification.rst#output-snr-with-blocks-of-four-beats). `LongBlocks` is an expected failure, because with `ADAPT_CTRL.BLOCK` 2 its first output superframe reaches 20.50 / 20.48 dB at 22 dB, and Y falls 0.02 dB short of the 1.5 dB margin of the blind cases, although zm_mimo and zm_adapt match their models.
- [Centering driven by written taps](doc/verification.rst#centering-driven-by-written-taps). The top-level centering case starts from taps written off centre, because no channel condition of the testbench moves the FIR energy, so centering of energy that walks during CMA is run in no test.
- [Bit-error bound in 16QAM](doc/verification.rst#bit-error-bound-in-16qam). The 16QAM acquisition tests allow the white-noise count of bit errors, because noise alone gives a few symbol errors per superframe at 20 dB.
- [Ideal FIR run on the accuracy channel](doc/verification.rst#ideal-fir-run-on-the-accuracy-channel). The floor study on the accuracy channel is an expected failure, because its run with the FIR at the known channel falls 0.36 dB below every loop real on Y while the tracker and rotation keep adding their CMA noise.
- [Float receiver timing and modes](doc/verification.rst#float-receiver-timing-and-modes). The float model of the accuracy bound uses the P=8 loop delays of zm_adapt at every P, which are also those of P=64 but differ by a clock or two at P=4 and P=16, changes its FIR error at a fixed beat and on its own frame search rather than by the sequencer, reads the pilot references from its first decision, has its own timing loop and has no tap centering.
- [Scope of the results](doc/verification.rst#scope-of-the-results). Every synthesis figure is before placement, with no buffer tree on a net of high fanout, and a unit of more than one million cells is timed in parts, so at P=64 the fanout of the zm_tr Farrow select and fraction copies and of the zm_mimo matrices into their lanes is timed in pieces without the load of the lane pins.
- [Layouts not run again](doc/verification.rst#layout). zm_ctl, zm_ingress_sample, zm_cdeq_fft_stage, zm_adapt_dd and zm_cpr_hold were laid out on the present RTL and settings before `make pnr` took every unit, and were not run again since, and all 17 layouts have not yet been run in one call of `make pnr`.
- [zm_cdeq layout](doc/verification.rst#zm-cdeq-layout). zm_cdeq is represented by one FFT stage and one coefficient bin laid out alone, because the whole unit is past 40,000 cells at P=4.
- [Unit outputs through logic](doc/verification.rst#unit-outputs-through-logic). The tracker and rotation words and `ad_centroid` of zm_adapt are formed by logic after their last flop, so a path through them is timed only in two halves and `make elab` leaves them out of its check of registered outputs.
- [Modules laid out alone](doc/verification.rst#modules-laid-out-alone). A repeated module laid out alone is checked only up to its ports, so fan-out nets, the zm_foe alignment product and the zm_ingress coefficient updates are in no layout.
- [Gate-level reset check](doc/verification.rst#gate-level-reset-check). The mimo lanes and the adapt modules without reset drive X in the check, because those netlists would need 13 to 33 GB in Icarus.
- [Gate-level smoke test](doc/verification.rst#gate-level-smoke-test). The netlists are of the small build (P=4), so the zm_adapt rules above P=8 are checked at gate level by no run, and the whole top level as one netlist has not been run, because each netlist is run in place of its unit instead.
- [Mutant proofs and waivers](doc/verification.rst#status). Rows 08, 09, 11 and 25 rest on eqy proofs that CI does not rerun, rows 13 and 28 are waived, and rows 18, 26 and 29 apply their fault to rewritten lines.
- [Token-order proof in parts](doc/verification.rst#limits). Each unit is proved on its RTL at the small build only, and the whole chain on a model whose composition with the unit proofs is argued, not proved. `zm_token_chk` checks the whole chain in every top-level simulation.
- [Recorder sampling edge](doc/verification.rst#recorder-sampling-edge). An input changed in the first half of a clock shows in that clock's record, because the recorder samples on the falling edge.
- [Register header kept by hand](doc/verification.rst#register-header-kept-by-hand). `sw/zm_regs.h` is kept in step with `rtl/include/zm_regs.vh` by hand, and `test_regs_header` checks that they agree.
