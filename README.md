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
  from the band-edge phasor's angle, a recentering term, and a
  compensation of the synthesizer word path with its length in `TR_PATH`
  (zm_tr).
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
  or cpr output symbols, written one whole beat per clock. The
  loss-of-lock EVM block counts only pilots that reach the unit in DD or
  LOCKED.
- Hitless reconfiguration: shadow, pending and active banks, one commit on a
  programmed superframe with a token that travels with the data (zm_ctl).
- Acquisition sequencer with per-state timeouts and automatic recovery.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, eqy, OpenSTA and the ASAP7 platform of the OpenROAD flow
scripts (`$FLOW_HOME`), and Python 3.11 with the packages pinned in
`requirements.txt` (cocotb 2.1, pyuvm, NumPy, SciPy, pytest).
Simulation builds go through ccache where it is installed (`.ci/run`
installs it), so the Verilator run-time library is compiled once per set
of flags.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four builds |
| `make test` | every unit and top-level test that fits CI (`python3 -m pytest -n <cores> dv/tests`) |
| `make test-p64` | the P=64 cdeq cases, on their own build (`P64_JOBS` workers, 2 by default) |
| `make test-p64-top` | the P=64 top-level smoke test (CI runs it once, after lint) |
| `make targets` | the acquisition (20 seeds), cycle-slip and 50-commit reconfiguration targets (outside CI) |
| `make speed` | simulated beats per second of the P=8 top level |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutant table's rows of the units listed in `dv/mutants/joined.txt` |
| `make coverage` | line, branch and cover-property coverage of the runs of `ZM_COVERAGE=1 make test` |
| `make synth` | Yosys and OpenSTA on ASAP7 at the slow corner, unit by unit; `SYNTH_HIER` maps a unit module by module and `SYNTH_SPLIT` times it in parts (see the verification document, Synthesis and timing) |
| `make pnr` | the OpenROAD flow on ASAP7, unit by unit at the small build's parameters (`PNR_UNITS` also takes a repeated module, laid out alone), with a sign-off check of routing, router DRC and setup and hold slack at WC and BC (outside CI) |
| `make gates` | units of the small build synthesized (not timed) and simulated from unknown values in Icarus with the ASAP7 cell models, every control output known after reset; then the small build's top-level smoke test with each netlist of `GATES_TOP_UNITS` in place of its unit's RTL, in Verilator, with the cells expanded into their liberty functions and each netlist built as a library of its own (outside CI) |
| `.ci/run` | installs the Python packages and ccache, starts test-p64, lint (then the P=64 top level), elab (both builds side by side), formal and the mutants (on half the cores) in the background, runs `make test` on `nproc` workers with coverage on, then coverage, and prints the wall time of every step and the CPU time of all steps together |

