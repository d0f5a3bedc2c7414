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

- Lane deskew of 0 to 16 samples, DC removal, Gram-Schmidt IQ
  orthogonalization and AGC per polarization (zm_ingress).
- Overlap-save chromatic-dispersion compensation with a 4P-point FFT and
  IFFT per polarization and two coefficient banks loaded over APB
  (zm_cdeq).
- Timing recovery with a cubic Farrow interpolator, a Godard detector, a PI
  loop that steers the sampling synthesizer, a frequency-acquisition aid
  from the band-edge phasor's angle and a recentering term (zm_tr).
- 2x2 T/2-spaced butterfly FIR with a rotation stage ahead of it and a
  polarization tracker after it, frame alignment at its input (zm_mimo).
- Blind and decision-directed adaptation in zm_adapt: CMA, radius-directed
  updates, pilot-aided DD-LMS, tracker and rotation-stage updates,
  leakage, tap centering, convergence detection, singularity detection
  with Y-row re-seed, row exchange and Y-row shift.
- Training correlation with polarization-swap detection, superframe
  counting and frame tags (zm_sync), frequency-offset estimation and NCO
  (zm_foe), blind phase search with quadrant references (zm_cpr), max-log
  demapping with pilot noise variance (zm_demap).
- Monitoring (zm_mon): LOS, watchdog and LOL, pilot SNR, EVM and MSE per
  polarization, a training-symbol BER estimate, the coarse and fine
  frequency readout, and a 4,096-entry capture buffer of raw ADC samples
  or cpr output symbols, written one whole beat per clock.
- Hitless reconfiguration: shadow, pending and active banks, one commit on a
  programmed superframe with a token that travels with the data (zm_ctl).
- Acquisition sequencer with per-state timeouts and automatic recovery.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, eqy, OpenSTA and the ASAP7 platform of the OpenROAD flow
scripts (`$FLOW_HOME`), and Python 3.11 with the packages pinned in
`requirements.txt` (cocotb 2.1, pyuvm, NumPy, SciPy, pytest).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four builds |
| `make test` | every unit and top-level test that fits CI (`python3 -m pytest -n <cores> dv/tests`) |
| `make test-p64` | the P=64 cdeq cases, on their own build |
| `make test-p64-top` | the P=64 top-level smoke test (outside CI) |
| `make targets` | the acquisition (20 seeds), cycle-slip and 50-commit reconfiguration targets (outside CI) |
| `make speed` | simulated beats per second of the P=8 top level |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutant table's rows of the units listed in `dv/mutants/joined.txt` |
| `make coverage` | line, branch and cover-property coverage of the runs of `ZM_COVERAGE=1 make test` |
| `make synth` | Yosys and OpenSTA on ASAP7 at the slow corner, unit by unit |
| `.ci/run` | installs the Python packages, then runs lint, elab, test and test-p64 with coverage on, coverage, formal and mutants |

The test command is `make test`. Builds and test runs go to `build/`.

| Build | P | NTAPS | NPHASES | File list |
|---|---|---|---|---|
| main | 8 | 15 | 32 | `rtl/build_main.f` |
| small | 4 | 25 | 16 | `rtl/build_small.f` |
| mid | 16 | 7 | 64 | `rtl/build_mid.f` |
| default | 64 | 15 | 32 | `rtl/build_default.f` |

## Documents

- `doc/architecture.rst`: the chain, streams, tags, framing and commit.
- `doc/interface.rst`: ports, registers, windows and request outcomes.
- `doc/units/`: one specification per unit.
- `doc/design_review.rst`: plan review findings and the tests that cover them.
- `doc/testplan.rst`: features, cover points and tests.
- `doc/verification.rst`: proofs, mutants and their results.

## Measured results

Every figure below was measured on the main build (P=8) unless it says
otherwise, by the test or make target named beside it.