The test command is `make test`. Builds and test runs go to `build/`.
Each simulator build and run adds its wall and CPU time to `build/sim/times.txt`.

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
| cpr unit against its model through 12 quarter-turn steps of 50 degrees at 18 dB, QPSK (gradual turn across the window) | 512 beats equal to the model, 24 slips corrected | `test_cpr_main[slips_model]` |
| cpr slip correction at the top level, 50 degree steps at symbol 16,330 and next to the pilots of blocks 0, 2, 100 and 254 (seed 5501) | 9 corrected slips for 5 steps, no restart, no wrong symbol more than 6 symbols from a step | `test_top_directed[QuarterTurnSlips]` |
| timing pull-in from -200 / +200 ppm with the frequency aid and the reset `TR_CTRL` of each P | lock by block 100 / 100 at P=4, 98 / 98 at P=8, 98 / 98 at P=16, 123 / 120 at P=64, no slip, largest interpolator offset 0.81 samples | `test_tr_unit::test_tr_pull_in`, `test_tr_recentering` |
| timing loop on a clock ramp from -200 to +200 ppm at 1 ppm per block | no slip, largest offset after lock 2.38 samples at P=8 and 2.79 at P=16 | `test_tr_unit::test_tr_ramp[8]`, `[16]` |
| timing loop model with each word delayed by the synthesizer path of the top level, +100 ppm, start phase 0.9 sample, reset `TR_CTRL` and `TR_PATH` | no slip; lock by block 104 / 104 / 109 / 122 and word within 5 ppm by block 218 / 209 / 223 / 142 at P=4 / 8 / 16 / 64; timing phase after lock (8-block mean) within 0.12 / 0.10 / 0.05 / 0.03 samples of its final value (0.16 / 0.14 / 0.14 / 0.37 without the compensation) | `test_model_tr::test_loop_with_the_word_path` |
| timing loop model at P=8 with a 400-clock word path and `TR_PATH` at 400 | phase after lock within 0.08 samples (0.22 with `TR_PATH` at 0) | `test_model_tr::test_loop_with_a_long_word_path` |
| timing loop unit with each word delayed by the word path, the channel of the model cases (+100 ppm, start phase 0.9 sample), `TR_PATH` set to the path | P=8 with 400 clocks / P=16 / P=64 with the top-level path: lock at block 105 / 110 / 126, word within 5 ppm from block 195 / 223 / 139, phase after lock within 0.076 / 0.054 / 0.031 samples, no slip, every beat and word equal to the model | `test_tr_unit::test_tr_word_path[8-400]`, `[16-1]`, `[64-1]` |
| sender clock 100 ppm beyond the synthesizer range (P=16) | a slip every 38 to 40 blocks against 39.1 expected, timing phase held | `test_tr_unit::test_tr_forced_slip` |
| interpolator slip at the top level, sender at 230 ppm | one slip counted, flagged at tr and tagged at mimo, restart from LOCKED with cause SLIP, relock 1.65 superframes after the clock returns to 190 ppm, 0 bit errors | `test_top_directed[InterpolatorSlipOnBlockBoundary]` |
| carrier offset of -0.24 Rs, the edge of the coarse estimator's range | locked, every boundary bit-exact | `test_top_directed[FrequencyEdgeDown]` |
| fixed-tap acquisition from reset at 20 dB, QPSK seeds 1101, 1102, 1103 | lock after 2.79 superframes, every unit boundary bit-exact, 0 bit errors, output SNR 19.44 / 19.39, 19.71 / 19.67 and 19.85 / 19.51 dB against 19.28 / 19.24, 19.34 / 19.30 and 19.41 / 19.35 dB for the float receiver | `test_top_acquire` |
| fixed-tap acquisition from reset at 20 dB, 16QAM seeds 1601, 1602, 1603 | lock after 2.79 superframes, every unit boundary bit-exact, BER 2.3e-5, 7.8e-6 and 0 within the white-noise bound, output SNR 19.36 / 19.49, 19.30 / 19.46 and 19.57 / 19.48 dB against 19.12 / 19.20, 19.08 / 19.14 and 19.18 / 19.04 dB | `test_top_acquire` |
| token on the same beat at every unit, three commits with gaps | passes with the bound checker `zm_token_chk` | `test_top_token` |
| blind acquisition from reset, QPSK at 20 dB | output SNR 19.51 / 19.42 dB (X / Y), 0 bit errors | `test_top_blind[BlindQpsk]` |
| blind acquisition, 16QAM at 22 dB | lock after 2.03 superframes, output SNR 20.74 / 20.61 dB, 1 bit error (BER 7.8e-6, within the white-noise bound); at every alignment offset 0 to 7, 20.52 to 20.76 dB, 0 bit errors | `test_top_blind[Blind16qam]`, `[AlignmentOffset0]` to `[AlignmentOffset7]` |
| blind 16QAM at 18 dB with 1 Mrad/s SOP rotation after / before the DGD (seed 3001, 500 ps/nm) | lock after 3.05 superframes, output SNR 17.45 / 17.59 dB and 17.50 / 17.55 dB | `test_top_blind[SopAfterDgd]`, `[SopBeforeDgd]` |
| both outputs on the X input at the start | one restart, cause SINGULAR from CMA with the re-seed in CMA, relock 1.99 superframes after it, `llr_sof` on symbol 0, 0 bit errors | `test_top_blind[SingularRecovered]` |
| zm_adapt against its chain model on every clock while it adapts, special unitary tracker and rotation | bit-exact in BlindQpsk, Blind16qam (8,751 tap, 8,751 tracker and 8,744 rotation loads), SingularRecovered and YOutputLate, and through the 50 random commits (111,511 tap loads, including tap-count changes) | `test_top_blind`, `make targets` (`test_top_reconfig[RandomCommits]`) |
| zm_adapt tracker and rotation loop latency | 10 clocks (tracker) and 17 clocks (rotation) at every P, asserted on every load; the matrix form is asserted on every clock | `a_trk_loop`, `a_rot_loop`, `a_trk_form`, `a_rot_form` of `zm_adapt_sva` in every simulation |
| bit-exact zm_mimo and zm_adapt models beside the float receiver on the accuracy channel (seed 8101, five superframes, float carrier stage and timing, tracker shift 6 and float tracker and rotation steps of 2^-6) | tracker and rotation keep unit gain and no common phase (largest departure 0.000), output gains within 0.35 dB of the float from one superframe after tracking, tap energy up to 0.53 dB above it (limit 0.5 dB, expected failure), output SNR 16.65 / 16.89 dB against 16.75 / 16.98 dB | `test_adapt_trajectory` |
| coarse search ratio against the frame threshold (0.75) on the equalizer output of the six `test_top_acquire` cases, `Blind16qam`, `SwappedPolarization` and `FrequencySignChange` | 0.53 at most on any data window (0.52 in `Acquire16qam1602`), 1.00 on every training after the equalizer converges, 0.95 on the first training after the turn from +0.24 to -0.24 Rs | probe records (`ZM_PROBE_DUMP`) replayed with `python3 -m zmdv.sync_margins` |
| coarse search ratio in the sync model, QPSK at 20, 10 and 8 dB and 16QAM at 20 dB, offsets up to +/-0.24 Rs | training 1.00, 0.89, 0.84 and 1.00; data windows 0.51, 0.50, 0.50 and 0.48; a saturated constant input 0.14 (X seed) and 0.19 (Y seed) | `test_model_sync::test_threshold_margins` |
| carrier offset of +0.24 Rs with fixed taps (seed 5301), reset `TR_CTRL` with RC 6 | lock after 2.79 superframes, no restart, foe and cpr equal to their models, cpr pilots at 10.7 to 15.3 % RMS error per 64 pilots after lock, 0 bit errors | `test_top_directed[FrequencyEdgeUp]` |
| carrier offset of +0.24 Rs acquired blind (seed 5301) | lock after 3.05 superframes, no restart, cpr pilots after lock at a gain of 0.976 to 1.012 and 8.8 to 11.8 % RMS error per 64 pilots, output SNR 19.67 / 19.68 dB at 20 dB (pilot gain and error measured at the former `MU_TRK` of 8), 0 bit errors, foe and cpr equal to their models | `test_top_directed[FrequencyEdgeUpBlind]` |
| blind lock at +0.24 Rs, then the offset turns to -0.24 Rs between superframes (seed 5303) | one restart with cause SLIP from LOCKED, relock 1.65 superframes later, 0 bit errors after it, output SNR 19.46 / 19.39 dB | `test_top_directed[FrequencySignChangeBlind]` |
| carrier offset of +0.24 Rs with one fixed tap set for both signs, then the offset turns to -0.24 Rs between superframes (seed 5303) | lock after 2.79 superframes, one restart with cause SLIP from LOCKED (0x00010083), LOCKED again 2.03 superframes after it, 0 bit errors after it, cpr pilots at 12.8 to 16.7 % RMS error per 64 pilots after the relock, mimo, sync, foe, cpr and demap equal to their models | `test_top_directed[FrequencySignChange]` |
| zm_foe with random symbols in 7 of 8 lanes of three trainings while locked (P=8) | no training update, word held within 1e-4 Rs, lock kept, equal to the model (the same case on the previous design moves the word to +0.113, -0.012 and -0.419 Rs) | `test_foe_unit[corrupted_trainings_leave_the_word]` |
| zm_foe fine loop with the pilot-difference frequency aid, no trainings | lock at beat 346 of 2,048 (P=8), 218 of 1,024 (P=16), 117 of 256 (P=64) | `test_foe_unit[aid_pulls_in_without_trainings]`, `test_foe_aid` |
| fixed-tap smoke test on the small build (P=4, 300 ps/nm) | lock after 2.86 superframes, every boundary bit-exact, 0 bit errors | `test_top_smoke[small]` |
| fixed-tap smoke test on the mid build (P=16, 7 taps, 1,000 ps/nm, seed 6416) on the reset settings | lock after 2.79 superframes, every unit boundary bit-exact, 0 bit errors over 2 output superframes, output SNR 19.54 / 19.33 dB against 19.42 / 19.12 dB for the float receiver | `test_top_smoke[mid]` |
| blind acquisition within four superframes, 20 seeded 16QAM channels at 18 dB (random frequency offset, CD, DGD, polarization and clock offset) | 20 of 20 locked; LOCKED entered at 1.94 superframes (8206, 8213, 8214), 2.94 to 2.97 (15 seeds) and 3.94 (8200, 8211), taken from the sequencer state net | `make targets` (`test_top_acquisition_19_of_20`) |
| float receiver on the accuracy channel, blind, RDE rings decided on the raw output power | 17.08 / 17.08 dB output SNR (seed 8101), 16.97 / 17.09 dB (seed 7001), tracking from 2.00 superframes | `test_channel::test_float_receiver_accuracy_channel`, `test_float_receiver_accuracy_channel_other_seed` |
| sequencer state times on the accuracy channel (seed 8101) | CMA left at 1.10 superframes, FRAME with a Y row shift to 2.92, FOE to 3.10, CPR to 3.92, then RDE and DD, LOCKED at 3.94 with no restart | `test_top_accuracy` (state entries in its log) |
| accuracy channel (16QAM, 18 dB, seed 8101) at the reset settings | LOCKED at 3.94 superframes, no restart, output SNR 16.95 / 17.12 dB against 17.08 / 17.08 dB for the float model (target met, 0.15 dB above the channel bound on X), mimo, adapt, foe, cpr and demap equal to their models over 17,352 clocks | `test_top_accuracy` |
| accuracy channel at the reset settings, seeds 8102, 8103, 8104 and 7001 | LOCKED at 3.94, 3.94, 2.94 and 4.94 superframes, no restart, output SNR 17.16 / 17.31, 17.15 / 17.21, 17.42 / 17.24 and 17.21 / 17.28 dB against 17.14 / 17.13, 17.00 / 16.98, 16.93 / 17.16 and 16.99 / 17.10 dB for the float model, target met on all four, foe equal to its model | `make targets` (`test_top_accuracy_seeds`) |
| 10^6 symbols at 16 dB on the accuracy channel, seeds 8301 to 8304, `MON_LOL.EVM_MAX` at 25 % | 8301, 8302 and 8303 pass: LOCKED at 3.94, 4.18 and 6.94 superframes (8303 after one restart from DD on an uncorrectable slip at 4.96), no restart after lock, 62 output superframes without a framing error, largest symbol error ratio of a data block 0.175, 0.206 and 0.175 (a rotated block gives 0.25 or more); 8304 locks at 4.06, restarts from LOCKED on the pilot EVM at 4.29 and holds lock from 6.04, but ends with 59 of the 61 whole output superframes needed (expected failure) | `make targets` (`test_top_cycle_slips`) |
| directed reconfiguration cases (training, unlocked, rebase, in-flight rebase, too close, second commit, cancel, CD bank refusal, phase count under 16QAM, format change on its programmed beat) | all 10 pass | `test_top_reconfig` |
| gaps in `adc_valid` in the training, a pilot block and across a commit; a format change under traffic; reset in mid-traffic with an APB access in the first clock after it | pass | `test_top_traffic` |
| timing pull-in through the synthesizer at +200 and -200 ppm at the top level | locked, bit-exact | `test_top_directed[PullInUp]`, `[PullInDown]` |
| timing pull-in at +40 ppm with the frequency aid cleared (PI loop alone) | lock at block 17, no slip, model bit-exact, aid round count 0 | `test_tr_unit::test_tr_pull_in_without_aid[8-40]` |
| swapped polarizations with taps for the unswapped channel | lock after 2.79 superframes, every boundary bit-exact, 0 bit errors | `test_top_directed[SwappedPolarization]` |
| 16-sample deskew on the I or the Q lanes | lock after 2.79 superframes, every boundary bit-exact, 0 bit errors | `test_top_directed[DeskewIOnLanes]`, `[DeskewQOnLanes]` |
| all-zero and saturated ADC input while locked | first restart LOS from LOCKED, 11 clocks after the first dead beat, with its interrupt; relock 3.30 superframes after the input returns, `llr_sof` on symbol 0, 0 bit errors | `test_top_directed[LosAllZero]`, `[SaturatedInput]` |
| `adc_valid` held low while locked | first restart WATCHDOG, 4,099 clocks after the last beat; relock 2.79 superframes after the beats return | `test_top_directed[LosValidLow]` |
| four corrupted trainings, reset settings (seed 6101) | restart FRAME from LOCKED, relock 3.01 superframes after it, `llr_sof` on symbol 0, 0 bit errors in the 1,999 beats before the first `llr_sof` and after it, foe, cpr and demap equal to their models over 32,178 clocks | `test_top_recovery[FrameLossRecovered]` |
| pilot amplitude burst for one superframe | restart EVM from LOCKED, relock 2.00 superframes after it, 0 bit errors, demap equal to its model over 25,842 clocks | `test_top_recovery[PilotEvmRecovered]` |
| restart events meeting in one clock in LOCKED | all 21 pairs of LOS, watchdog, singularity, frame loss and the three loss-of-lock causes restart as the recovery table orders them | `test_ctl_seq[main]`, `[default]` |
| zm_demap noise estimate at a restart (P=8, K=5, S above 1e6 from garbled pilots in LOCKED) | S and R read 16,384 in the first clock of FRAME, CMA or WAIT, a block ending after the restart is dropped, and the LLRs after the relock use the initial scale (the previous rule keeps S and R through FRAME and CMA) | `test_model_demap::test_restart_drops_the_estimate`, `test_block_ending_after_a_restart_is_dropped` |
| zm_demap against its model through random restarts from LOCKED to FRAME, CMA or WAIT (8,000 clocks, each restart after 64 to 70 reference beats, S above 1e6 from random symbols) | equal at P=8 (11 restarts, 5,098 LLR beats, 17 changes of S a polarization) and at P=4 (5 restarts, 5,651 LLR beats); the previous RTL gives an LLR of 0 where the model gives 31 after its second relock | `test_model_rtl.py::test_unit_against_model[demap-main]`, `[demap-small]` |
| LLRs after a relock, QPSK at 22 dB (`FrameLossRecovered`, `PilotEvmRecovered`) | `DEMAP_SIGMA` 9,024 / 6,841 and 9,344 / 10,131 before the restart and 16,384 from the second clock of FRAME; in the 1,999 resumed beats every sign LLR is +/-31 and none is 0 | probe records of `test_top_recovery` (`ZM_PROBE_DUMP`) |
| restart cases at P=8 with demap replayed | `FrameLossRecovered`, `PilotEvmRecovered`, `LosAllZero`, `LosValidLow`, `SaturatedInput` and `InterpolatorSlipOnBlockBoundary` pass, zm_demap equal to its model in each (25,842 to 37,766 clocks) | `test_top_recovery`, `test_top_directed[LosAllZero]`, `[LosValidLow]`, `[SaturatedInput]`, `[InterpolatorSlipOnBlockBoundary]` |
| zm_mon against its model with zero, low and saturated stretches and random training checks | every `MON_STATUS` bit equal on every clock, at P = 8 and 64 | `test_mon_against_model[8]`, `[64]` |
| pilot SNR and EVM at 16 dB, QPSK (seed 9201) | 16.09 / 15.67 dB and 15.7 / 16.5 %, float receiver 16.06 / 15.13 dB | `test_top_mon[PilotSnrEvm]` |
| raw and symbol capture, host, LOS, LOL, slip and commit triggers | records equal to the driven ADC beats and to the cpr output, across random gaps; a half-turn phase step triggers a symbol record with cause SLIP that holds the step | `test_top_mon` |
| training BER estimate, QPSK at 8 dB after acquiring at 10 dB (`MON_LOL.EVM_MAX` at 50 %) | 12 errors in 2,048 training bits (5.86e-3) against a counted data BER of 9.1e-3, inside the 99.9 % interval | `test_top_mon[TrainingBer]` |
| 50 random commits at 22 dB after blind acquisition (seed 4101; format 19, CD bank 25, taps 18, step sizes 27, timing gains 29, foe gains 25, test phases 19), reset `SH_MU` 0x6686 | no loss of lock, every commit applied on its programmed superframe, every unit boundary bit-exact over 115,952 clocks (zm_adapt: 111,511 tap, 111,511 tracker and 111,504 rotation loads); 3 symbol errors in 51 whole output superframes, all 16QAM and 570 symbols or more from any commit, at 20.6 to 21.0 dB output SNR, where white noise gives 1.36 over the 19 whole 16QAM superframes (target not met) | `make targets` (`test_top_reconfig[RandomCommits]`) |
| commit of the tracker step `MU_TRK` from its reset 6 to 7 alone, 16QAM at 22 dB (seed 4201) | lock held, commit applied on its superframe, spread of the tracker and rotation gains 0.4 to 0.5 % before and 0.5 % after, output SNR 21.23 / 21.03 to 21.40 / 21.30 dB and 0 symbol errors in the 3 output superframes from the commit on; 2 symbol errors on Y in the first whole output superframe, before the commit, at 20.71 / 20.60 dB (expected failure) | `test_top_reconfig[TrackerStepUnder16qam]` |
| synthesis at the slow corner, 2.5 ns, before placement, flat | zm_ctl 6,786 cells, +1,238 ps; zm_mon 36,243 cells with two fakeram7_2048x39, +785 ps; zm_foe 169,941 cells, 23,276 um2, +997 ps (polarization-alignment product), 0 of 15,054 endpoints failing; zm_ingress 367,554 cells, 46,965 um2, +822 ps (clip count of the polarization stage), 0 of 16,306 endpoints failing; zm_tr 344,391 cells, 49,328 um2, +1,081 ps (Farrow interpolator), 0 of 36,002 endpoints failing; zm_sync 247,179 cells, 40,496 um2, +1,175 ps (flywheel beat counter to superframe count), 0 of 52,370 endpoints failing; zm_ctl at P=64 6,757 cells, +1,142 ps | `make synth SYNTH_UNITS=<unit>` |
| synthesis at the slow corner, 2.5 ns, hierarchical (each module mapped once, area over every instance) | zm_cdeq 856,598 cells, 126,000 um2 (coefficient multiply 319,673 cells, FFT 2 x 132,468, IFFT 2 x 127,897), +744 ps, 0 of 111,175 endpoints failing, measured before its FFT stages and coefficient bins became modules of their own and its butterflies took their twiddles as parameters, not rerun; zm_demap 76,603 cells, 9,898 um2, +1,270 ps (format to the reference-power error), 0 of 5,187 endpoints failing; zm_ctl 8,337 cells, +899 ps; zm_mimo 1,490,208 cells, 198,671 um2 (8 lanes x 151,941, 24 matrices x 9,586), +236 ps, 0 of 43,269 endpoints failing; zm_adapt 3,320,988 cells, 438,621 um2 (60 x zm_adapt_grad_coef at 32,260 cells, history 452,396), +738 ps (tracker matrix of zm_adapt_store to the back-rotation product of zm_adapt_back), 0 of 143,844 endpoints failing, timed in parts by `make synth SYNTH_BUILDS=main SYNTH_UNITS=zm_adapt` (1,019 s in Yosys, peak 2.8 GB) | `make synth SYNTH_UNITS=<unit> SYNTH_HIER=<unit>` |
| synthesis of zm_cpr at the slow corner, 2.5 ns, module by module, timed in parts (main build) | 2,265,981 cells, 314,642 um2 (82,101 um2 registers); worst slack +977 ps on the slip correction (training tag through the midpoint search to the quarter counts of the hold), 0 endpoints failing; distance lanes +1,498 ps, window phases and their prefix sums +1,708 ps, phase decision +1,559 ps | `make synth SYNTH_BUILDS=main SYNTH_UNITS=zm_cpr SYNTH_SPLIT=zm_cpr` |
| synthesis of one zm_mimo FIR lane on its own, P=8 and 15 taps, slow corner, 2.5 ns | 157,955 cells, 20,623 um2 (60 four-product radix-8 Booth sums, 145,260 cells; 316,389 cells with the former multipliers), +1,084 ps, 0 of 2,776 endpoints failing; inside the P=64 unit a lane maps to 155,613 cells (see Synthesis of the default build) | `make synth SYNTH_BUILDS=main SYNTH_UNITS=zm_mimo_lane SYNTH_HIER=zm_mimo_lane` |
| zm_mimo with samples at -2048 and taps and matrix elements at -32768, where a product reaches 2^27 and a matrix row sum 2^28 | every output beat and regressor equal to the exact reference on the main and small builds (the former lane clipped the product and the former matrix wrapped the sum) | `test_mimo_unit` (`extreme_values`) |
| synthesis of the small build (P=4, 25 taps, 16 test phases) for the gate-level check, not timed | flat: zm_ctl 7,844 cells, 1,072 um2; zm_ingress 205,903 cells, 26,470 um2; zm_tr 183,488 cells, 26,420 um2; zm_foe 105,804 cells, 14,576 um2; zm_demap 39,586 cells, 5,233 um2; zm_mon 22,731 cells, 8,777 um2 with two fakeram7_256x256; module by module: zm_cdeq 342,342 cells, 50,914 um2; zm_cpr 638,440 cells, 89,170 um2; zm_mimo 1,184,229 cells, 157,925 um2 (4 lanes x 253,331); zm_adapt 2,926,223 cells, 385,807 um2; flat: zm_sync 164,062 cells, 29,000 um2 | `make gates GATES_UNITS=<unit>` |
| zm_adapt at P=4 (small build), slow corner, 2.5 ns, in parts as `make synth` times it | 2,926,223 cells, 385,807 um2 (100 x zm_adapt_grad_coef at 16,972 cells); +630 ps (block fill count of zm_adapt_grad into the 100 block sums), 0 of 227,563 endpoints failing; every other part +939 ps or more | the former `sta_parts` step of `syn/synth.sh`, since replaced by the `SYNTH_SPLIT` parts and not rerun, on the netlist of `make gates GATES_UNITS=zm_adapt` (the small build is not timed by `make synth`) |
| layout of zm_ctl on ASAP7 at the small build's parameters, 30 % core utilization, 0.50 placement density, 2.5 ns | 12,017 cells, 1,396.2 um2, 13,055 nets all routed, 0 router DRC violations; WC setup +165.2 ps, hold +11.4 ps; BC setup +967.3 ps, hold +15.2 ps (passes) | `make pnr PNR_UNITS=zm_ctl` |
| layouts of repeated modules alone on ASAP7, with the parameters their unit gives them at P=4, 30 % core utilization, 0.50 placement density, 2.5 ns | zm_adapt_grad_coef 18,583 cells, 2,385.7 um2, WC +447.9 / +40.2 ps, BC +1,283.4 / +7.8 ps; zm_cpr_window_phase 6,642 cells, 1,005.1 um2, WC +1,055.3 / +28.6 ps, BC +1,525.0 / +31.1 ps; zm_cpr_dist_lane 3,137 cells, 404.9 um2, WC +869.9 / +11.7 ps, BC +1,461.8 / +17.7 ps; zm_mimo_dot 2,718 cells, 354.0 um2, WC +620.3 / +173.2 ps, BC +1,345.2 / +75.8 ps; zm_tr_farrow_lane 6,435 cells, 815.1 um2, WC +739.0 / +18.5 ps, BC +1,397.1 / +8.1 ps; zm_ingress_lane 4,239 cells, 521.2 um2, WC +1,097.8 / +4.9 ps, BC +1,563.8 / +2.4 ps; zm_foe_lane 11,120 cells, 1,350.7 um2, WC +674.6 / +38.9 ps, BC +1,385.9 / +12.2 ps; zm_sync_lane 17,520 cells, 2,252.3 um2, WC +1,401.7 / +34.4 ps, BC +1,712.6 / +15.8 ps (setup / hold); every net routed, 0 router DRC violations, all pass | `make pnr PNR_UNITS=<module>` |
| line and branch coverage of the RTL over every CI simulation, as Verilator counts them (`--coverage-line`, where a continuous assignment without a condition is no point), and the cover properties of the bound checkers | 99.2 % of lines (4,956 of 4,995), 98.9 % of branches (5,741 of 5,806), 8 of 8 cover properties; every unit at 94 % or more | `make coverage` after `ZM_COVERAGE=1 make test` and `make test-p64` (CI) |
| commit stage, commit engine with rebases, sequencer progress bound, token order along the chain at P = 4, 8, 16 and 64 | proved (unbounded) | `make formal` |
| simulation speed of the whole P=8 bench, whose ADC lanes come from a player module loaded once per synthesizer delay | 3,177 to 3,228 beats per process second in three runs (3,202 to 3,353 without the boundary probes, 4,149 to 4,350 for the simulator alone), against 2,691 to 2,766 for the bench that wrote the lanes from Python on every clock, run alternately on the same machine | `make speed` |
| `.ci/run` on a clean clone with an empty HOME, 8 cores, one synthesis job beside it | 406 passed, 0 failed in 2,313 s wall (test step 1,899 s for 412 cases; beside it test-p64 767 s, lint 1,260 s and then the P=64 top level, elab 613 s, formal 402 s, mutants 307 s; coverage 11 s); 15,119 s of CPU in all steps, so at least 7,559 s of wall time on two cores; at most 17.1 GB of memory in use, 2.7 GB in `build/` at the end | `.ci/run` |
| boundary recorder against VPI reads in one run | 11,535 records of 160 nets, 1,112 LLR beats and 11,410 cpr beats equal | `test_top_recorder` |
| two-clock resets of each unit from two random initial states, at power-on and in mid-traffic with a control access in the first clock after | every output equal across the two states on every clock after reset and every unit equal to its model from the first clock after reset, for all eleven units | `test_reset_units` |
| two-clock reset of zm_top in mid-traffic from a random state, APB read in the first clock after it | `pready` held through the synchronizer, ID read without PSLVERR, `irq`, `llr_valid` and `llr_sof` low and known, every `synth_valid` strobe equal to the model, relock 2.16 superframes after the host restarts acquisition, 0 bit errors, every unit bit-exact | `test_top_reset` |
| gate-level reset from unknown values, small build, every unit but zm_cpr on the present RTL | every control output known for 32 clocks after reset (the foe tag only while its valid is high), and the zm_ctl APB read of register 0 answers with known data; in zm_mimo the four filter lanes, and in zm_adapt the modules without reset (zm_adapt_grad_coef, _hist, _back, _matmul, _norm, _rot and _trk), drive X on every output; largest run zm_adapt at 4.5 GB | `make gates` |
| small-build top-level smoke test with one unit's netlist in place of its RTL, cells expanded into their liberty functions, each netlist a Verilator library of its own | zm_ctl, zm_ingress, zm_cdeq, zm_tr, zm_mimo, zm_sync, zm_foe, zm_cpr, zm_demap and zm_mon each pass on the present RTL: lock from reset, every unit boundary and the LLRs equal to the models, 0 bit errors; a zm_demap netlist with one LLR output flop inverted fails at the demap boundary; peak 3.2 GB (zm_ingress, zm_cdeq); zm_adapt not run | `make gates` (`dv/gates/top.py`) |
| mutant rows of foe, sync and cpr (06, 10, 12, 26, 27, 30) | all six killed, 35 to 382 s a row with two jobs on a loaded machine | `python3 dv/mutants/run.py --jobs 2 --ids 06 10 12 26 27 30` |
| P=64 top-level Verilator build, three compile jobs, loaded 8-core machine | flat, default file size: 594 MB of C++ in 779 files, 1,291 s wall, 1,684 s CPU, peak 4.3 GB (load average 28 to 40); with `zm_sync_lane` verilated once as a hierarchical block: 464 MB in 569 files plus a 1.4 MB library for the 64 correlator lanes, 1,245 s wall, 1,530 s CPU, peak 3.3 GB (load 23 to 29), and again 621 s wall, 1,168 s CPU (load 13 to 22); hierarchical and ten times the default file size: 463 MB in 74 files, 597 s wall, 929 s CPU, peak 3.3 GB (load 10 to 18); as built now, with the Booth rows of zm_mimo: 641 s wall for build and run, 1,213 s CPU, peak 6.7 GB; with the coarse sync search: 922 s wall, 1,731 s CPU on a loaded machine, peak not measured | `make test-p64-top` (its first run builds) |
| fixed-tap smoke test on the default build (P=64, 2,000 ps/nm, seed 6464, QPSK at 20 dB), reset `TR_CTRL` and `TR_PATH` of P=64, simulation and replay of all ten boundaries | LOCKED 3.49 superframes after the sequencer starts (clock 3,755 against 2,862 in the probe records; the bench polls once a superframe and reads it at 4.06) and held to the end of the 4,926-clock run, output SNR 18.53 / 18.44 dB (float model 17.68 / 17.72 dB), 0 bit errors in three output superframes, every boundary bit-exact against its model | `make test-p64-top` (`test_top_smoke_p64`), state clocks from its probe records (`ZM_PROBE_DUMP`) |
| zm_mon EVM block with 40 pilots turned by 90 degrees (X) and 180 degrees (Y) in CPR, then 128 correct pilots in DD and LOCKED, one pilot per clock | no EVM cause and no `mo_lol`; five turned pilots inside the first DD block set `LOL_EVM` N + 1 clocks after the block's last pilot (7 / 8 / 8 at P = 4 / 8 / 16) | `test_mon_unit` (`pilots_before_dd`), `test_model_mon::test_pilots_before_dd_not_in_evm` |

### Synthesis of the default build

The default build (P=64) is synthesized module by module and timed in
parts at the slow corner against 2.5 ns, before placement, with
`make synth SYNTH_BUILDS=default SYNTH_UNITS=<unit> SYNTH_HIER=<unit> SYNTH_SPLIT=<unit>`.
Each distinct module is mapped once and its area counted once per
instance. zm_tr was timed with its Farrow lanes as parts of their own,
before repeated modules under 20,000 cells were timed inside their
parent. zm_cdeq comes to
2,548,480 cells in its 256 coefficient bins, 2 x 2,280,056 in the FFTs and
2 x 2,190,983 in the IFFTs, with 833,960 endpoints timed. zm_foe has
56,250 endpoints, its 64 NCO lanes 533,632 cells and its 128 training
lanes 449,920.

| Unit | Cells | Area (um2) | Worst slack | Worst path |
|---|---|---|---|---|
| zm_ctl | 8,851 | 1,186 | +1,068 ps | APB address to the commit target |
| zm_ingress | 1,623,635 | 204,367 | +915 ps | polarization stage, coefficient to product |
| zm_cdeq | 11,616,060 | 1,715,821 | +1,305 ps | last FFT stage, butterfly difference to twiddle product |
| zm_tr | 2,938,714 | 398,014 | +1,307 ps | Godard detector lane, interpolated sample to error product |
| zm_sync | 1,502,697 | 209,012 | +1,207 ps | full-precision sum, chosen lane to the rotated term |
| zm_foe | 1,100,728 | 147,119 | +1,031 ps | polarization-alignment product |
| zm_cpr | 17,474,896 | 2,364,245 | +494 ps | slip correction, training tag to the quarter count of the leaving beat |
| zm_demap | 563,758 | 72,505 | +1,111 ps | LLR product stage |
| zm_mon | 224,352 | 56,614 (24,278 in 16 capture macros) | +1,294 ps | pilot SNR sum |
| zm_mimo | 12,009,063 | 1,585,355 | +1,024 ps | rotation and tracker matrix, sample to Booth sum |
| zm_adapt | not reached | | | the run was stopped while it mapped the regressor history (see the known issues) |