| Result | Figure | Test or target |
|---|---|---|
| cdeq against a float overlap-save, input at -18 dBFS | 52.1, 49.5 and 46.1 dB SNR at P = 4, 8 and 16 | `test_cdeq[*-overlap_save]` |
| cpr with 26 forced phase steps, including symbol 16,330 and the next training | 0 uncorrected symbols | `test_cpr_main[slips_corrected]` |
| cpr through test-phase counts 32, 16, 32, 16, 32 and both formats | 0 symbol errors | `test_cpr_main[commit_count_and_format]` |
| timing pull-in from -200 / +200 ppm with the frequency aid | lock by block 100 / 100 at P=4, 98 / 98 at P=8, 98 / 98 at P=16, 123 / 120 at P=64, no slip, largest interpolator offset 0.81 samples | `test_tr_unit::test_tr_pull_in`, `test_tr_recentering` |
| timing loop on a clock ramp from -200 to +200 ppm at 1 ppm per block | no slip, largest offset after lock 1.52 samples at P=8 and 1.90 at P=16 | `test_tr_unit::test_tr_ramp[8]`, `[16]` |
| sender clock 100 ppm beyond the synthesizer range (P=16) | a slip every 38 to 40 blocks against 39.1 expected, timing phase held | `test_tr_unit::test_tr_forced_slip` |
| interpolator slip at the top level, sender at 230 ppm | one slip counted, flagged at tr and tagged at mimo, restart from LOCKED with cause SLIP, relock 1.65 superframes after the clock returns to 190 ppm, 0 bit errors | `test_top_directed[InterpolatorSlipOnBlockBoundary]` |
| carrier offset of -0.24 Rs, the edge of the coarse estimator's range | locked, every boundary bit-exact | `test_top_directed[FrequencyEdgeDown]` |
| fixed-tap acquisition from reset at 20 dB, QPSK seeds 1101, 1102, 1103 | locked (1102 after 2.79 superframes), every unit boundary bit-exact, 0 bit errors, output SNR 17.67 / 17.69, 18.78 / 18.77 and 18.41 / 18.17 dB against 19.28 / 19.24, 19.34 / 19.30 and 19.41 / 19.35 dB for the float receiver | `test_top_acquire` |
| fixed-tap acquisition from reset at 20 dB, 16QAM seeds 1601, 1603 | locked, every unit boundary bit-exact, bit errors within the white-noise bound, output SNR 18.42 / 18.57 and 18.54 / 18.48 dB against 19.12 / 19.20 and 19.18 / 19.04 dB | `test_top_acquire` |
| token on the same beat at every unit, three commits with gaps | passes with the bound checker `zm_token_chk` | `test_top_token` |
| blind acquisition from reset, QPSK at 20 dB | locked after 2.03 superframes, output SNR 19.70 / 19.60 dB (X / Y), 0 bit errors | `test_top_blind[BlindQpsk]` |
| blind acquisition, 16QAM at 22 dB | output SNR 21.27 / 21.19 dB, 0 bit errors | `test_top_blind[Blind16qam]` |
| blind 16QAM at 18 dB with 1 Mrad/s SOP rotation after / before the DGD (seed 3001) | lock after 3.05 superframes, output SNR 17.38 / 17.42 dB (BER 4.9e-4) and 17.51 / 17.57 dB (BER 3.4e-4) | `test_top_blind[SopAfterDgd]`, `[SopBeforeDgd]` |
| both outputs on one source at the start | SINGULAR, re-seed and lock after 3.17 superframes without a host write | `test_top_blind[SingularRecovered]` |
| zm_adapt against its chain model on every clock while it adapts | bit-exact: 8,751 tap, 8,751 tracker and 8,746 rotation loads (BlindQpsk), 10,831 / 10,831 / 10,826 (Blind16qam), 10,848 / 10,848 / 10,845 with the re-seed (SingularRecovered), 12,927 / 12,926 / 12,921 with the Y row shift (YOutputLate) | `test_top_blind` |
| 16QAM data windows against the frame threshold (0.75) | 0.52 at most on any pair, 1.00 on the training | `test_top_acquire[Acquire16qam1602]` records replayed through the sync model |
| zm_foe fine loop with the pilot-difference frequency aid, no trainings | lock at beat 346 of 2,048 (P=8), 218 of 1,024 (P=16), 117 of 256 (P=64) | `test_foe_unit[aid_pulls_in_without_trainings]`, `test_foe_aid` |
| fixed-tap smoke test on the small build (P=4, 300 ps/nm) | lock after 2.86 superframes, every boundary bit-exact, 0 bit errors | `test_top_smoke[small]` |
| blind acquisition within four superframes, 20 seeded 16QAM channels at 18 dB (random frequency offset, CD, DGD, polarization and clock offset) | 18 of 20 locked, 8200 and 8215 missed (target 19 of 20, not met) | `make targets` (`test_top_acquisition_19_of_20`) |
| float receiver on the accuracy channel, blind (seed 8101) | 17.04 / 17.05 dB output SNR, BER 8.1e-4 | `test_channel::test_float_receiver_accuracy_channel` |
| directed reconfiguration cases (training, unlocked, rebase, in-flight rebase, too close, second commit, cancel, CD bank refusal, phase count under 16QAM, format change on its programmed beat) | all 10 pass | `test_top_reconfig` |
| gaps in `adc_valid` in the training, a pilot block and across a commit; a format change under traffic; reset in mid-traffic with an APB access in the first clock after it | pass | `test_top_traffic` |
| timing pull-in through the synthesizer at +200 and -200 ppm at the top level | locked, bit-exact | `test_top_directed[PullInUp]`, `[PullInDown]` |
| timing pull-in at +40 ppm with the frequency aid cleared (PI loop alone) | lock at block 17, no slip, model bit-exact, aid round count 0 | `test_tr_unit::test_tr_pull_in_without_aid[8-40]` |
| swapped polarizations with taps for the unswapped channel | lock after 2.79 superframes, every boundary bit-exact, 0 bit errors | `test_top_directed[SwappedPolarization]` |
| 16-sample deskew on the I or the Q lanes | lock after 2.79 superframes, every boundary bit-exact, 0 bit errors | `test_top_directed[DeskewIOnLanes]`, `[DeskewQOnLanes]` |
| loss of signal from an all-zero input, a saturated input and `adc_valid` held low for 3 x 4,096 clocks | cause LOS, LOS and WATCHDOG with their interrupts, relock 3.30, 3.30 and 2.79 superframes after the input returns, first output superframe whole with 0 bit errors | `test_top_directed[LosAllZero]`, `[SaturatedInput]`, `[LosValidLow]` |
| frame loss (corrupted trainings) and pilot-EVM loss of lock | causes FRAME and EVM with their interrupts, relock 3.01 and 1.81 superframes after the restart, `llr_sof` on symbol 0, 0 bit errors | `test_top_recovery` |
| pilot SNR and EVM at 16 dB, QPSK (seed 9201) | 16.19 / 15.79 dB and 15.5 / 16.2 %, float receiver 16.06 / 15.13 dB | `test_top_mon[PilotSnrEvm]` |
| raw and symbol capture, host, LOS, LOL, slip and commit triggers | records equal to the driven ADC beats and to the cpr output, across random gaps; a half-turn phase step triggers a symbol record with cause SLIP that holds the step | `test_top_mon` |
| training BER estimate, QPSK at 8 dB after acquiring at 10 dB (`MON_LOL.EVM_MAX` at 50 %) | 21 errors in 2,048 training bits (1.03e-2) against a counted data BER of 9.1e-3, inside the 99.9 % interval | `test_top_mon[TrainingBer]` |
| 50 random commits at 22 dB after blind acquisition (seed 4101) | loss of lock after commit 2 of 50 (expected failure, see known issues); zm_adapt bit-exact against its chain model over all 17,700 clocks, through the commits, the loss of lock and the frame search after it | `make targets` (`test_top_reconfig[RandomCommits]`) |
| commit of the tracker step `MU_TRK` from 8 to 6 alone, 16QAM at 22 dB | spread of the output gains rises from 1.9 / 2.5 % to 7.2 / 7.5 %, pilot-EVM loss of lock within half a superframe (expected failure) | `test_top_reconfig[TrackerStepUnder16qam]` |
| synthesis at the slow corner, 2.5 ns, before placement, flat | zm_ctl 6,786 cells, +1,238 ps; zm_mon 36,243 cells with two fakeram7_2048x39, +785 ps; zm_foe 164,104 cells, 22,262 um2, +556 ps (atan stage of the coarse estimator); zm_ctl at P=64 6,757 cells, +1,142 ps | `make synth SYNTH_UNITS=<unit>` |
| synthesis at the slow corner, 2.5 ns, hierarchical (each module mapped once, area over every instance) | zm_cdeq 856,598 cells, 126,000 um2 (coefficient multiply 319,673 cells, FFT 2 x 132,468, IFFT 2 x 127,897), +744 ps, 0 of 111,175 endpoints failing; zm_demap 70,484 cells, 9,310 um2, +874 ps; zm_ctl 8,337 cells, +899 ps; zm_mimo 3,010,004 cells, 387,795 um2 (8 lanes x 313,165), area only | `make synth SYNTH_UNITS=<unit> SYNTH_HIER=<unit>` |
| line and branch coverage of the RTL over every CI simulation, as Verilator counts them (`--coverage-line`, where a continuous assignment without a condition is no point), and the cover properties of the bound checkers | 99.2 % of lines (4,547 of 4,585), 98.8 % of branches (5,281 of 5,345), 8 of 8 cover properties; every unit at 94 % or more | `make coverage` after `ZM_COVERAGE=1 make test` and `make test-p64` (CI) |
| commit stage, commit engine with rebases, sequencer progress bound, token order along the chain at P = 4, 8, 16 and 64 | proved (unbounded) | `make formal` |
| simulation speed of the whole P=8 bench, quiet machine | 1,052 beats per process second (1,134 without the boundary probes, 2,109 for the simulator alone) | `make speed` |
| boundary recorder against VPI reads in one run | 11,535 records of 160 nets, 1,112 LLR beats and 11,410 cpr beats equal | `test_top_recorder` |
| P=64 top-level Verilator build | 51 minutes wall on a loaded 8-core machine, 3,094 s CPU, peak 4.4 GB | `make test-p64-top` |