No endpoint fails in any unit that was timed. zm_mimo maps 11 distinct
modules in 336 s of Yosys at a peak of 4.3 GB, most of it held since the
read. Its 64 FIR lanes come to 64 x 155,613 cells, its 192 rotation and
tracker matrices to 192 x 9,540 and the window alignment to 191,019. It
has 49,987 endpoints, with +1,091 ps in the FIR lane and +1,719 ps in the
rest of the unit.

### Layout

`make pnr` lays units out one at a time at the small build's parameters,
because the whole block is far past what the flow routes in a run. A unit
past about 40,000 cells is represented by its largest repeated module
that stays under that size, laid out alone with the parameters that the unit gives it at P=4 (set in
`syn/pnr/config.mk`). Slacks are setup / hold in picoseconds after
routing, areas in um2 without fill and tap cells.

| Part | Parameters | Why it stands for the whole | Cells | Area | WC setup / hold | BC setup / hold | Result | Command |
|---|---|---|---|---|---|---|---|---|
| zm_ctl | P=4 | the same registers, commit engine and sequencer at every P (6,757 cells synthesized at P=64 against 6,786 at P=8) | 12,017 | 1,396.2 | +165.2 / +11.4 | +967.3 / +15.2 | passes | `make pnr PNR_UNITS=zm_ctl` |
| zm_adapt_grad_coef | NADAPT=4 | the block sum of one FIR coefficient, 100 copies at P=4 (4 filters x 25 taps) and 58 % of the cells of zm_adapt; the block controls that fan out to all copies are not in it | 18,583 | 2,385.7 | +447.9 / +40.2 | +1,283.4 / +7.8 | passes | `make pnr PNR_UNITS=zm_adapt_grad_coef NUM_CORES=2` |
| zm_cpr_window_phase | P=4, HB=4 | the window sums of one test phase and polarization, 32 copies; with the 4 distance lanes of the same phase it forms a phase slice | 6,642 | 1,005.1 | +1,055.3 / +28.6 | +1,525.0 / +31.1 | passes | `make pnr PNR_UNITS=zm_cpr_window_phase NUM_CORES=4` |
| zm_cpr_dist_lane | TEST_PHASE=16 (22.5 degrees) | the distance of one symbol at one test phase, 128 copies (2 polarizations x 16 test phases x 4 lanes), 3,254 cells each in the flow synthesis at this phase; each copy folds its own phase constants, and 16 is the first phase off the axes | 3,137 | 404.9 | +869.9 / +11.7 | +1,461.8 / +17.7 | passes | `make pnr PNR_UNITS=zm_cpr_dist_lane NUM_CORES=4` |
| zm_mimo_dot | A_W=12, B_W=16, OUT_W=30, NEGATE=4'b1010 | one four-product Booth term of the butterfly FIR (one tap of one output part), 400 copies at P=4 (4 lanes x 25 taps x 4 parts); the recoding and the fan-out of the window samples to the lanes are not in it | 2,718 | 354.0 | +620.3 / +173.2 | +1,345.2 / +75.8 | passes | `make pnr PNR_UNITS=zm_mimo_dot NUM_CORES=4` |
| zm_tr_farrow_lane | P=4, RANGE=8 | one cubic Farrow lane (sample select, coefficients and the Horner products), 32 copies at P=4 (4 components x 8 samples), 6,455 cells each in the flow synthesis; the Farrow interpolator holds the worst path of zm_tr in synthesis at P=8, and the timing detector and loop are not in it | 6,435 | 815.1 | +739.0 / +18.5 | +1,397.1 / +8.1 | passes | `make pnr PNR_UNITS=zm_tr_farrow_lane NUM_CORES=4` |
| zm_ingress_lane | P=4 | the deskew, DC removal and DC statistics of one ADC component, 4 copies, 3,898 cells each in the flow synthesis; it stands for the front end only, because the polarization stage zm_ingress_pol (2 copies, 117,905 cells each in the flow synthesis) holds most of zm_ingress and its per-sample Gram-Schmidt and AGC datapath is not a module of its own | 4,239 | 521.2 | +1,097.8 / +4.9 | +1,563.8 / +2.4 | passes | `make pnr PNR_UNITS=zm_ingress_lane NUM_CORES=4` |
| zm_foe_lane | P=4 | the NCO rotation of one lane (phase sum, quarter-wave sine table and the complex products of both polarizations), 4 copies, 11,460 cells each in the flow synthesis against 4,226 for each of the 8 training lanes (zm_foe_trn_lane); the polarization-alignment product, the worst path of zm_foe in synthesis at P=8, is not in it | 11,120 | 1,350.7 | +674.6 / +38.9 | +1,385.9 / +12.2 | passes | `make pnr PNR_UNITS=zm_foe_lane NUM_CORES=4` |
| zm_sync_lane | none | the coarse correlation of one candidate lane (8 sum trees of 63 three-bit code terms and the pair magnitudes), 4 copies, 17,161 cells each in the flow synthesis; the correlator lanes are 99 % of zm_sync at P=64, and the peak pick and the full-precision sum are not in it | 17,520 | 2,252.3 | +1,401.7 / +34.4 | +1,712.6 / +15.8 | passes | `make pnr PNR_UNITS=zm_sync_lane NUM_CORES=4` |
| zm_cdeq_fft_stage | N=16, DW=16, STAGE=0 | one stage of a 16-point forward FFT (8 butterflies, twiddles as constants), 16 stages at P=4 (4 in each of the 2 FFTs and 2 IFFTs), 25,789 cells in the flow synthesis; six of the eight twiddles of stage 0 are not trivial, the most of any stage, and the 16 coefficient bins are not in it | 25,789 in synthesis, and 4,512 hold buffers added in clock tree synthesis | 3,995 in the flow's report after clock tree synthesis | +516.9 at WC before routing | +0.01 hold at BC before routing | miss: stopped at global routing, not rerun | `make pnr PNR_UNITS=zm_cdeq_fft_stage NUM_CORES=4` |
| zm_demap | P=4 | the whole unit (39,788 cells in `make gates` synthesis) | 49,952 after clock tree synthesis | 6,165.7 | +738.7 / +0.07 at WC before routing | not reached | miss: detailed routing passes the 10 GB budget (three runs, see known issues) | `make pnr PNR_UNITS=zm_demap NUM_CORES=2` |
| zm_mon | P=4, two fakeram7_256x256 | the capture banks are the only macros of the block | | | | | miss: stops in clock tree synthesis on hold repair (two attempts, see known issues) | `make pnr PNR_UNITS=zm_mon` |