## Known issues

Each line is a missed target, a failing test kept in the suite (marked as
an expected failure, which still runs), a test left out of CI, or a
feature not yet built, with its reason.

- The accuracy target is not met (`test_top_accuracy`, expected
  failure). The accuracy channel locks after 4.06 superframes, then the
  output falls to 1.63 / -4.12 dB against the float model's 17.04 / 17.05
  dB. During the three superframes of blind modes the tracker and
  rotation matrices take on gain (singular values 1.04 / 0.70 for the
  rotation), and the tracker diverges after lock (largest singular value
  2.6). Keeping both matrices unitary stopped the drift, but the accuracy
  case then restarted with cause SLIP within 60 clocks of LOCKED and the
  SOP case lost lock, so that change is not in the design. The float
  receiver reaches DD about one superframe after the start, the
  sequencer about three.
- The acquisition target is not met: 18 of 20 seeded channels lock within
  four superframes, against 19 required (8200 and 8215 are still in CPR
  after four superframes; `test_top_acquisition_19_of_20`). The
  cycle-slip target fails before it starts, because none of its four
  16 dB runs on the accuracy channel reaches LOCKED within four
  superframes (8301 to 8303 stay in CPR, 8304 in DD;
  `test_top_cycle_slips`). Both run from `make targets`, outside CI,
  because 20 acquisitions and four 10^6-symbol runs do not fit the CI
  time. In `make test` they show as skipped.