zm_ingress is represented by its ADC lanes only, and zm_cdeq by a layout that
was stopped before routing (see known issues).

## Known issues

Each line is a missed target, a failing test kept in the suite (marked as
an expected failure, which still runs), a test left out of CI, or a
feature not yet built, with its reason.

- The step-size shifts of `SH_MU` accept 1 to 15, but not every value
  holds lock. In 16QAM at 22 dB (seed 4201, runs outside the test suite
  on the `TrackerStepUnder16qam` channel) a commit of `MU_TRK` 4 or of
  `MU_DD` 4 or 5 loses lock within half a superframe, and `MU_TRK` 5 holds
  lock but lowers the output SNR from about 21 dB to 19.5 to 20.0 dB. A
  faster tracker follows its noisy CMA gradient more closely, and the
  spread of the tracker and rotation gains grows from 0.3 % at 8 and
  0.5 % at 6 to 1.7 % at 5 and 7 to 9 % at 4. The loss of lock with a
  faster DD loop was not traced. The 50-commit run therefore draws the DD
  and tracker shifts only at their reset value or slower. At the reset
  `MU_TRK` of 6 the accuracy channel meets its target with 0.15 dB to
  spare on X (seed 8101). At `MU_TRK` 8 the same channel restarts from DD
  on half-turn slips of the X phase estimate (runs outside the test
  suite), because from FOE entry only the tracker follows the 1 Mrad/s
  rotation. The blind 16QAM cases at 22 dB lose 0.3 to 0.5 dB of output
  SNR in their first whole superframe at the reset of 6 against 8
  (`Blind16qam` 20.74 / 20.61 dB against 21.26 / 21.04 dB), because the
  tracker gains spread more.