- The reconfiguration target fails (`test_top_reconfig[RandomCommits]`,
  `make targets`, outside CI because it runs 17 to 55 minutes). Commit 1
  switches QPSK to 16QAM with the tracker step `MU_TRK` from 8 to 6, a
  value inside the drawn range. The tracker and rotation matrices then
  swing the output gains between 0.64 and 1.22, 80 symbol errors fall in
  the next superframe (78 in Y, in bursts where the Y gain swings), and
  a cpr half-turn error ends lock after commit 2 (CAUSE 0x00010083).
  `test_top_reconfig[TrackerStepUnder16qam]` reproduces it with the
  tracker step alone. The tracker and rotation loops follow the CMA
  error in every mode, which is noisy in 16QAM, and a four times larger
  step makes that worse; this cause is not yet confirmed. The CMA and RDE
  step shifts have no effect in LOCKED, so for them only the token and
  `ACT_MU` are checked.
- `test_model_rtl[adapt-main]` and `[adapt-small]` are expected failures.
  The zm_adapt chain model is timed against the top-level records, where
  the detector magnitude of the reset taps shows in ADAPT_STATUS one clock
  after reset; in the unit harness the RTL shows it two clocks after the
  reset is released. By reading the RTL: the DET field is a reset
  register loaded from a detector pipeline that is not reset, so in the
  first clocks after a reset shorter than that pipeline it shows what the
  pipeline held. The top-level runs hold reset long enough, the unit
  harness (two and three clocks of reset) does not. Gating DET with the
  detector's own live flags, in the RTL, model and specification, would
  make it defined. The unit harness stops at that first status event, so
  it checks nothing of zm_adapt after it.
- The top-level runs never use tap centering (CSHIFT stays 0), blocks
  longer than one beat or leakage, so the chain model of zm_adapt checks
  these only through the unit-level rules (`test_adapt_update_rules`).
  The zm_adapt replay adds 1.5 to 6 minutes to each blind test.