- zm_cpr locks after `CPR_CTRL.LOCK_REFS` (reset 2) agreeing reference
  beats in a row. On the accuracy channel it locked on two chance
  agreements of an X output whose references disagreed on five of the
  seven before, because at a high quarter-turn error rate two agreements
  in a row come within a few pilots. A larger count would keep CPR from
  locking on such an output, but the sequencer would then time out in CPR,
  so it was left at 2.
- The float receiver's decision-directed FIR update is block-wise, once
  per 64-symbol block with one block of delay, against a 46-clock loop in
  hardware at P=8. Its RDE ring is decided on the raw output power between
  fixed edges, as in zm_adapt.
- `test_adapt_trajectory` is an expected failure. At the reset tracker
  shift of 6, with the float tracker and rotation steps at the matching
  2^-6, the tap energy of the bit-exact equalizer runs 0.507 dB above the
  float one at beat 6192 and up to 0.527 dB later, against a limit of
  0.5 dB. At the former shift of 8 the same figure was 0.50 dB. The
  tracker and rotation stay on the float trajectory, the output gains
  within 0.35 dB, and the output SNR is 16.65 / 16.89 dB against 16.75 /
  16.98 dB. The cause of the tap energy gap was not traced. The float
  receiver of the accuracy bound keeps its tracker step of 2^-8, because
  2^-6 raises its output SNR by 0.05 dB at most on the five accuracy
  seeds (runs outside the test suite).
- The cycle-slip target is not met on one seed (`test_top_cycle_slips[8304]`,
  expected failure, `make targets`). Seeds 8301, 8302 and 8303 run 10^6
  symbols at 16 dB without a rotated block. Seed 8304 enters LOCKED at
  4.06 superframes and restarts from LOCKED on the pilot EVM (CAUSE
  0x00010085) at 4.29, then holds lock from 6.04 to the end. The run then
  ends with 59 whole output superframes of the 61 that 10^6 symbols need,
  so its slip check does not run. Seed 8303 restarts once from DD on an
  uncorrectable slip (CAUSE 0x00010073) at 4.96 superframes before it
  locks at 6.94, which the target allows because it sets no acquisition
  time. The slip runs raise `MON_LOL.EVM_MAX` to 25 %, because a 16 dB
  link sits close to the reset 18.75 %. The acquisition target is met
  (20 of 20), but 8200 and 8211 enter LOCKED at 3.94 superframes, close
  to the bound. Both targets run from `make targets`, outside CI, because
  20 acquisitions and four 10^6-symbol runs do not fit the CI time. In
  `make test` they show as skipped.
- The reconfiguration target is not met
  (`test_top_reconfig[RandomCommits]`, expected failure, `make targets`,
  outside CI because it runs about 16 minutes). The 50 commits hold lock
  and every boundary is bit-exact, but 3 symbol errors fall in 51 output
  superframes. All three are in 16QAM superframes, 570 symbols or more
  from any commit, at 20.6 to 21.0 dB output SNR, where white noise alone
  gives 0.03 to 0.06 symbol errors in each of those superframes and 1.36
  over the 19 whole 16QAM superframes of the run.
  Run outside the test suite on the same 22 dB channel and seed in 16QAM,
  the blind float receiver reaches 20.41 / 20.30 dB and makes 2 bit errors
  in 3 superframes, so the target of no symbol error at 22 dB is limited
  by noise at the present implementation loss, not by the commits. The
  error tails at the cpr output match a Gaussian to 4 sigma (88 errors
  beyond 4 sigma per dimension against 77). The DD and tracker shifts are
  drawn only at their reset value or slower (DD 8 to 12, tracker 6 to
  10), because faster ones lose lock in 16QAM (see the step-size
  paragraph). `test_top_reconfig[TrackerStepUnder16qam]` is an expected
  failure. Its commit of `MU_TRK` from 6 to 7 keeps lock and is followed
  by 0 symbol errors in 3 output superframes, but the first whole output
  superframe, before the commit, has 2 symbol errors on Y at 20.71 /
  20.60 dB, where white noise gives 0.07. The CMA and RDE step shifts have
  no effect in LOCKED, so for them only the token and `ACT_MU` are
  checked.
- The top-level runs never use tap centering (CSHIFT stays 0), blocks
  longer than one beat or leakage, so the chain model of zm_adapt checks
  these only through the unit-level rules (`test_adapt_update_rules`).
- In 16QAM at 20 dB the acquisition tests bound the bit errors by the
  white-noise count at the float receiver's SNR rather than requiring
  zero, because a few symbol errors per superframe are expected from noise
  alone there. QPSK cases require zero bit errors.
- Fixed taps serve only the band that the carrier offset moves the signal
  to. Taps computed for +0.24 Rs leave 2.3 dB SINR once the offset turns
  to -0.24 Rs (float figure, 15 taps, 20 dB), and with them the pilots at
  the foe output fall to 2 to 4 dB SNR, so the foe lock count cannot fill
  and the sequencer stays in FOE. `test_top_directed[FrequencySignChange]`
  therefore writes one MMSE tap set for both signs, which leaves 18.0 dB
  at either. Its cpr pilots reach 16.8 % RMS error per 64
  pilots, close to the reset `MON_LOL.EVM_MAX` of 18.75 %. At the band
  edge the cubic interpolator of zm_tr also attenuates the signal by an
  amount that depends on the timing phase, which fixed taps do not undo:
  before the reset `RC` became 6, `FrequencyEdgeUp` failed on the pilot
  EVM (15 to 21 % RMS error per 32 pilots), and it passes now at 10.7 to
  15.3 %. With the adaptation on, the equalizer takes up both effects.
  In both sign-change cases the turn costs one restart with cause SLIP.
  In the fixed-tap run the training of the superframe in which the turn
  arrives still carries +0.24 Rs (its update moves F by 1.4e-6 Rs), and
  the pilots after it reach zm_cpr at a residual of 0.48 Rs until the next
  training, so a reference with a half-turn error restarts the sequencer
  at FRAME, and FOE starts 8 clocks after the coarse estimate of the next
  training (-0.2402 Rs).
- The cpr slip correction searches the whole hold at a reference (one
  subtract and one compare per held symbol, then a scan for the last symbol
  on the anchor side of the midpoint, 72 symbols at P=8 and 128 at P=64) in
  the clock the reference beat enters, because the correction must reach
  the beat that leaves in that clock. The path meets 2.5 ns before
  placement, with +977 ps at P=8 and +494 ps at P=64, so it has not been
  pipelined. At P=64 it is the worst path of zm_cpr and leaves about a
  fifth of the clock for wires.
- The interpolator slip of `test_top_directed[InterpolatorSlipOnBlockBoundary]`
  lands on the first beat of a timing block (512 samples), but its place
  in the frame is not chosen by the test. After the timing aid hands
  over, the synthesizer word can swing by several tens of ppm for about
  40 blocks while the recentering term takes over the phase preset.