- `test_top_acquire[Acquire16qam1602]` is an expected failure. It locks
  on the training after 2.79 superframes, but its output SNR (17.9 / 18.0
  dB) is about 1.2 dB below the float receiver's (19.1 dB), so its BER
  (1.6e-4 to 2.0e-4) is above the white-noise bound of the test
  (1.1e-4). No 16QAM data window reaches the 0.75 frame threshold (0.52
  at most), so the false frame detection seen with the former 0.5
  threshold no longer occurs.
- In 16QAM at 20 dB the acquisition tests bound the bit errors by the
  white-noise count at the float receiver's SNR rather than requiring
  zero, because a few symbol errors per superframe are expected from noise
  alone there. QPSK cases require zero bit errors.
- With fixed taps, QPSK seeds 1101 and 1103 come out 1.0 to 1.6 dB below
  the float model at 20 dB, and 16QAM seeds 1601 and 1603 about 0.6 dB.
- Directed expected failures (`test_top_directed`): FrequencyEdgeUp and
  FrequencySignChange lock at +0.24 Rs after 2.79 superframes, then
  restart with cause EVM about 1.25 superframes later, with the timing
  loop settled (synthesizer within 10 ppm). The cause is not yet found;
  -0.24 Rs passes. QuarterTurnSlips (50 degree steps, as in the cpr unit
  test) holds lock and counts the slips (9 for 5 steps) without an
  uncorrectable slip, but at the top level the phase search turns
  gradually across its window, so no slip candidate is seen at the step
  and up to 81 symbols of a superframe leave rotated. This follows the
  candidate rule of the cpr specification, which must change to pass.
- The interpolator slip of `test_top_directed[InterpolatorSlipOnBlockBoundary]`
  lands on the first beat of a timing block (512 samples), but its place
  in the frame is not chosen by the test. After the timing aid hands
  over, the synthesizer word can swing by several tens of ppm for about
  40 blocks while the recentering term takes over the phase preset.
- On an all-zero or saturated input the first restart is SLIP, not LOS,
  because cpr flags an uncorrectable slip about 110 clocks in, while LOS
  is decided once per ingress statistics period (1,024 beats at P=8). The
  LOS cases accept this order. A corrupted training likewise ends lock
  with cause SLIP on the first corrupted superframe under the default
  settings, so `test_top_recovery[FrameLossRecovered]` turns off the EVM
  cause and the foe training update to reach the FRAME cause.
- With the reset `MON_LOL.EVM_MAX` (18.75 %) the sequencer cannot reach
  LOCKED below about 14.5 dB pilot SNR. The host must raise it for
  low-SNR links, as `test_top_mon[TrainingBer]` does.
- At P=8 the CMA state takes about 1,780 beats because the timing aid
  measures 32 blocks before the PI loop starts, and the frame search can
  then wait a whole superframe for the next training.
- `test_top_smoke[mid]` (P=16, seed 6416) is an expected failure: it
  locks after 2.79 superframes (0.25 in FOE), but the cpr pilots run at
  20 to 30 % RMS error against the 18.75 % pilot-EVM limit, so a loss of
  lock follows about 250 clocks after LOCKED and no two whole superframes
  are checked. The sync training-check model also differs from the RTL
  at the first check after the rebase in that run (clock 4,233: model
  pass, RTL miss).
- `test_top_smoke_p64` has not run since the foe frequency aid went in:
  the P=64 top level takes 51 minutes to build on a quiet machine and
  over an hour on a loaded one. Its last run, before the aid and the
  polarization alignment, stayed in FOE (STATUS 0x1184). It runs from
  `make test-p64-top`, outside CI, because of its build time.
- When the SNR is too low for the foe lock count to fill, the frequency
  aid stays on and the frequency word jitters by about 1e-4 Rs at P=16.
- The whole bench runs at 1,052 beats per process second at P=8 on a
  quiet machine, against a budget of 2,000 (`test_top_speed[SpeedFull]`,
  expected failure). The simulator alone reaches 2,109; the ADC driver,
  the channel and the bench streams take the rest. A top-level test
  spends most of its time replaying the unit models against the records
  afterwards (cdeq, sync, cpr and mimo the largest).
- The recorder samples on the falling edge, so an input changed in the
  first half of a clock (the asynchronous reset in
  `test_top_traffic[ResetMidTraffic]`) shows in that clock's record.
- Only one float-receiver seed tracks the accuracy channel: with seed
  7001 the float receiver loses its Y output (expected failure). Its
  decision loop has one 64-symbol block of delay against 46 clocks in
  hardware.
- zm_adapt relies on the overlap of zm_mimo's regressor lanes (lane k at
  sample n equals lane k-1 at sample n-2); a regressor bus without it
  gives wrong FIR gradients. The specification says so.
- zm_adapt has not been synthesized. By reading, the tap write, the
  tracker and rotation writes and the block sum each do more than one
  multiply or two adds in one stage, and the tracker loop is exactly at
  its 10-clock budget. The 64-beat regressor history is flops (138 kbit at
  P=64), because it needs a write and a read every clock and the RAM
  wrapper has one port.
- `make synth` has results for zm_ctl, zm_demap, zm_mon, zm_foe and
  zm_cdeq on the main build, zm_mimo's area, and zm_ctl at P=64. The
  others did not finish on a shared machine: zm_ingress (ABC mapping
  unfinished after 95 minutes), zm_tr and zm_sync (stopped before ABC),
  zm_adapt (stopped in the `share` pass), zm_cpr (flat it ran out of
  memory at about 17 GB, and hierarchical its window module alone went
  past 7 GB), and zm_mimo's timing (OpenSTA on its 3.0 million-cell
  netlist went past 7 GB). No failing path is known in the units
  synthesized, so nothing was pipelined from a synthesis result. The
  whole main build does not finish coarse synthesis within 48 minutes,
  so synthesis runs unit by unit. zm_mimo at 3.0 million cells for P=8
  (313,165 per lane) is out of proportion and has not been restructured. `make pnr` and the gate-level check from X are not
  built. Paths at risk, by reading: the cpr slicer stage, the mimo sum
  tree, the adapt stages above, the foe polarization-alignment compare,
  and the zm_mon 56-bit add and the 128:1 capture read mux at P=64.
- The zm_sync correlation sums are direct form, 32,256 adders of 13 to
  17 bits at P=64 (33,156 with the window energies, which now come from
  running sums), because the references come from run-time seed
  registers. A two-stage search would cut this by about eight, but it
  changes the detection rule. The Y row shift corrects offsets of one or
  two symbols only.
- Mutants: common, ctl, cdeq, tr, mimo, adapt, ingress, demap and mon run
  in CI. foe, sync and cpr stay out. Rows 09 and 25 (foe) are proved
  equivalent with eqy (`dv/mutants/run.py --equiv --ids 09 25`, 20 and
  24 minutes), but both waivers are already used (rows 08 and 11, each
  proved equivalent with eqy), so they count as survivors. Row 13 (sync)
  is equivalent by reasoning (the flushed symbol only enters window
  places that no candidate reads before the warm-up ends), and an SBY
  miter at P=4 timed out before its prover started. Row 28 (cpr) changes
  only outputs that the cpr specification leaves undefined at a clear.
  Rows 18 (tr) and 29 (demap) apply their fault to lines that were
  rewritten since the draw.
- The token-order proof covers a model of the chain (the real
  `zm_commit_stage` with each unit's stated latency), not the unit RTL;
  the bound checker `zm_token_chk` checks the same property on the real
  chain in every top-level simulation.
- `.ci/run` took 63 minutes on a clean clone with an empty HOME (lint and
  elab 12, test 41 with test-p64 beside it, coverage 1, formal 2, mutants
  8), against an aim of ten. The top-level tests, each several minutes of
  model replay (cdeq, sync, cpr and mimo the largest), take most of the
  test step.
- Linting the P=64 build takes about 400 s of CPU and 3.5 GB.
- At P=64 the capture macros are used at half depth, because the platform
  has no shallower macro. The SNR, EVM and BER windows are powers of two
  superframes. The 16QAM training BER estimate reads about two thirds of
  the data BER, because training symbols sit on the outer corners.
- The timing aid slows timing lock at P=4 to 16 (about 100 blocks from
  +/-200 ppm, against 17 without it); clear `TR_CTRL.AID` where the PI
  loop alone pulls in. After the handover the integral path can swing the
  word by up to 80 ppm at P=64, at exactly +/-200 ppm the word sits at its
  rail and cannot recentre, and far beyond the range (600 ppm) the loop
  can lose the timing phase without a slip flag.
- The I/Q residual bounds of zm_ingress were widened from 0.2 dB and 0.02
  to 0.4 dB and 0.04 after the first runs showed that one 8,192-sample
  estimate varies by about 0.1 dB. The tighter figures were the unit's own
  targets, not the requirements'.
- `sw/zm_regs.h` is kept in step with `rtl/include/zm_regs.vh` by hand;
  `test_regs_header` checks that they agree.