- The dead input check of zm_mon decides LOS before a dead beat reaches
  zm_cpr only while the gaps in `adc_valid` are short (it needs four valid
  beats, and the chain from the ADC port to the cpr hold is about 115
  clocks at P=8). An input that is weak but not dead over lanes 0 to 3 is
  LOS only from the next ingress statistics strobe, so a slip or EVM
  restart can come first. While a frame miss is counted, zm_mon holds
  uncorrectable slips and EVM results, so a real slip in that superframe
  is reported up to one superframe late. These three are by reasoning,
  not run.
- With the reset `MON_LOL.EVM_MAX` (18.75 %) the sequencer cannot reach
  LOCKED below about 14.5 dB pilot SNR. The host must raise it for
  low-SNR links, as `test_top_mon[TrainingBer]` does.
- The timing loop compensates the word path with `TR_PATH`, whose reset is
  the word path of the top level at each P (172, 116, 92 and 84 clocks at
  P = 4, 8, 16 and 64; at P = 64 that is 26 loop blocks). The phase that
  the words in flight have yet to produce is added to the interpolator
  offset. The compensation is exact only when `TR_PATH` matches the path.
  With the reset value at P = 64 and a word that acts on the next beat,
  the loop is no better than without compensation, and gaps in `cd_valid`
  make the blocks longer than the path assumes. The unit tests that answer
  each word on the next beat set `TR_PATH` to 0, which is the loop without
  compensation. The reset `TR_CTRL.RC` is 6 at every P, and the P = 64
  build resets `ACQ` to 1 (`TR_CTRL` 0x2010_3633, and 0x2010_3613 at
  P = 64); a wider gear was not measured with the compensation. The
  compensation does not make the loop fully independent of the path: for
  paths much longer than the top level's, the phase swing after lock grows
  with the path (seen in model runs at P = 16 with 220 and 250 clocks, not
  covered by a test), though it stays well below the loop without
  compensation.
- The synthesizer model of the testbench applies a word two blocks after
  its strobe, but the ADC driver makes beats eight at a time, so a word
  can reach the samples up to eight beats later. At P = 64 that is two
  blocks past the synthesizer's share of the word path that zm_tr is set
  for. The unit tests of the word path do not include these eight beats.
- The P=64 top level runs once in CI (`make test-p64-top`, started when
  lint ends), without coverage. Its build takes about 1,200 s of CPU and
  6.7 GB. Verilator inlines every instance, so the C++ grows with the
  lanes. Only blocks without parameters can be verilated hierarchically in
  Verilator 5.052 (a block with parameters is inlined again in the final
  run), and of the large repeated blocks only `zm_sync_lane` has none.
- When the SNR is too low for the foe lock count to fill, the frequency
  aid stays on and the frequency word jitters by about 1e-4 Rs at P=16.
- `test_top_speed[SpeedFull]` is an expected failure in CI only. With the
  coverage counters on and seven other workers beside it, the whole bench
  measured 1,707 beats per process second in an earlier CI run, below the
  budget of 2,000, and passed in the last one. `make speed` measures the
  bench without coverage (3,177 to 3,228).
- The recorder samples on the falling edge, so an input changed in the
  first half of a clock (the asynchronous reset in
  `test_top_traffic[ResetMidTraffic]`) shows in that clock's record.
- Verilator's random start values also reach `clk` and `rst_n`, and with
  some seeds a bound checker fails at time zero, before the bench drives
  anything. `test_reset_units` and `test_top_reset` then take the next
  seed and say so.
- zm_adapt relies on the overlap of zm_mimo's regressor lanes (lane k at
  sample n equals lane k-1 at sample n-2); a regressor bus without it
  gives wrong FIR gradients. The specification says so.
- zm_adapt is synthesized module by module. The whole netlist is past what
  OpenSTA holds in 6 GB at P=8, so `make synth` times it in parts with the
  `SYNTH_SPLIT` rule of every unit (see the verification document,
  Synthesis and timing). Its parts at P=8 are the unit, the 60 block sums
  (+1,211 ps), the history (+1,896 ps) and the two matrix products
  (+1,223 ps). The earlier rule of its own (every module below the top
  with its submodules) gave +550 ps on `gr_block` through the step shift
  of zm_adapt_grad into the block sums. The shared rule cuts that path at
  the block-sum pins and times it in pieces. The small-build figure still
  comes from the earlier rule and was not remeasured. The gate-level
  reset check replaces the datapath modules without reset by X sources,
  because the whole 2.9-million-cell netlist and a netlist with only the
  block sums and history replaced do not build in Icarus within 6 GB. With
  zm_adapt_store replaced as well, the detector magnitude in `ad_status` is
  unknown, so the store stays in the check. The regressor history is
  flops (138 kbit at P=64), because it needs a write and a read every clock
  and the RAM wrapper has one port. The synthesis script keeps the
  regressor history, and every delay line, in flops by name and refuses
  any other writable array over 4,096 bits that is not a macro. The
  decision-error phase FIFO of zm_adapt_dd keeps one array of 32 entries
  of 10 bits for each adaptation lane (320 bits), because one array for
  the 16 lanes of P=64 would be 5,120 bits and needs a read and a write
  in the same clock. A P=64 run of zm_adapt
  (`make synth SYNTH_BUILDS=default SYNTH_UNITS=zm_adapt SYNTH_HIER=zm_adapt SYNTH_SPLIT=zm_adapt`)
  merged its copies to 23 distinct modules within a minute and was
  stopped after 11 minutes at 1.6 GB, while it mapped the history
  (138,240 bits in flops), the eighth of 23 modules. It has no figures at
  P=64. At P=8 the same run took 1,019 s in Yosys.
- `make synth` has results for every unit of the main build, and for
  zm_ctl, zm_ingress, zm_cdeq, zm_tr, zm_sync, zm_foe, zm_cpr, zm_demap,
  zm_mon and zm_mimo at P=64 (see the table of the default build). Apart
  from zm_cdeq, zm_foe and zm_mimo, they
  were timed with the former rule, in which every repeated module was a
  part, and have not been rerun with the current one. The main-build figures of zm_ctl,
  zm_mon and zm_cdeq were measured before the current mapping script,
  which runs abc with one choice pass and delay-driven sizing and leaves
  out resource sharing. The others come from it. With the default abc
  script, which starts with `&fraig` and `scorr`, zm_ingress did not
  finish mapping in 95 minutes on the main build, and `&fraig` alone ran
  for more than six minutes on its P=4 abc input, which the current script
  maps in about two minutes. At P=64, zm_tr maps with one Farrow lane
  per module (peak 0.9 GB, 302 s in Yosys). zm_cdeq maps with one
  coefficient bin per module and one module per distinct butterfly twiddle
  in 4,379 s of Yosys. Before the butterflies took their twiddles as
  parameters, each FFT stage of 128 butterflies was mapped on its own, at
  3 to 10 minutes a stage, and that run was stopped after 4 of 16 stages.
  zm_foe maps with one module per NCO lane and per training lane in 246 s
  of Yosys (155 s of it in its check) at a peak of 2.0 GB. Before that
  split, the check of `zm_foe_trn` ran out of 7 GB after 36 minutes, and
  a second run was still in the same check after 24 minutes when it was
  stopped. At P=64 the reader gives zm_mimo about 20,000 modules, one per
  instance (4.0 GB). A run that folded the leaves and cleaned the design
  before merging the copies was stopped after 8 minutes at 4.1 GB. A run
  that merged first but retyped each copy with its own `chtype`, which
  walks every cell of the design, was stopped after 3 minutes in the merge.
  With one `chtype` per merge pass, the copies merge in under a minute. zm_mimo meets 2.5 ns at P=8 with
  +236 ps. Its worst path runs from a group copy of the rotation matrix
  through one inverter that drives all 16 rotation matrices of the group
  (739 ps before layout buffering). On its own netlist a FIR lane has
  +1,084 ps (P=8, 15 taps) and +1,042 ps (P=4, 25 taps), and +753 ps
  inside the unit, where each window sample fans out to the lanes. At
  P=64 the matrices and lanes are parts, so both of these paths are timed
  in pieces, without the load of the matrix and lane pins. A group still
  drives 16 rotation matrices there, as at P=8. No
  failing path is known in the units synthesized, so nothing was
  pipelined from a synthesis result. Every figure is before placement.
  The whole main build does not finish coarse synthesis within 48
  minutes, so synthesis runs unit by unit. A unit too large for OpenSTA
  (zm_cpr and zm_adapt at P=8 and every unit at P=64) is timed in parts,
  so a path through the pins of a part is timed in two pieces, each
  against the whole clock, and their sum is not checked.
- zm_mimo forms its products as radix-8 Booth rows, which synthesize to
  half the cells of the former multipliers but give Verilator more to do,
  because it flattens every lane. `verilator --lint-only` of zm_mimo alone
  at P=64 takes 3.8 GB and 123 s (546 MB and 21 s with the former
  multipliers). The lint of the whole default build takes 350 s of CPU and
  6.8 GB, and the P=64 top-level build 1,213 s of CPU, 10.7 minutes wall
  on four compile jobs and 6.7 GB (3.3 GB before), so CI starts the P=64
  top level only when lint has ended.
- `make pnr` passes for zm_ctl and for the repeated modules of zm_adapt,
  zm_cpr and zm_mimo. It lays the block out unit by unit
  at the small build's parameters (P=4, 25 taps, 16 test phases) from
  `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`, at 2.5 ns with a
  500 ps maximum and a 100 ps (inputs) or 0 ps (outputs) minimum delay on
  every port, 50 ps of setup and 20 ps of hold clock uncertainty. The
  100 ps minimum input delay stands for the clock insertion delay of the
  driving unit. With 50 ps measured from the ideal clock (the earlier
  constraint), zm_ctl missed BC hold by 3.0 ps after its routing, and a
  run with a 20 ps hold repair margin stopped in clock tree synthesis at
  the flow's buffer limit. zm_mon stops in clock tree synthesis with both
  constraints (two attempts): its register tree is balanced against the
  clock pins of its two fakeram7_256x256, hold repair starts from 1,355
  endpoints below zero (-277 ps at `u_ber.br_sym_s1`, the first register
  of the symbol inputs) and reaches the buffer limit after 6,130 buffers
  with -117 ps left. Its registers see a larger insertion delay than the
  100 ps the constraint assumes. An input constraint taken from the clock
  arrival at a register of the unit (`set_input_delay -reference_pin`)
  would model the balanced top-level tree, and has not been tried.
- CI takes 2,313 s on 8 cores (aim ten minutes), and its 15,119 s of CPU
  project to at least 126 minutes on two cores, past the 120-minute limit
  of a two-core machine. The test step grew from 1,021 s to 1,899 s since
  the last landing, with two compile jobs per unit build and 17 more
  cases; the cause of the rest was not traced. It has not been run on a
  two-core machine.
- The zm_demap layout does not finish. Its detailed routing needs more
  than the 10 GB that a layout may take on the shared machine: 11.1 GB at
  30 % of the first iteration on four threads, and 9.9 GB at 20 % on two,
  and both runs were stopped there. A first run was ended by the kernel's
  out-of-memory killer at 3.7 GB while other jobs held the rest of the
  machine. The router's memory grows with the work done and hardly with
  the thread count. Before routing the unit has 49,952 cells, 6,165.7 um2
  and +738.7 ps of WC setup slack, and hold repair has brought WC hold to
  +0.07 ps with 3,151 buffers on 900 endpoints (the worst at -290 ps, the
  symbol input registers `dm_sym_s1`). No BC figure exists for it.
- Every unit past 40,000 cells at P=4 but zm_cdeq is represented by a
  finished layout of a repeated module alone (see Layout), and a path through the ports of
  such a module is checked only up to the port. The block controls of
  zm_adapt_grad_coef fan out to all 100 copies, and this net was the
  worst path of zm_adapt at P=4 in synthesis (+630 ps). The
  polarization-alignment product of zm_foe is in no layout. zm_ingress is
  represented by zm_ingress_lane only. Its polarization stage
  zm_ingress_pol is 117,905 cells at P=4 in the flow synthesis, and the
  Gram-Schmidt and AGC datapath of each sample, which holds most of the
  unit, is a generate block of zm_ingress_pol and not a module of its own.
- The zm_cdeq_fft_stage layout (stage 0, 25,789 cells) was stopped at
  global routing and has not been rerun. After clock tree synthesis it had
  +516.9 ps of WC setup slack and +0.01 ps of BC hold slack, and hold
  repair had added 4,512 buffers on 522 endpoints (the worst at -180.4 ps,
  the first butterfly registers `cd_sum_*_s1` and `cd_diff_*_s1`, which
  take the stage inputs through an adder and a clip). The 16 coefficient
  bins (zm_cdeq_coef_bin, 11,602 cells each in the flow synthesis) have
  not been laid out.
- `make gates` checks the reset from unknown values of each unit's P=4
  netlist in Icarus, and runs the top-level smoke test in Verilator with
  one unit's netlist at a time and the rest of the top level in RTL. The
  whole small top level as one netlist has not been run. In the reset
  check, zm_mimo's four filter lanes and zm_adapt's modules without reset
  drive X on every output. That can only add unknown values, so the passes
  hold for the real modules, but their own gates are not simulated there
  (about 13 GB and 33 GB in Icarus). The tags of zm_cpr and zm_foe are
  checked only while their valid is high, because their specifications
  leave them undefined otherwise. zm_cpr's reset check was not run on the
  present RTL, because it needs about 7 GB. The top-level test passes for
  every unit but zm_adapt, which is not run, because about
  1.1 million of its cells do not repeat and would be verilated as one
  library, and Yosys alone passed 5 GB while it expanded its regressor
  history.
- zm_sync searches on three-bit differential codes (8 trees of 63 terms
  per candidate lane, 32,256 adders of 5 to 9 bits at P=64) and forms the
  full-precision sum only for the best pair peak of each beat. Against the
  full-precision ratio of the former search, the coarse ratio is about
  0.1 lower on the training at 10 dB (0.89) and reaches 0.53 on data
  windows, so the training clears the threshold by 0.14 at 10 dB and the
  data windows stay 0.22 below it. At
  P=64 the 64 lanes are still 951,360 cells and the correlator 99 % of
  zm_sync. The Y row shift corrects offsets of one or two symbols only.
- Mutants of every unit run in CI. Rows 08, 09, 11 and 25 are settled by
  eqy proofs of equivalence (each row names its command,
  `python3 dv/mutants/run.py --equiv --ids NN`, which CI lists but does
  not rerun). Rows 13 (sync) and 28 (cpr) are the two waivers: row 13 is
  equivalent by reasoning only (the flushed symbol cancels in the running
  sums and falls in beats the correlator discards), and row 28 changes only
  outputs that the cpr specification leaves undefined at a clear. Rows 18
  (tr) and 29 (demap) apply their fault to lines that were rewritten since
  the draw.
- The token-order proof covers a model of the chain (the real
  `zm_commit_stage` with each unit's stated latency), not the unit RTL;
  the bound checker `zm_token_chk` checks the same property on the real
  chain in every top-level simulation.
- CI meets the half-hour aim on 8 cores but is far from ten minutes:
  `.ci/run` on a clean clone with an empty HOME took 1,436 s (24
  minutes). The P=64 top level, started after lint, is the last step to
  end. An earlier run of the same steps beside a layout took 1,810 s, with
  the machine's 23 GB near full (the default-build lint peaks at 7.8 GB
  and the P=64 top-level build at 6.7 GB). The 2-core figure is a
  projection from the 8,993 s of CPU that `.ci/run` adds up over its
  steps: at least 4,496 s (75 minutes) if both cores are kept busy, inside
  the 120-minute limit but not measured on a 2-core machine. No test was
  moved out of CI.
- `zm_tr` unit builds keep a VPI depth of 2. At depth 1 the random start
  values change, and two pull-in seeds (`test_tr_recentering[16-150]` and
  `[64--150]`) then fail a bound checker at time zero, as described for
  `test_reset_units` above.
- Linting the P=64 build takes about 350 s of CPU and 6.8 GB.
- At P=64 the capture macros are used at half depth, because the platform
  has no shallower macro. The SNR, EVM and BER windows are powers of two
  superframes. The 16QAM training BER estimate reads about two thirds of
  the data BER, because training symbols sit on the outer corners.
- The timing aid slows timing lock at P=4 to 16 (about 100 blocks from
  +/-200 ppm, against 17 without it); clear `TR_CTRL.AID` where the PI
  loop alone pulls in. After the handover the integral path can swing the
  word by up to 80 ppm at P=64 (measured before the reset `RC` became 6), at exactly +/-200 ppm the word sits at its
  rail and cannot recentre, and far beyond the range (600 ppm) the loop
  can lose the timing phase without a slip flag.
- The I/Q residual bounds of zm_ingress were widened from 0.2 dB and 0.02
  to 0.4 dB and 0.04 after the first runs showed that one 8,192-sample
  estimate varies by about 0.1 dB. The tighter figures were the unit's own
  targets, not the requirements'.
- `sw/zm_regs.h` is kept in step with `rtl/include/zm_regs.vh` by hand;
  `test_regs_header` checks that they agree.
