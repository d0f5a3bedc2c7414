Verification
============

Top-level checks
----------------

A top-level case records the unit boundaries named in its ``PROBE_UNITS``
and, at its end, replays the transaction model of each of those units
against the records. The replay takes several times the CPU time of the
simulation (49 s of CPU for all ten units over the 15,118 clocks of
``AcquireQpsk1101``, of 69 s for the whole case, zm_adapt, zm_cdeq,
zm_cpr and zm_mimo the largest), so
each unit is replayed in full once per build and kind of run, and the
other cases replay the units that their feature drives.

====================================== ========================== =======================================
Case                                   Units replayed             Feature at those boundaries
====================================== ========================== =======================================
``SmokeAcquire`` at P = 4, 16 and 64   all ten                    the only top-level run of its build
``AcquireQpsk1101``                    all ten                    the fixed-tap chain at P = 8
``GapsInTrainingPilotCommit``          all ten                    bubbles pass through every unit
``ResetMidTraffic``                    all ten                    every unit restarts from reset
``AlignmentOffset3``                   all ten                    the blind chain at P = 8
``ShortResetMidTraffic``               sync, foe, cpr, demap, mon the relock after a two-clock reset
other ``AlignmentOffset*``             mimo, adapt, sync, demap   the window alignment and the Y row
``SopAfterDgd``, ``SopBeforeDgd``      mimo, adapt                the tracker and rotation under SOP
                                                                  rotation
``TapCentering``, ``LongBlocks``       mimo, adapt                centering shifts and FIR blocks of
                                                                  four beats
``LeakageInTracking``                  adapt                      leakage
``Acquire16qam1601``                   sync, foe, cpr, demap, mon acquisition and monitoring in 16QAM
other ``Acquire*`` seeds               sync, foe, cpr, demap      frame search, frequency and phase loops
``DeskewIOnLanes``, ``DeskewQOnLanes`` ingress                    the deskew
``SwappedPolarization``                mimo, adapt, sync, foe     swap, row exchange and coarse estimate
``QuarterTurnSlips``                   cpr, demap                 phase slips and their correction
``InterpolatorSlipOnBlockBoundary``    tr, mimo, sync, demap      slip flag, slip tag, the new search and
                                                                  the LLRs after the relock
``FrameLossRecovered``                 foe, cpr, demap            training update while locked and the
                                                                  LLRs after the relock
``PilotEvmRecovered``, ``Los*``,       demap                      the noise estimate and the LLRs after a
``SaturatedInput``                                                restart and relock
``LosDeadInputBetweenGaps``,           mon                        the dead input, power, hold and loss-of-lock
``LosWeakInput``,                                                 causes clock by clock
``SlipWhileMissCounted``
``CorruptedTraining*`` at P = 8 and 4, cpr, mon                   the references of a corrupted training,
``CorruptedTrainingThrice``                                       the misses and the loss-of-lock causes
``CorruptedTraining16qam*``,           cpr, mon, adapt            the decision-directed error and the LLR scale on
``IntactTraining16qam*``                                          a corrupted training and on an intact one
``SlipBeforeTraining16qam*``           cpr, mon                   the slip before a training and its correction
``FrequencyRampThroughZero``           foe, cpr                   the word, the aid and the references through
                                                                  the ramp
``TimingRangeEdgeUp``, ``...Down``     tr                         the word, the offset and the recentering
``FormatChangeUnderTraffic``           adapt, cpr, demap, mon     every unit that takes the format
``FormatChangeOnTarget``               cpr, demap, mon            the switch of the LLR format
``PhaseCountUnderTraffic``             cpr                        the test-phase count
other blind cases with the probe on    adapt                      each mode of the adaptation
monitor cases                          mon                        capture, SNR, EVM and BER
====================================== ========================== =======================================

This is enough because a unit model sees nothing but the records of its
own boundary. A unit that passed its full replay in one case on the same
build meets the same rules in another, and only what that case changes at
the unit's boundary (a skew, a swap, a slip, a format, a gap or a reset)
adds to the check. Every case still checks the LLR port through the
decoder model, its registers and the bound checkers, which run on every
clock of every case. The pull-in, frequency-edge, reconfiguration and
token cases replay no unit and record none, and so does
``TimingBeyondRange``.
``SmokeAcquire`` also replays every unit when the chain misses its lock, so
that a failed acquisition names the first unit that departs from its model.

P = 64 top level
~~~~~~~~~~~~~~~~

The P = 64 top level is the largest Verilator build. Verilator inlines every
instance, so the C++ grows with the lanes, and the 64 correlator lanes of
zm_sync alone would make a quarter of it. ``dv/zmdv/hier_blocks.vlt`` lists
the blocks that are verilated once as hierarchical blocks and shared by all
their instances. Verilator 5.052 inlines a hierarchical block with
parameters again in its final run, so only ``zm_sync_lane``, which has
none, is listed. The P = 64 top level also writes its C++ in files of ten
times the default size, because each file loads the precompiled header of
the whole model. The other builds are flat and keep the default.

CI runs the P = 64 top level once (``make test-p64-top``, started when
lint ends), without coverage, for the smoke test and seed 8511 of the
accuracy channel from reset (about 40 s more). Its build takes about 1,200 s of CPU and
6.7 GB. The table gives the builds of ``make test-p64-top`` (its first
run builds) with three compile jobs on a loaded 8-core machine.

=============================================== ============================ ========= ======== ======== =================
Build                                           C++                          Wall      CPU      Peak     Load average
=============================================== ============================ ========= ======== ======== =================
flat, default file size                         594 MB in 779 files          1,291 s   1,684 s  4.3 GB   28 to 40
``zm_sync_lane`` as a hierarchical block        464 MB in 569 files, and a   1,245 s   1,530 s  3.3 GB   23 to 29
                                                1.4 MB library for the 64
                                                correlator lanes
the same, again                                                              621 s     1,168 s           13 to 22
hierarchical, ten times the default file size   463 MB in 74 files           597 s     929 s    3.3 GB   10 to 18
as built now, with the Booth rows of zm_mimo                                 641 s     1,213 s  6.7 GB
                                                                             (build
                                                                             and run)
with the coarse sync search                                                  922 s     1,731 s  not      loaded machine
                                                                                                measured
=============================================== ============================ ========= ======== ======== =================

zm_mimo forms its products as radix-8 Booth rows, which synthesize to half
the cells of the former multipliers but give Verilator more to do, because
it flattens every lane. ``verilator --lint-only`` of zm_mimo alone at
P = 64 takes 3.8 GB and 123 s (546 MB and 21 s with the former
multipliers). The lint of the whole default build takes 350 s of CPU and
6.8 GB, and the P = 64 top-level build 1,213 s of CPU, 10.7 minutes of wall
time on four compile jobs and 6.7 GB (3.3 GB before), so CI starts the
P = 64 top level only when lint has ended.

Measured results
----------------

The tables give the figures of the top-level and unit runs. Every figure
was measured on the main build (P = 8) unless it says otherwise, by the
test or make target named beside it. Synthesis, layout, gate-level,
coverage and CI figures stand in their own sections.

Requirement targets
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - Accuracy channel (16QAM, 18 dB, seed 8101) at the reset settings
     - LOCKED at 4.06 superframes, no restart, output SNR 17.04 / 17.17 dB
       against 17.27 / 17.23 dB for the float model (target met, 0.23 dB
       below the float model and 0.24 dB above the channel bound on X),
       with the filtered Gram-Schmidt update of zm_ingress and the slip
       score of zm_cpr; before them 16.99 / 17.15 dB with LOCKED at 3.94
       superframes and mimo, adapt, foe, cpr and demap equal to their
       models over 17,352 clocks
     - ``test_top_accuracy``
   * - Accuracy channel at the reset settings, seeds 8102, 8103, 8104 and
       7001, on the present RTL
     - output SNR 17.17 / 17.33, 17.15 / 17.22, 17.15 / 17.33 and
       17.17 / 17.23 dB against 17.26 / 17.21, 17.20 / 17.19, 17.10 / 17.16
       and 17.15 / 17.36 dB for the float model, target met on all four
     - ``make targets`` (``test_top_accuracy_seeds``)
   * - Float receiver on the accuracy channel, blind, at the reset settings
       of zm_ingress and zm_adapt, RDE rings decided on the raw output power
     - 17.27 / 17.23 dB output SNR (seed 8101), 17.16 / 17.37 dB (seed
       7001), tracking from 2.00 superframes
     - ``test_channel::test_float_receiver_accuracy_channel``,
       ``test_float_receiver_accuracy_channel_other_seed``
   * - Sequencer state times on the accuracy channel (seed 8101)
     - CMA left at 1.10 superframes, FRAME with a Y row shift to 2.93, FOE
       to 3.12, CPR to 3.92, then RDE and DD, LOCKED at 3.97 with no restart
     - ``test_top_accuracy`` (state entries in its log)
   * - Accuracy channel without CD, ADC at 32 LSB rms, at the small build
       (P = 4), seeds 8111 to 8114, reset settings
     - LOCKED at 2.07, 2.04, 2.10 and 2.07 superframes (DD waiting for its
       first pilot EVM result), no restart, output SNR
       17.30 / 17.35, 17.38 / 17.30, 17.41 / 17.38 and 17.33 / 17.32 dB in
       the last whole superframe 2.2 superframes after the lock (target
       met), against 17.38 / 17.43, 17.43 / 17.44, 17.44 / 17.36 and
       17.40 / 17.36 dB for the float receiver. With the step shifts of
       P = 8 at P = 4, 8111 and 8112 stayed in CPR past four superframes
       and 8113 and 8114 read 16.91 / 16.90 and 16.96 / 16.84 dB. A run of
       8113 with the probe on, outside the test suite, had mimo, adapt, foe
       and cpr equal to their models over 25,928 clocks (17,515 tap loads)
     - ``test_top_accuracy_small`` (8111, in CI), ``make targets``
       (``test_top_accuracy_small_seeds``)
   * - The whole accuracy channel, 1,000 ps/nm included, at the default
       build (P = 64) from reset, seeds 8500 to 8519: lock within four
       superframes from the first ADC beat on 19 of 20, hold for two more,
       and the channel SNR less 1.2 dB and the float receiver less 0.4 dB
     - met: 20 of 20 enter LOCKED at 3.75 to 3.81 superframes and hold
       it, output SNR 17.27 to 17.70 dB against 17.26 to 17.73 dB for the
       float receiver, at most 0.39 dB below it; see Accuracy at P = 64
     - ``make targets`` (``test_top_reset_accuracy_p64``), seed 8511 in
       CI (``test_top_reset_accuracy_p64_ci``)
   * - The same channel without CD at the default build, seeds 8111 to
       8114, with the sequencer started after the CD commit
     - met on 8111, 8113 and 8114: LOCKED at 3.03 to 3.17 superframes, no
       restart, output SNR 17.55 / 17.55, 17.54 / 17.54 and
       17.31 / 17.34 dB. Not met on 8112 (expected failure): LOCKED at
       3.06 superframes with no restart, 16.83 / 16.67 dB
     - ``make targets`` (``test_top_accuracy_p64``)
   * - Acquisition on the channel without CD at the default build, seeds
       8400 to 8419
     - met: 19 of 20 enter LOCKED at 3.03 to 3.06 superframes and hold it
       for a superframe; 8419 enters LOCKED at 3.06 superframes and
       restarts with cause EVM 64 beats later
     - ``make targets`` (``test_top_acquisition_p64_19_of_20``)
   * - Blind acquisition within four superframes, 20 seeded 16QAM channels
       at 18 dB (random frequency offset, CD, DGD, polarization and clock
       offset)
     - 19 of 20 locked with the 128-symbol cpr hold, the slip score of
       zm_cpr and DD waiting for its first pilot EVM result; LOCKED entered
       at 1.97 superframes (8206, 8213, 8214), 2.97 to 3.03 (15 seeds) and
       3.97 (8211), taken from the sequencer state net. Seed 8200 entered
       LOCKED at beat 8197, 5 beats past the bound of 8,192 (beat 8189 with
       the one-block hold, 8 clocks shorter at P = 8)
     - ``make targets`` (``test_top_acquisition_19_of_20``)
   * - 10^6 symbols at 16 dB on the accuracy channel, seeds 8301 to 8304,
       counted from the first LOCKED, ``MON_LOL.EVM_MAX`` at 25 %,
       ``CPR_CTRL.HALF`` at 15 and ``CPR_CTRL.LOCK_SCORE`` at 63
     - all four pass (target met): first LOCKED at 3.00, 4.03, 4.03 and
       4.00 superframes, no restart and no half turn after it, one
       corrected slip (8304), worst data block 0.111 in each
     - ``make targets`` (``test_top_cycle_slips``)
   * - 50 random commits at 22 dB after blind acquisition (seed 4101; format
       19, CD bank 25, taps 18, step sizes 27, timing gains 29, foe gains
       25, test phases 19), reset ``SH_MU`` 0x6686
     - no loss of lock, every commit applied on its programmed superframe,
       every unit boundary bit-exact over 115,952 clocks (zm_adapt: 111,511
       tap, 111,511 tracker and 111,504 rotation loads); 3 symbol errors in
       51 whole output superframes, all 16QAM and 570 symbols or more from
       any commit, at 20.6 to 21.0 dB output SNR, where white noise gives
       1.36 over the 19 whole 16QAM superframes (target not met)
     - ``make targets`` (``test_top_reconfig[RandomCommits]``)
   * - Commit of the tracker step ``MU_TRK`` from its reset 6 to 7 alone,
       16QAM at 22 dB (seed 4201)
     - lock held, commit applied on its superframe, spread of the tracker
       and rotation gains 0.4 to 0.5 % before and 0.5 % after, output SNR
       21.23 / 21.03 to 21.40 / 21.30 dB and 0 symbol errors in the 3 output
       superframes from the commit on; 2 symbol errors on Y in the first
       whole output superframe, before the commit, at 20.71 / 20.60 dB
       (expected failure)
     - ``test_top_reconfig[TrackerStepUnder16qam]``

Acquisition and smoke tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - Fixed-tap acquisition from reset at 20 dB, QPSK seeds 1101, 1102,
       1103
     - lock after 2.79 superframes, every unit boundary bit-exact, 0 bit
       errors, output SNR 19.44 / 19.39, 19.71 / 19.67 and 19.85 / 19.51 dB
       against 19.28 / 19.24, 19.34 / 19.30 and 19.41 / 19.35 dB for the
       float receiver
     - ``test_top_acquire``
   * - Fixed-tap acquisition from reset at 20 dB, 16QAM seeds 1601, 1602,
       1603
     - lock after 2.79 superframes, every unit boundary bit-exact, BER
       2.3e-5, 7.8e-6 and 0 within the white-noise bound, output SNR 19.36 /
       19.49, 19.30 / 19.46 and 19.57 / 19.48 dB against 19.12 / 19.20,
       19.08 / 19.14 and 19.18 / 19.04 dB
     - ``test_top_acquire``
   * - Fixed-tap smoke test on the small build (P=4, 300 ps/nm)
     - lock after 2.86 superframes, every boundary bit-exact, 0 bit errors
     - ``test_top_smoke[small]``
   * - Fixed-tap smoke test on the mid build (P=16, 7 taps, 1,000 ps/nm,
       seed 6416) on the reset settings
     - lock after 2.79 superframes, every unit boundary bit-exact, 0 bit
       errors over 2 output superframes, output SNR 19.54 / 19.33 dB against
       19.42 / 19.12 dB for the float receiver
     - ``test_top_smoke[mid]``
   * - Fixed-tap smoke test on the default build (P=64, 2,000 ps/nm, seed
       6464, QPSK at 20 dB), reset ``TR_CTRL`` and ``TR_PATH`` of P=64,
       simulation and replay of all ten boundaries
     - LOCKED 3.49 superframes after the sequencer starts (clock 3,755
       against 2,862 in the probe records; the bench polls once a superframe
       and reads it at 4.06) and held to the end of the 4,926-clock run,
       output SNR 18.53 / 18.44 dB (float model 17.68 / 17.72 dB), 0 bit
       errors in three output superframes, every boundary bit-exact against
       its model
     - ``make test-p64-top`` (``test_top_smoke_p64``), state clocks from its
       probe records (``ZM_PROBE_DUMP``)
   * - Blind acquisition from reset, QPSK at 20 dB
     - output SNR 19.57 / 19.46 dB (X / Y), 0 bit errors
     - ``test_top_blind[BlindQpsk]``
   * - Blind acquisition, 16QAM at 22 dB
     - lock after 2.03 superframes, output SNR 20.79 / 20.66 dB, 0 bit
       errors; at every alignment offset
       0 to 7, 20.52 to 20.76 dB, 0 bit errors
     - ``test_top_blind[Blind16qam]``, ``[AlignmentOffset0]`` to
       ``[AlignmentOffset7]``
   * - Blind 16QAM at 18 dB with 1 Mrad/s SOP rotation after / before the
       DGD (seed 3001, 500 ps/nm)
     - lock after 3.05 superframes, output SNR 17.46 / 17.59 dB and 17.51 /
       17.57 dB
     - ``test_top_blind[SopAfterDgd]``, ``[SopBeforeDgd]``
   * - Both outputs on the X input at the start
     - one restart, cause SINGULAR from CMA with the re-seed in CMA, relock
       1.99 superframes after it, ``llr_sof`` on symbol 0, 0 bit errors
     - ``test_top_blind[SingularRecovered]``
   * - Swapped polarizations with taps for the unswapped channel
     - lock after 2.79 superframes, every boundary bit-exact, 0 bit errors
     - ``test_top_directed[SwappedPolarization]``
   * - 16-sample deskew on the I or the Q lanes
     - lock after 2.79 superframes, every boundary bit-exact, 0 bit errors
     - ``test_top_directed[DeskewIOnLanes]``, ``[DeskewQOnLanes]``

Equalization and adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - cdeq against a float overlap-save, input at -18 dBFS
     - 52.1, 49.5 and 46.1 dB SNR at P = 4, 8 and 16
     - ``test_cdeq[*-overlap_save]``
   * - zm_mimo with samples at -2048 and taps and matrix elements at -32768,
       where a product reaches 2^27 and a matrix row sum 2^28
     - every output beat and regressor equal to the exact reference on the
       main and small builds (the former lane clipped the product and the
       former matrix wrapped the sum)
     - ``test_mimo_unit`` (``extreme_values``)
   * - zm_adapt against its chain model on every clock while it adapts,
       special unitary tracker and rotation
     - bit-exact in BlindQpsk, Blind16qam (8,751 tap, 8,751 tracker and
       8,744 rotation loads), SingularRecovered and YOutputLate, and through
       the 50 random commits (111,511 tap loads, including tap-count
       changes)
     - ``test_top_blind``, ``make targets``
       (``test_top_reconfig[RandomCommits]``)
   * - Tap centering, QPSK at 20 dB on the metro channel with a 50 ppm
       clock offset (seed 3101), start taps of hxx and hyy six taps after
       the centre (centroid +6.00 taps), taken by the adaptation in CMA
     - three centering shifts, all in CMA and 18 and 40 clocks apart,
       ``CSHIFT`` 3; centroid at most 0.105 taps from the centre
       from the last shift to the end (+0.081 when CMA is left, +0.051 at
       the end, limit 2); lock after 2.92 superframes with no restart, 0 bit
       errors, 19.52 / 19.41 dB; mimo and adapt bit-exact over 15,078
       clocks (10,576 tap loads); 94.8 and 103.5 s of CPU in two runs
     - ``test_top_blind[TapCentering]``
   * - Leakage, QPSK at 20 dB on the metro channel (seed 3201),
       ``ADAPT_CTRL.LEAK`` 11 written one superframe after LOCKED
     - tap energy +4.555 dB over the superframe before the write, +3.674 dB
       over the last superframe (3.2 superframes after it) against
       +3.670 dB from the leakage rule (tolerance 0.25 dB); 0 bit errors in
       4 output superframes, 19.32 / 19.18 dB; adapt bit-exact over 19,344
       clocks (14,903 tap loads); 105.6 s of CPU (105 to 139 s when it also
       replayed mimo)
     - ``test_top_blind[LeakageInTracking]``
   * - FIR blocks of four beats (``ADAPT_CTRL.BLOCK`` 2) from reset, 16QAM
       at 22 dB on the metro channel (seed 3401)
     - tap loads four clocks apart in CMA (443 loads), RDE and LOCKED
       (1,188 loads), and in DD but for one gap of five clocks where the
       decision error takes over; lock after 2.03 superframes with no
       restart, 0 bit errors; mimo and adapt bit-exact over 13,208 clocks
       (2,188 tap loads); output SNR 20.50 / 20.48 dB, Y below the 1.5 dB
       margin of the blind cases (expected failure); 69.2 and 89.0 s of CPU
       in two runs
     - ``test_top_blind[LongBlocks]``
   * - zm_adapt tracker and rotation loop latency
     - 10 clocks (tracker) and 17 clocks (rotation) at every P, asserted on
       every load; the matrix form is asserted on every clock
     - ``a_trk_loop``, ``a_rot_loop``, ``a_trk_form``, ``a_rot_form`` of
       ``zm_adapt_sva`` in every simulation
   * - Bit-exact zm_mimo and zm_adapt models beside the float receiver on
       the accuracy channel (seed 8101, five superframes, float carrier
       stage and timing, reset step sizes, float receiver on its defaults)
     - tracker and rotation keep unit gain and no common phase (largest
       departure 0.000), output gains within 0.45 dB and tap energy within
       0.09 dB of the float from one superframe after tracking (limit
       0.5 dB), output SNR 17.12 / 17.29 dB against 16.94 / 17.16 dB
     - ``test_adapt_trajectory``
   * - Bit-exact zm_mimo and zm_adapt models at P = 64 beside the float
       receiver on the channel of ``test_top_accuracy_p64`` (seeds 8111 to
       8114, eight superframes, RDE after one superframe and the frame
       search after two, SNR from two superframes after tracking)
     - 17.62 to 17.76 dB on both outputs against 17.51 to 17.71 dB for the
       float receiver, target 16.8 dB, with the decision rule above P = 8
       and the timing gains of the float receiver scaled by P. The models
       with the unit start tap and no rate path read 0.86 to 15.49 dB on
       the same seeds before those two changes.
     - ``test_adapt_trajectory_p64``
   * - Start taps, rotation rate path and RDE step of the zm_adapt and
       zm_mimo models above P = 8, with a beat of constant rotation gradient
       in every clock at P = 16 and 64, blind FIR blocks of one beat at P =
       4, 8, 16 and 64, and a closed rotation loop on QPSK at 16 lanes under
       3e-4 rad of SOP rotation per beat
     - hxx and hyy equal the table of the zm_adapt specification for NTAPS
       of 7 to 25 after reset and after a restart, and the unit tap at P = 4
       and 8. The rate sums grow by twice the gradient in IDLE to RDE with
       ``TRK_EN`` high and by the gradient otherwise, with the state registered in the
       clock before the write, from the first rotation write, 15 clocks
       after the first beat. They stop at VMAX, hold through a re-seed
       and clear on ``ROT_EN`` or ``ADAPT_EN`` low and on a restart. The FIR
       step shift is one less for a block of RDE beats above P = 8 and
       unchanged for CMA, for QPSK in RDE and at P = 4 and 8. Crosstalk is
       -77.5 dB with the rate path against -46.3 dB without it.
     - ``test_model_adapt``, ``test_model_mimo``
       (``test_reset_taps_without_a_load``)

The centering case starts from taps written off centre, because no
condition of the channel moves the FIR energy by itself. A delay common to
the lanes is taken up by the window alignment, since the FIR adapts from
its start tap whatever the delay, and a clock offset is taken up by the
timing loop, whose offset stays within about one sample. The case therefore
stands for a tap set stored for a link whose delay has since moved by six
samples. The adaptation takes the taps only in CMA, because the entry of
WAIT from IDLE also pulses ``seq_clear`` (seen in the records of the case),
which returns taps owned by the adaptation to their reset values.

The leakage case predicts the tap energy from the specification's update.
Each block removes ``acc / 2^L`` and adds ``2^-MU_DD`` times the block mean
of ``e conj(r)``, so each row of the FIR settles at ``(R + g I)^-1 p`` with
``g = 2^(MU_DD - L)`` (1/32 here), where R is the covariance of the X and Y
regressors of the adaptation lanes and p their correlation with the
target. Without leakage ``p = R w0``, so the case applies
``(R + g I)^-1 R`` to every tap set of the superframe before the write,
with R measured from the recorded regressors of the last superframe, and
compares the mean energy with the mean energy of the tap sets seen in that
last superframe. The prediction is taken per tap set, because the energy
of a row under this operator does not change with a common phase of the
taps or with a unitary mixing of the rows, which the tracker and the phase
loops leave free. The smallest regressor eigenvalue is 0.0046 against
``g`` of 0.031, so leakage acts mostly on the part of the taps outside the
signal band, which the update without leakage drains only slowly.

Timing recovery
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - Timing pull-in from -200 / +200 ppm with the frequency aid and the
       reset ``TR_CTRL`` of each P
     - lock by block 101 / 100 at P=4, 98 / 98 at P=8, 98 / 98 at P=16, 123
       / 120 at P=64, no slip, largest interpolator offset 0.81 samples
     - ``test_tr_unit::test_tr_pull_in``, ``test_tr_recentering``
   * - Timing loop on a clock ramp from -200 to +200 ppm at 1 ppm per block,
       then 400 blocks at +200 ppm
     - no slip, largest offset after lock 2.26 samples at P=8 and 2.50 at
       P=16, word within 5 ppm from block 739 and 753 (the ramp ends at
       block 600, and the recentering swings the word past the offset
       until then)
     - ``test_tr_unit::test_tr_ramp[8]``, ``[16]``
   * - Timing loop model with each word delayed by the synthesizer path of
       the top level, +100 ppm, start phase 0.9 sample, reset ``TR_CTRL``
       and ``TR_PATH``
     - no slip; lock by block 104 / 104 / 109 / 122 and word within 5 ppm by
       block 218 / 209 / 223 / 142 at P=4 / 8 / 16 / 64; timing phase after
       lock (8-block mean) within 0.12 / 0.10 / 0.05 / 0.03 samples of its
       final value (0.16 / 0.14 / 0.14 / 0.37 without the compensation)
     - ``test_model_tr::test_loop_with_the_word_path``
   * - Timing loop model at P=8 with a 400-clock word path and ``TR_PATH``
       at 400
     - phase after lock within 0.08 samples (0.22 with ``TR_PATH`` at 0)
     - ``test_model_tr::test_loop_with_a_long_word_path``
   * - Timing loop unit with each word delayed by the word path, the channel
       of the model cases (+100 ppm, start phase 0.9 sample), ``TR_PATH``
       set to the path
     - P=8 with 400 clocks / P=16 / P=64 with the top-level path: lock at
       block 105 / 110 / 126, word within 5 ppm from block 195 / 223 / 139,
       phase after lock within 0.076 / 0.054 / 0.031 samples, no slip, every
       beat and word equal to the model
     - ``test_tr_unit::test_tr_word_path[8-400]``, ``[16-1]``, ``[64-1]``
   * - Sender exactly at the edge of the pull range, +200 ppm at P=8 and
       -200 ppm at P=64, for 820 blocks
     - P=8: lock at block 98, word within 5 ppm from block 170, word at
       lock -190.4 ppm and -200.1 ppm at the end, offset +0.01 samples
       after 820 blocks, no word at a rail, integrator inside the word
       range on every PI update, no slip
     - ``test_tr_unit::test_tr_edge_of_range[8-200]``, ``[64--200]``
   * - Sender at +300 ppm, beyond the pull range and inside the word range
       (P=16)
     - lock at block 102, word within 5 ppm from block 197 and -298.0 ppm
       at the end, largest offset 0.61 samples, integrator inside the word
       range, no slip, model bit-exact
     - ``test_tr_unit::test_tr_beyond_pull_range``
   * - Sender clock 100 ppm past the rail of the word, 500 ppm (P=16)
     - a slip every 39 to 40 blocks against 39.1 expected, timing phase held
     - ``test_tr_unit::test_tr_forced_slip``
   * - Timing pull-in through the synthesizer at +200 and -200 ppm at the
       top level
     - locked after 2.79 superframes, synthesizer at +201.9 / -201.9 ppm
       after 400 blocks, no slip, 0 bit errors
     - ``test_top_directed[PullInUp]``, ``[PullInDown]``
   * - Timing pull-in at +40 ppm with the frequency aid cleared (PI loop
       alone)
     - lock at block 17, no slip, model bit-exact, aid round count 0
     - ``test_tr_unit::test_tr_pull_in_without_aid[8-40]``
   * - Interpolator slip at the top level, sender at 430 ppm, 30 ppm past
       the rail of the word
     - one slip counted, flagged at tr and tagged at mimo, restart from
       LOCKED with cause SLIP, relock 2.03 superframes after the clock
       returns to 390 ppm, 0 bit errors, tr, mimo, sync and demap equal to
       their models
     - ``test_top_directed[InterpolatorSlipOnBlockBoundary]``
   * - Sender clock at exactly +200 / -200 ppm, held ten superframes after
       lock (seeds 5203, 5204)
     - lock, no restart and no slip, word within 0.60 / 0.55 ppm of the
       sender from block 400, interpolator offset within 0.258 / 0.301
       samples from block 800 and within 0.049 / 0.007 samples of the
       word-path compensation from block 820, tr equal to its model
     - ``test_top_directed[TimingRangeEdgeUp]``, ``[TimingRangeEdgeDown]``
   * - Locked at +190 ppm, then the sender at 500 ppm (100 ppm past the rail
       of the word) for 259 blocks and back at +190 ppm, acquisition state
       timeouts of four superframes (seed 5602)
     - restart EVM from LOCKED at block 12 (the jump of 310 ppm), LOCKED
       again at block 124, the first timing slip and a restart SLIP from
       LOCKED at block 170 to 174, two more timing slips at blocks 212 and
       251, SLIP interrupt and ``irq``; after the return the integrator
       unwinds from past the rail (word +360 to +206 ppm) while the
       sequencer waits in CPR until its timeout (cause TIMEOUT), then
       LOCKED 5.93 superframes after the return, 0 bit errors
     - ``test_top_directed[TimingBeyondRange]``

Frame search
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - Coarse search ratio against the frame threshold (0.75) on the
       equalizer output of the six ``test_top_acquire`` cases,
       ``Blind16qam``, ``SwappedPolarization`` and ``FrequencySignChange``
     - 0.53 at most on any data window (0.52 in ``Acquire16qam1602``), 1.00
       on every training after the equalizer converges, 0.95 on the first
       training after the turn from +0.24 to -0.24 Rs
     - probe records (``ZM_PROBE_DUMP``) replayed with
       ``python3 -m zmdv.sync_margins``
   * - Coarse search ratio in the sync model, QPSK at 20, 10 and 8 dB and
       16QAM at 20 dB, offsets up to +/-0.24 Rs
     - training 1.00, 0.89, 0.84 and 1.00; data windows 0.51, 0.50, 0.50 and
       0.48; a saturated constant input 0.14 (X seed) and 0.19 (Y seed)
     - ``test_model_sync::test_threshold_margins``

Frequency and phase recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - Carrier offset of -0.24 Rs, the edge of the coarse estimator's range
     - locked, every boundary bit-exact
     - ``test_top_directed[FrequencyEdgeDown]``
   * - Carrier offset of +0.24 Rs with fixed taps (seed 5301), reset
       ``TR_CTRL`` with RC 6
     - lock after 2.79 superframes, no restart, foe and cpr equal to their
       models, cpr pilots at 10.7 to 15.3 % RMS error per 64 pilots after
       lock, 0 bit errors
     - ``test_top_directed[FrequencyEdgeUp]``
   * - Carrier offset of +0.24 Rs acquired blind (seed 5301)
     - lock after 3.05 superframes, no restart, cpr pilots after lock at a
       gain of 0.976 to 1.012 and 8.8 to 11.8 % RMS error per 64 pilots,
       output SNR 19.67 / 19.68 dB at 20 dB (pilot gain and error measured
       at the former ``MU_TRK`` of 8), 0 bit errors, foe and cpr equal to
       their models
     - ``test_top_directed[FrequencyEdgeUpBlind]``
   * - Blind lock at +0.24 Rs, then the offset turns to -0.24 Rs between
       superframes (seed 5303)
     - one restart with cause SLIP from LOCKED, relock 1.65 superframes
       later, 0 bit errors after it, output SNR 19.46 / 19.39 dB
     - ``test_top_directed[FrequencySignChangeBlind]``
   * - Carrier offset of +0.24 Rs with one fixed tap set for both signs,
       then the offset turns to -0.24 Rs between superframes (seed 5303)
     - lock after 2.79 superframes, one restart with cause SLIP from LOCKED
       (0x00010083), LOCKED again 2.03 superframes after it, 0 bit errors
       after it, cpr pilots at 12.8 to 16.7 % RMS error per 64 pilots after
       the relock, mimo, sync, foe, cpr and demap equal to their models
     - ``test_top_directed[FrequencySignChange]``
   * - Blind lock at +0.05 Rs, then a phase-continuous ramp to -0.05 Rs over
       four superframes while locked (0.025 Rs a superframe, seed 5304)
     - no restart and no state change, 0 uncorrectable and 0 corrected cpr
       slips, 0 timing slips, ``FOE_FREQ`` following the ramp from +0.0500
       to -0.0500 Rs, ``fo_lock`` low during the ramp (the aid runs) and
       high again at -0.05 Rs, cpr pilots at 9.0 to 12.0 % RMS error per 64
       pilots, 0 bit errors in the five superframes of the ramp and after
       it, output SNR 19.68 / 19.73 dB, decision directed at the end, foe
       and cpr equal to their models over 21,084 clocks (89 s of CPU)
     - ``test_top_directed[FrequencyRampThroughZero]``
   * - The same case with faster ramps, run outside the test suite without
       the replay
     - 0.1 and 0.2 Rs a superframe followed with no restart, no slip and 0
       bit errors; 0.4 Rs a superframe restarts once with cause SLIP from
       LOCKED (an uncorrectable slip, ``CAUSE`` 0x00010083) and relocks
     - ``FrequencyRampThroughZero`` with the ramp over one, one half and
       one quarter superframe
   * - zm_foe with random symbols in 7 of 8 lanes of three trainings while
       locked (P=8)
     - no training update, word held within 1e-4 Rs, lock kept, equal to the
       model (the same case on the previous design moves the word to +0.113,
       -0.012 and -0.419 Rs)
     - ``test_foe_unit[corrupted_trainings_leave_the_word]``
   * - zm_foe fine loop with the pilot-difference frequency aid, no
       trainings
     - lock at beat 346 of 2,048 (P=8), 218 of 1,024 (P=16), 117 of 256
       (P=64)
     - ``test_foe_unit[aid_pulls_in_without_trainings]``, ``test_foe_aid``
   * - cpr with 26 forced phase steps, including symbol 16,330 and symbol 30
       of the training after the next
     - 0 uncorrected symbols
     - ``test_cpr_main[slips_corrected]``
   * - cpr through test-phase counts 32, 16, 32, 16, 32 and both formats
     - 0 symbol errors
     - ``test_cpr_main[commit_count_and_format]``
   * - cpr unit against its model through 12 quarter-turn steps of 50
       degrees at 18 dB, QPSK (gradual turn across the window)
     - 512 beats equal to the model, 24 slips corrected
     - ``test_cpr_main[slips_model]``
   * - cpr lock rule, 12 quarter-turn flips of the carrier in every other
       block before the training at 22 dB
     - unit and model lock on the same clock, 34 blocks after the training
       (two references after it without the slip score), 0 symbol errors
       after the lock
     - ``test_cpr_main[lock_after_steady_references]``
   * - cpr locked through a training of random QPSK corners on every
       training symbol of both polarizations, 24 dB, QPSK
     - lock kept, no slip and no uncorrectable error counted, 0 symbol
       errors from the lock on (about 17,390 symbols per polarization,
       before, in and after the training), every beat equal to the model
       (2,304 at P=8, 4,608 at P=4, 1,152 at P=16)
     - ``test_cpr_main[corrupted_training_model]``,
       ``test_cpr_range[corrupted_training_model-small]`` and
       ``[corrupted_training_model-mid]``
   * - cpr locked through three trainings of random QPSK corners in a row,
       24 dB, QPSK
     - lock kept, no slip and no uncorrectable error counted, 0 symbol
       errors in the 50,128 to 50,164 symbols per polarization from the
       lock on, the data after the last pilot before each training
       included. The RTL with the one-block hold failed it at P=4, 8 and 16
       with wrong symbols next to the first corrupted training
     - ``test_cpr_main[corrupted_trainings_keep_data]``,
       ``test_cpr_range[corrupted_trainings_keep_data-small]`` and
       ``[corrupted_trainings_keep_data-mid]``
   * - cpr slip correction at the top level, 50 degree steps at symbol
       16,330 and next to the pilots of blocks 2, 4, 100 and 254 (seed 5501)
     - 10 corrected slips for 5 steps, no restart, no wrong symbol more than
       6 symbols from a step
     - ``test_top_directed[QuarterTurnSlips]``

Phase-search lock rule
~~~~~~~~~~~~~~~~~~~~~~

zm_cpr used to lock after ``CPR_CTRL.LOCK_REFS`` (2) agreeing references
in a row. On the 16 dB slip channel, seed 8304, it locked that way on an X
output whose reference error changed on 55 of the 240 references of its
CPR stay (Y changed on 3). The sequencer entered LOCKED at 3.99
superframes, and a half-turn error nine pilots later restarted it from
LOCKED with cause SLIP. Candidate rules were replayed, outside the test
suite, through the cpr model on the recorded cpr inputs of the four slip
seeds (to the lock of the former rule) and of acquisition seeds 8200 and
8201. The table gives
the delay of each lock in clocks (one beat a clock at P = 8), and whether
the false lock of seed 8304 is still taken.

================================= ================ ============================= ===============
Rule                              Seed 8304 false  Delay of the six good locks   Good lock not
                                  lock                                           taken
================================= ================ ============================= ===============
2 agreements in a row (former)    taken            0                             none
4 in a row                        taken (+24)      16                            none
8 in a row                        rejected         48 to 56                      none
12 in a row                       rejected         80 to 168                     8302
16 in a row                       rejected         112 to 200                    8302, 8304
slip score, step 8, limit 24      rejected         0                             none
slip score, step 16, limit 16     rejected         0 to 440                      8302
================================= ================ ============================= ===============

A count in a row does not separate the two cases well, because the X
error of seed 8304 held one value for up to 11 references between its
changes. The slip score (``CPR_CTRL.LOCK_SCORE``) was chosen. It sits at
its ceiling of 63 on the X output of seed 8304 and at 0 to 9 when the six
good locks were taken. At the reset window the slip score keeps the same
seed in CPR (see the phase-search lock count in the known issues). The
slip runs use the 16 dB window with the score check off (see the
cycle-slip runs below).

Cycle-slip runs
~~~~~~~~~~~~~~~

Each run of ``test_top_cycle_slips`` writes ``MON_LOL`` 0x0006_4003
(``EVM_MAX`` 25 %) and ``CPR_CTRL`` 0x3F00_020F (``HALF`` 15,
``LOCK_SCORE`` 63), the settings that the interface specification gives
for a 16 dB link, and acquires blind on the accuracy channel at 16 dB.
Its 10^6 symbols count from the first LOCKED, taken from the sequencer
state net. The run fails on any state change or ``cp_uncorrectable``
pulse after that clock, on a decoder framing error, on fewer than 62
whole output superframes after it, and on a data block whose symbol
error ratio reaches 0.25 (a rotated constellation gives 0.25 or more).

====== ============= ================================ =========== ============ ========
Seed   First LOCKED  After it                         cpr slips   Worst block  CPU
                                                      corrected
====== ============= ================================ =========== ============ ========
8301   3.00          no restart, no half turn          0           0.111        53 s
8302   4.03          no restart, no half turn          0           0.111        59 s
8303   4.03          no restart, no half turn          0           0.111        62 s
8304   4.00          no restart, no half turn          1           0.111        55 s
====== ============= ================================ =========== ============ ========

First LOCKED is in superframes from the start of acquisition, and CPU is
the time of the simulator process in ``make targets``, on the RTL with the
128-symbol cpr hold, the decided training lanes of zm_adapt and the
pilots-only noise estimate of zm_demap.

The slip score check is off in these runs. At the reset ``LOCK_SCORE`` of
24, seed 8304 stayed in CPR for the 8 superframes of its run. Until
zm_cpr locks, the equalizer adapts blind, and on this seed X reached the
cpr input 1.6 to 2.5 dB below Y (12.0 to 13.0 dB against 14.0 to 14.8 dB,
estimated blind from the probed cpr input). In its first three
superframes of CPR the X reference error changed on 165 of 733
references and the Y error on 1 of 798. The X
score stood at 29 to 35 at the quadrant report, at 24 to 43 for a
quarter superframe after it and at 39 to 63 from then on. Whether it was
low enough at the first quadrant report turned on small changes. With
the start of acquisition delayed by 0 to 16 clocks, the seed stayed in
CPR at 2 of the 17 delays on the present RTL and at 4 of the 17 on the
RTL before the filtered Gram-Schmidt estimates of zm_ingress. In a run
that locked, X rose to 14.6 to 15.0 dB, level with Y, once DD had taken
over. With the check off,
the full run passed at 6 delays of seed 8304 (first LOCKED at 3.99 to
4.16 superframes, up to two corrected slips) and at 3 delays of each
other seed. At the reset ``HALF`` of 8 the check is still needed. Without
it, seed 8304 locked there at 4.05 superframes, and uncorrectable
half-turn errors in DD restarted it with cause SLIP at 4.97. These runs
were made outside ``make targets``.

The same channel was also run at the reset ``HALF`` of 8, outside ``make
targets``. With the former lock rule, seed 8301 held LOCKED from 3.94
superframes to a restart with cause SLIP at 34.07, locked falsely at
35.96 and restarted again after 67 beats, seed 8303 passed the former
test (LOCKED at 3.98, worst block 0.175), and seed 8304 locked falsely at
3.99 and restarted nine pilots later (the phase-search lock rule above).
With the slip score, seed 8301 followed the same path to the restart at
34.07, which a half turn at a reference 30.1 superframes after the first
LOCKED (about 4.9 x 10^5 symbols) caused (``MON_STATUS.LOL_SLIP``, no
timing slip), and then locked once at 37.94. Seed 8303 held LOCKED to the
end of its run with no half turn and 15 corrected quarter-turn slips,
but its output was not checked, because a second run overwrote its
recorder files.

Restarts and recovery
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - All-zero and saturated ADC input while locked
     - first restart LOS from LOCKED, 11 clocks after the first dead beat,
       with its interrupt; relock 3.30 superframes after the input returns,
       ``llr_sof`` on symbol 0, 0 bit errors
     - ``test_top_directed[LosAllZero]``, ``[SaturatedInput]``
   * - ``adc_valid`` held low while locked
     - first restart WATCHDOG, 4,099 clocks after the last beat; relock 2.79
       superframes after the beats return
     - ``test_top_directed[LosValidLow]``
   * - All-zero input while locked, its beats 1 to 12 clocks apart
       (seed 6301)
     - first dead beats 13, 6 and 3 clocks apart, ``LOS_DEAD`` 5 clocks
       after the fourth, WAIT 2 clocks later, the only restart LOS from
       LOCKED, no LOL cause or uncorrectable slip before it, relock 2.43
       superframes after the input returns, mon equal to its model (53 s of
       CPU)
     - ``test_top_causes[LosDeadInputBetweenGaps]``
   * - Input falls to 3.8 LSB rms per component (a power of 29 LSB^2
       against ``PWR_MIN`` 32) just after an ingress statistics strobe
       (seed 6302)
     - restart SLIP from LOCKED (an uncorrectable slip) 686 clocks after
       the fall, then ``mo_los`` in the clock after the next strobe (power
       29 LSB^2) and LOS from FRAME two clocks later, no ``LOS_DEAD``, WAIT
       until the strobe that sees the level back, relock 2.92 superframes
       after it returns, mon equal to its model (55 s of CPU)
     - ``test_top_causes[LosWeakInput]``
   * - Corrupted training, then a half-turn pulse over the pilot of block
       101 of the same superframe (seed 6303)
     - uncorrectable slip held with ``LOL_HOLD`` and one miss counted,
       ``LOL_SLIP`` 2 clocks after the next training check passes and 1,260
       clocks after the slip, one restart SLIP from LOCKED, relock 2.03
       superframes later, mon equal to its model (45 s of CPU)
     - ``test_top_causes[SlipWhileMissCounted]``
   * - The 64 training symbols of X and Y of one superframe replaced by
       random corners, QPSK at 30 dB with fixed taps, a superframe after
       LOCKED (seeds 6304, 6311 and 6312 at P=8 and P=4), every data symbol
       of the whole output superframes checked against the sent bits
     - in every run one miss (``SYNC_MISSES`` 1) cleared by the next
       training check, no restart, CAUSE and restart interrupts 0,
       ``CPR_STATUS`` unchanged, no ``cp_uncorrectable``, no wrong data
       symbol, cpr and mon equal to their models. With the one-block cpr
       hold, data symbols 16,321 to 16,383 of the superframe before the
       corrupted training were wrong (X/Y) on 6311 (63/61) and 6312 (63/0)
       at P=8 and on 6304 (63/0) and 6312 (63/63) at P=4
     - ``test_top_causes[CorruptedTraining]``, ``[CorruptedTraining6311]``,
       ``[CorruptedTraining6312]``, ``test_top_causes_small[...]`` with the
       same three
   * - Three such trainings in a row at the reset ``MON_LOL`` (seed 6305),
       the first a superframe after LOCKED
     - restart FRAME from LOCKED 5 clocks after the third miss with
       ``FRAME_LOSS`` and ``LOCKED`` only (CAUSE 0x0001_0084, ``IRQ_STATUS``
       0x21) and a relock, no wrong data symbol, cpr and mon equal to their
       models. With the one-block cpr hold, data symbols 16,321 to 16,383
       were wrong before the first corrupted training (X/Y 63/63) and
       before the third (0/63)
     - ``test_top_causes[CorruptedTrainingThrice]``
   * - 16QAM at 20 dB on the metro channel, acquired blind at the reset
       settings and LOCKED in DD (seeds 6321 and 6322, lock after 2.03
       superframes on both), then a superframe later one training replaced
       by random corners, or every training intact, or a 50 degree carrier
       step at symbol 16,330 before a training; bit errors of the data
       against the white-noise count at the blind float receiver's SNR
       (19.15 / 18.98 and 19.03 / 18.99 dB) less 0.4 dB, 15 and 16 per
       superframe and 5 in the first 32 blocks after the training
     - intact: no restart or miss, 1 to 4 bit errors per superframe and
       none to 1 in the first 32 blocks, cpr, mon and adapt equal to their
       models. Corrupted: one miss, no restart and no uncorrectable slip,
       2 / 1 and 1 / 2 wrong data symbols (X/Y) in the superframe of the
       corrupted training, the same as the intact control within one
       symbol, none to 1 in its first 32 blocks, and cpr, mon and adapt
       equal to their models. Slip: one corrected slip on 6321 and two on
       6322, no restart, and 0 / 3 and 0 / 5 wrong data symbols after the
       training. About 75 to 90 s of CPU for a corrupted training and
       60 s for a slip. With zm_adapt deciding the training but zm_demap
       still taking training beats into its noise estimate, the corrupted
       training on 6321 left 2,792 / 2,670 data symbols wrong in blocks 60
       to 123, one estimation block of 64 pilots with the inner-level LLRs
       rounded to zero
     - ``test_top_causes_blind[CorruptedTraining16qamSeed6321]``,
       ``[IntactTraining16qamSeed6321]``,
       ``[SlipBeforeTraining16qamSeed6321]`` and the same on 6322
   * - ``MON_LOL.EVM_SHIFT`` lowered from 6 to 1 with 32 pilots in the open
       block, QPSK at 30 dB (seed 6305), then ``EVM_SHIFT`` 0 with
       ``EVM_MAX`` 1 after 40 pilots of a block of 64
     - no restart in 10 superframes, then a restart EVM from LOCKED 7 clocks
       after the second write, mon equal to its model
     - ``test_top_causes[EvmShiftLowered]``
   * - ``MON_LOL.EVM_MAX`` 1 while LOCKED, QPSK at 30 dB (seed 6306)
     - one restart EVM from LOCKED with the ``LOL`` interrupt alone, FRAME,
       FOE and CPR, DD 2,486 clocks after the restart and held there for
       three superframes with no LOCKED state, interrupt or LLR beat, LOCKED
       20 clocks after ``EVM_MAX`` is raised to 0x30
     - ``test_top_causes[EvmBeforeLock]``
   * - ``COMMIT`` written with ``pstrb`` 0 after a cancelled commit, while a
       commit is armed and while its token is in flight, QPSK at 20 dB (seed
       6304)
     - ``COMMIT_STATUS``, ``COMMIT``, ``IRQ_STATUS`` and ``cm_bank_lock``
       unchanged after the cancel, and no commit applied in 3.2
       superframes; PSLVERR and no REFUSED or ``COMMIT_REFUSE`` while armed
       and in flight; the armed commit done on superframe 11
     - ``test_top_causes[CommitStrobeZero]``
   * - zm_ctl alone, locked: ``CTRL``, ``MON_CAP_CMD``, ``IRQ_STATUS``,
       ``COMMIT``, ``COMMIT_CANCEL`` and every read-write and read-only
       register written with ``pstrb`` 0, from the random initial values of
       simulator seeds 1 to 8, bound checkers on (P=8)
     - on seeds 1, 3, 4, 5, 7 and 8 nothing changes, no capture command or
       ``seq_clear`` appears, ``irq`` stays high with the refusal flag set,
       and PSLVERR comes only from read-only registers and ``COMMIT`` while
       armed (under 1 s of CPU each). On seeds 2 and 6
       ``a_no_strobe_no_request`` fails in the first access clock of the
       first ``CTRL`` write, because its bind names ``cfg_mon_cap_cmd``,
       which ``zm_ctl_regs`` no longer has, and the implicit net starts
       non-zero. Both are expected failures
     - ``test_ctl_strobe_zero[1]`` to ``[8]``
   * - Four corrupted trainings, reset settings (seed 6101)
     - restart FRAME from LOCKED, relock 3.01 superframes after it,
       ``llr_sof`` on symbol 0, 0 bit errors in the 1,999 beats before the
       first ``llr_sof`` and after it, foe, cpr and demap equal to their
       models over 32,178 clocks
     - ``test_top_recovery[FrameLossRecovered]``
   * - Pilot amplitude burst for one superframe
     - restart EVM from LOCKED, relock 2.00 superframes after it, 0 bit
       errors, demap equal to its model over 25,842 clocks
     - ``test_top_recovery[PilotEvmRecovered]``
   * - Restart events meeting in one clock in LOCKED
     - all 21 pairs of LOS, watchdog, singularity, frame loss and the three
       loss-of-lock causes restart as the recovery table orders them
     - ``test_ctl_seq[main]``, ``[default]``
   * - zm_demap noise estimate at a restart (P=8, K=5, S above 1e6 from
       garbled pilots in LOCKED)
     - S and R read 16,384 in the first clock of FRAME, CMA or WAIT, a block
       ending after the restart is dropped, and the LLRs after the relock
       use the initial scale (the previous rule keeps S and R through FRAME
       and CMA)
     - ``test_model_demap::test_restart_drops_the_estimate``,
       ``test_block_ending_after_a_restart_is_dropped``
   * - zm_demap noise estimate across a training of random corners (P=8,
       K=5, 16QAM, a block of 32 pilots with the training after its 20th)
     - S equals the mean lane-0 error power of the 32 pilots and does not
       change when the training lies on its references, and one pilot
       turned half a turn raises S of both polarizations by the amount
       computed from its error power (the previous rule gives 962,679 /
       1,005,723 in place of 4,200 / 2,459)
     - ``test_model_demap::test_training_leaves_the_noise_estimate``
   * - zm_demap against its model through random restarts from LOCKED to
       FRAME, CMA or WAIT (8,000 clocks, each restart after 64 to 70
       pilots, S above 1e6 from random symbols)
     - equal at P=8 (11 restarts, 5,116 LLR beats, 14 changes of S a
       polarization) and at P=4 (5 restarts, 5,914 LLR beats). The previous
       RTL gives an LLR of 0 where the model gives 31 after its second
       relock, and the model that still counts training beats differs from
       the present RTL at LLR beat 472 of P=8
     - ``test_model_rtl.py::test_unit_against_model[demap-main]``,
       ``[demap-small]``
   * - LLRs after a relock, QPSK at 22 dB (``FrameLossRecovered``,
       ``PilotEvmRecovered``)
     - ``DEMAP_SIGMA`` 9,024 / 6,841 and 9,344 / 10,131 before the restart
       and 16,384 from the second clock of FRAME; in the 1,999 resumed beats
       every sign LLR is +/-31 and none is 0
     - probe records of ``test_top_recovery`` (``ZM_PROBE_DUMP``)
   * - Restart cases at P=8 with demap replayed
     - ``FrameLossRecovered``, ``PilotEvmRecovered``, ``LosAllZero``,
       ``LosValidLow``, ``SaturatedInput`` and
       ``InterpolatorSlipOnBlockBoundary`` pass, zm_demap equal to its model
       in each (25,842 to 37,766 clocks)
     - ``test_top_recovery``, ``test_top_directed[LosAllZero]``,
       ``[LosValidLow]``, ``[SaturatedInput]``,
       ``[InterpolatorSlipOnBlockBoundary]``

Monitoring
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - zm_mon against its model with zero, low and saturated stretches and
       random training checks
     - every ``MON_STATUS`` bit equal on every clock, at P = 8 and 64
     - ``test_mon_against_model[8]``, ``[64]``
   * - Pilot SNR and EVM at 16 dB, QPSK (seed 9201)
     - 16.09 / 15.67 dB and 15.7 / 16.5 %, float receiver 16.06 / 15.13 dB
     - ``test_top_mon[PilotSnrEvm]``
   * - Frequency readout on the accuracy channel (18 dB, 2e-5, 0.08 Rs,
       seed 8101), one read of ``FOE_FREQ`` and ``MON_FREQ`` every 64 clocks
       over two superframes in LOCKED
     - 64 reads, worst 6.5e-5 Rs and mean 1.6e-5 Rs from the offset, against
       the 2.4e-4 Rs of the zm_mon specification
     - ``test_top_accuracy``
   * - Raw and symbol capture, host, LOS, LOL, slip and commit triggers
     - records equal to the driven ADC beats and to the cpr output, across
       random gaps; a half-turn phase step triggers a symbol record with
       cause SLIP that holds the step
     - ``test_top_mon``
   * - Training BER estimate, QPSK at 8 dB after acquiring at 10 dB
       (``MON_LOL.EVM_MAX`` at 50 %)
     - 12 errors in 2,048 training bits (5.86e-3) against a counted data BER
       of 9.1e-3, inside the 99.9 % interval
     - ``test_top_mon[TrainingBer]``
   * - zm_mon EVM block with 40 pilots turned by 90 degrees (X) and 180
       degrees (Y) in CPR, then 128 correct pilots in DD and LOCKED, one
       pilot per clock
     - no EVM cause and no ``mo_lol``; five turned pilots inside the first
       DD block set ``LOL_EVM`` N + 1 clocks after the block's last pilot (7
       / 8 / 8 at P = 4 / 8 / 16)
     - ``test_mon_unit`` (``pilots_before_dd``),
       ``test_model_mon::test_pilots_before_dd_not_in_evm``

Reconfiguration, traffic and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - Token on the same beat at every unit, three commits with gaps
     - passes with the bound checker ``zm_token_chk``
     - ``test_top_token``
   * - Directed reconfiguration cases (training, unlocked, rebase, in-flight
       rebase, too close, second commit, cancel, CD bank refusal, phase
       count under 16QAM, format change on its programmed beat)
     - all 10 pass
     - ``test_top_reconfig``
   * - Gaps in ``adc_valid`` in the training, a pilot block and across a
       commit; a format change under traffic; reset in mid-traffic with an
       APB access in the first clock after it
     - pass
     - ``test_top_traffic``
   * - Two-clock resets of each unit from two random initial states, at
       power-on and in mid-traffic with a control access in the first clock
       after
     - every output equal across the two states on every clock after reset
       and every unit equal to its model from the first clock after reset,
       for all eleven units
     - ``test_reset_units``
   * - Two-clock reset of zm_top in mid-traffic from a random state, APB
       read in the first clock after it
     - ``pready`` held through the synchronizer, ID read without PSLVERR,
       ``irq``, ``llr_valid`` and ``llr_sof`` low and known, every
       ``synth_valid`` strobe equal to the model, relock 2.16 superframes
       after the host restarts acquisition, 0 bit errors, every unit
       bit-exact
     - ``test_top_reset``

Testbench
~~~~~~~~~

A hook in the cocotb start-up (``dv/zmdv/sim.py``) drives ``clk`` and
``rst_n`` low before Verilator's first evaluation, because Verilator gives
each copy of a port its own random start value and a random ``clk`` could
otherwise make a rising edge at time zero. Every bench then holds
``rst_n`` low through its first clock edges, so no bound checker samples
the design before its first reset, while the registers of the design
still start from random values.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - Simulation speed of the whole P=8 bench, whose ADC lanes come from a
       player module loaded once per synthesizer delay
     - 3,177 to 3,228 beats per process second in three runs (3,202 to 3,353
       without the boundary probes, 4,149 to 4,350 for the simulator alone),
       against 2,691 to 2,766 for the bench that wrote the lanes from Python
       on every clock, run alternately on the same machine
     - ``make speed``
   * - Boundary recorder against VPI reads in one run
     - 11,535 records of 160 nets, 1,112 LLR beats and 11,410 cpr beats
       equal
     - ``test_top_recorder``

Formal proofs
-------------

SymbiYosys proves the commit path and the sequencer at small sizes on the
real RTL, the token order through each unit of the chain on the unit RTL,
and the token order through the whole chain on a model built around the
real commit stage. Each proof has a wrapper module in ``dv/formal/`` that
instantiates the unit, drives its inputs freely and holds the properties
as immediate assertions under ``FORMAL``. You run every proof with
``make formal``, which writes one log per proof to ``build/formal/`` and
fails if any task ends in anything but PASS, so a property that is
undecided counts as failed.

============================= ==================== ========================== ============== =========
Proof                         Unit                 Sizes                      Engine         Result
============================= ==================== ========================== ============== =========
``zm_commit_stage`` lat0      ``zm_commit_stage``  WIDTH 1, LAT 0, reset 1    abc pdr        proved
``zm_commit_stage`` lat3      ``zm_commit_stage``  WIDTH 3, LAT 3, reset 5    abc pdr        proved
``zm_ctl_commit`` prove_p4    ``zm_ctl_commit``    P 4, SF_W 4, FLIGHT_W 3    abc pdr        proved
``zm_ctl_commit`` prove_p64   ``zm_ctl_commit``    P 64, SF_W 4, FLIGHT_W 3   abc pdr        proved
``zm_ctl_commit`` cover_p4    ``zm_ctl_commit``    P 4, depth 16              smtbmc yices   all reached
``zm_ctl_seq`` prove          ``zm_ctl_seq``       P 4, TO_W 2                smtbmc yices   proved
``zm_ctl_seq`` prove_vary     ``zm_ctl_seq``       P 4, TO_W 2                smtbmc yices   proved
``zm_ctl_seq`` cover          ``zm_ctl_seq``       as above, depth 104        smtbmc yices   all reached
``zm_ingress_token``          ``zm_ingress``       P 4                        abc pdr        proved
``zm_cdeq_token``             ``zm_cdeq``          P 4                        abc pdr        proved
``zm_tr_token``               ``zm_tr``            P 4                        abc pdr        proved
``zm_mimo_token``             ``zm_mimo``          P 4, NTAPS 25              abc pdr        proved
``zm_sync_token``             ``zm_sync``          P 4                        abc pdr        proved
``zm_foe_token``              ``zm_foe``           P 4                        abc pdr        proved
``zm_cpr_token`` pre, hold    ``zm_cpr``           P 4, NPHASES 16            abc pdr        proved
``zm_demap_token``            ``zm_demap``         P 4                        abc pdr        proved
``zm_token_chain`` small      chain model          P 4, NTAPS 25, NPHASES 16  smtbmc yices   proved
``zm_token_chain`` main       chain model          P 8, NTAPS 15, NPHASES 32  smtbmc yices   proved
``zm_token_chain`` mid        chain model          P 16, NTAPS 7, NPHASES 64  smtbmc yices   proved
``zm_token_chain`` default    chain model          P 64, NTAPS 15, NPHASES 32 smtbmc yices   proved
============================= ==================== ========================== ============== =========

Every proof is unbounded. The sequencer proofs are k-inductions of depth 6,
the chain model proofs k-inductions of depth 4, and the others are PDR.
The cover tasks are bounded searches that show the properties are not
vacuous: each cover statement must be reached within the stated depth.
The whole target runs one proof file at a time. On the shared 8-core
machine at a load average of about 22 it took 919 s of wall time and
225 s of CPU, of which the sequencer cover task took 527 s and the unit
token proofs about 150 s.

Every wrapper starts in reset and lets ``rst_n`` fall again at any clock,
so the properties also hold across a reset in mid-traffic.

Commit stage
~~~~~~~~~~~~

The wrapper keeps, for each stage s, whether the beat s clocks ago carried
the token and which pending word it carried. It asserts that stage s takes
exactly that word on the clock it reaches the stage and otherwise holds
its last value, starting from ``RESET_VALUE``. This proves the following:

* a stage changes only s clocks after a token beat, with all bits at once;
* the value loaded is the pending word of that beat;
* each stage follows stage 0 exactly s clocks later;
* no stage shows a word that was neither pending on a token beat nor the
  reset value.

Commit engine
~~~~~~~~~~~~~

The wrapper models the chain between the ADC input and the sync output as
a FIFO of three beats that carries the token bit. You can pop a beat at
any clock (``sy_valid``) and push one at any clock (``adc_valid``) within
its depth. Beats that leave sync are numbered by a counter that steps by
one per beat or jumps to any position (a rebase). In a clock with no push
or pop, the token can move to the next beat in the FIFO, as zm_mimo moves
it after a new alignment. Once the token has left sync, a free input
returns it as ``dm_tok``. Commit and cancel requests,
``mi_valid``, ``mi_moved`` and ``cm_locked`` are free, with the commit and
cancel requests never in the same clock. A second copy of the engine sees
the same inputs except a commit request made while it is busy.

================================ ========================================================================
Property                         Assertion
================================ ========================================================================
one token in flight              the chain never holds more than one token, and holds one exactly while
                                 the engine is in flight
injection                        the token only while armed, with ``adc_valid``, and with no token in the
                                 chain
one outcome per commit           every accepted commit ends in done or cancelled and never both, no
                                 acceptance while busy, and the DONE and CANCELLED flags differ
                                 afterwards
bank lock                        ``cm_busy`` (``cm_bank_lock`` in zm_ctl) is high exactly from the clock
                                 after acceptance to the clock of done or cancel
refusal                          a commit request while busy is refused, and every other output of the
                                 engine equals that of the copy that never saw the request
ordering                         a token with no rebase and no move between its injection and its exit
                                 from sync leaves sync on beat 0 of the target superframe
================================ ========================================================================

The covers reach a deferred commit that is done on its boundary, a commit
done after a rebase with the token in flight, a moved token leaving sync,
a cancel, a refusal in flight and a deferral after a rebase.

Sequencer
~~~~~~~~~

Every status input, ``sq_enable`` and ``sq_restart`` is free in every
clock. The timeouts are free but nonzero. They are fixed after reset in
``prove`` and may change on any clock in ``prove_vary``. Since the
status inputs are free, this includes every pattern that zm_mon can
produce while ``adc_valid`` stays low. The wrapper counts the clocks since
the current state was entered, where a restart into the same state (WAIT
after a WAIT timeout, CMA after a singularity) counts as an entry.

================================ ========================================================================
Property                         Assertion
================================ ========================================================================
progress bound                   a state from WAIT to DD lasts at most 256 x TO clocks, TO being its own
                                 ``SEQ_TO_*`` value, or at most 768 clocks (256 x the largest TO of
                                 the proof) when the timeouts change while it runs
watchdog                         with ``mo_watchdog`` high in a state after WAIT, the sequencer is in WAIT
                                 or IDLE two clocks later
IDLE                             IDLE is left in the clock after ``sq_enable`` is seen high
restart cause                    every entry that is not a normal step records a cause in the same clock,
                                 a normal step never does, and the cause matches the target state (WAIT
                                 for LOS, WATCHDOG, TIMEOUT and HOST, CMA for SINGULAR, FRAME for SLIP,
                                 FRAME and EVM) and names the state that was left
================================ ========================================================================

LOCKED has no timeout, so its progress bound is the no-beat watchdog of
zm_mon plus the two clocks above. To keep the induction short, the wrapper
also asserts that its clock count equals the prescaler and unit counter of
the sequencer, and that the registered timeout and watchdog match its own
copies. These helper assertions are proved with the others.

Token order
~~~~~~~~~~~

The token order is proved in two layers. A proof of each unit on its own
RTL shows that the token leaves the unit on the beat it entered with, at
the unit latency, and with its lane or moved bit. The chain proof then
takes every unit as a delay line with that latency and shows that the
commit stages of all units switch on the token beat.

Unit proofs
"""""""""""

Each unit between the injection at the ingress input and the ``dm_tok``
report of zm_demap has its own proof at the small build (P = 4, NTAPS 25,
NPHASES 16). The wrapper drives every input port of the unit freely and
keeps a reference of the input beats (``zm_token_ref`` in
``rtl/common``): for a unit with no held beats, a
delay line of the unit latency, and for a unit that holds beats back, the
last ``HELD`` valid beats, of which every new valid beat releases the
oldest into the delay line. The wrapper asserts that

* the unit output is valid exactly on the clocks on which the reference
  releases a beat, which fixes the latency and the held beats;
* the token bit of every valid output beat equals that of the released
  input beat, so the token leaves on its own beat and on no other;
* the token beat keeps its lane (sideband bits 7:2, from ingress to tr)
  or its moved bit (tag bit 6, from sync to cpr).

=========== =========================== ============= ================ ==================================== =========
Unit        Latency (register stages)   Held beats    Fields           Cut to free values                   Wall time
=========== =========================== ============= ================ ==================================== =========
ingress     7                           0             token, lane      none                                 8 s
cdeq        8L + 5 (37)                 0             token, lane      none                                 24 s
tr          12                          0             token, lane      slip of each beat                    7 s
mimo        18                          D (3)         token, moved,    rotated samples                      63 s
                                                      shift
sync        1                           0             token, moved     beat, superframe and reference tags  23 s
foe         7                           0             token, moved     none                                 12 s
cpr         17 + Lp + La (20)           HB + H (36)   token, moved     symbols, distances, phase decisions  14 s
cpr, pre    16 + Lp + La (19)           HB (4)        token, moved     as above                             (same)
demap       4 (``dm_tok``)              0             token            none                                 1 s
=========== =========================== ============= ================ ==================================== =========

The latency of a unit with held beats counts from the clock of the beat
that releases it. The figures in parentheses are those of the small build.
The wall times were measured by ``make formal`` on the shared 8-core
machine at a load average of about 22. The two cpr tasks run side by side,
and their time was measured by a separate run of their proof file after
the split (the earlier single proof of cpr took 160 s in ``make formal``). A cut point (Yosys ``cutpoint``) replaces a net by a
value that is free in every clock, so a proof with a cut holds for every
value of that net. Logic that the token path does not read is left out
this way, or by the cone of the assertions, to keep the proofs small.

The token path reads data in three units, and the proofs handle each as
follows.

* tr ORs its slip flag into bit 1 of the sideband. The proof cuts the slip
  of each beat, so the token and its lane are kept for every pattern of
  slips, a slip on the token beat included.
* mimo places the token by the alignment shift of the output beat (s = L,
  s > L and s < L in the mimo specification). The proof takes the shift
  in use from the alignment stage, asserts that ``mi_shift`` reports it on
  the output beat, and leaves ``sy_shift`` and ``sy_shift_req`` free. It
  assumes that a token enters only while no other token is inside the
  unit, which the commit engine proof gives for the chain (one token in
  flight). Helper assertions tie the reference rotation stage, look-ahead
  history and carried token to the unit registers.
* sync copies the token and moved bits into its tag register. A rebase
  only renumbers the beat and superframe fields, which the proof cuts, so
  no rebase can move the token inside sync. That the renumbered beat is
  beat 0 of the target superframe is the ordering property of the commit
  engine proof.

cpr reads no data on the token path. Its proof is split at the window
input and at the hold input, and runs as two tasks (``pre`` and
``hold``). The window input follows the unit input by 7 + Lp clocks. The
pre-hold output (``cp_pre_*``, whose token zm_adapt takes) follows the
window input after HB held beats and 9 + La clocks. The hold input is the
pre-hold output one clock early, and the output follows the hold input
after H held beats and 2 clocks. Helper assertions tie the window and
hold slots to the reference histories. Together these give HB held beats
and 16 + Lp + La clocks to the pre-hold output, and HB + H held beats and
17 + Lp + La clocks to the output. The cpr specification counts its
latency L = 16 + Lp + La + HB + H from the clock a beat is driven to the
clock before it is seen, as its unit test measures it, which is one clock
less than the register stages counted here and in the other units. The
chain model uses the register stages.

The same properties run in simulation as concurrent SVA.
``zm_token_unit_chk`` (``rtl/common``) holds the same ``zm_token_ref``
and the assertions and is bound to ingress, cdeq, tr, sync, foe, cpr (output and
pre-hold output) and demap by a ``zm_<unit>_token_chk.sv`` file in the
unit's ``sva.f``. ``zm_mimo_token_chk`` checks the placement by the shift
on ``mi_shift``. They run in every unit and top-level simulation that
includes the unit's checker list.

Chain model
"""""""""""

The chain proof runs on a model of the chain, built from the real
``zm_commit_stage`` and the unit latencies, once for each shipped build.
``cm_tok`` and ``adc_valid`` are free, with the token only on a valid
beat, so the model sees any pattern of gaps and any number of commits.

Each unit is a delay line of beats, cleared in reset, with the latency of
its unit proof. mimo and cpr also hold beats back: mimo forms the output
of beat N when beat N + D has arrived, and cpr lets a beat leave only
after ``HB + H`` later beats.

========= ================= =========== ==================================
Unit      Latency (clocks)  Held beats  Commit stage (taken at, LAT)
========= ================= =========== ==================================
ingress   7                 0           none
cdeq      8L + 5            0           input, 4L - 1
tr        12                0           input, 12 + TED_LAT
mimo      18                D           FIR stage (clock 6), 1
adapt     (mimo output)     0           mimo output, 0
sync      1                 0           none
foe       7                 0           input, 16
cpr       17 + Lp + La      HB + H      input, 0
demap     4                 0           input, 0
mon       (cpr output)      0           cpr output, 0
========= ================= =========== ==================================

Here L = log2(4P), TED_LAT = 3 + ceil(log2(2 min(P/2, 16)) / 2), D is the
mimo look-ahead and Lp, La, HB and H are the cpr terms, all as in the
unit specifications. The commit stage depths are the LAT parameters with
which the units instantiate ``zm_commit_stage``.

Every beat, and every idle clock, carries the parity of the commits that
entered before or with it. A commit stage takes its pending word from the
beat that carries the token, which stands for the pending bank that zm_ctl
freezes from acceptance until ``dm_tok``. The proof asserts that

* every unit output carries the token on the valid beat on which the
  parity changes, and on no other clock;
* every stage of every commit stage shows, in every clock, the parity of
  the beat at that stage, so each beat from the token on sees the new
  value and every earlier beat the old one.

Helper assertions relate each delay stage and each held beat to its
neighbour, which makes the proof inductive. A wrong commit depth or a
stage taken at the wrong place fails the induction step, and
``make formal`` then fails.

The unit proofs show that each unit, seen at its ports, is the delay line
with held beats that the model puts in its place, so the model proof
holds for the chain of units. The model has no alignment shift, which is
the case of a token whose lane equals the shift (moved clear). Moved
tokens and rebases are covered by the commit engine proof, which takes
the chain up to sync as a FIFO of beats that can move the token by one
beat, and by the mimo unit proof.

The checker ``zm_token_chk``, bound to zm_top in ``rtl/zm_sva.f``, checks
the whole chain in simulation. It counts the valid beats in and out of
ingress, cdeq, tr, mimo, sync, foe and cpr, notes which input beat
carried the token, and asserts that the token leaves on the output beat
with the same number and on no other. A token that mimo moved after a
rebase (``moved`` set) may land one beat later. For demap it asserts that
``dm_tok`` follows a token beat at the input by exactly 4 clocks.
``test_top_token`` runs three commits with gaps in ``adc_valid`` through
zm_top at P = 8 under this checker and the unit checkers, in Verilator
with ``--assert``, and passes. Each commit is done, so each token left
demap.

Three faults were planted in copies of the RTL outside the repository. A
copy of zm_ingress that delays the token bit by one clock behind its beat
fails ``zm_ingress_token`` at step 8 on the token assertion, and a copy of
zm_mimo_align that also sets moved when the lane equals the shift fails
``zm_mimo_token`` at step 24 on the moved assertion. A third copy, of
zm_cpr_hold, that gives each output beat the tag of the next beat fails
the ``hold`` task of ``zm_cpr_token`` at step 41 on the token assertion.

Limits
~~~~~~

The unit token proofs run at the small build only. The other builds have
the same token paths with other latencies and held beats, which their
simulations check under the bound checkers. The composition of the unit
proofs with the chain model is argued above and is not one proof. The
unit proofs do not cover where each unit connects its commit stage (the
commit stage column), which ``zm_commit_stage_chk`` checks in simulation,
nor the commit stages of zm_adapt and zm_mon, which take the token from
the mimo output and the cpr pre-hold and output beats. The mimo proof
does not check which beat a shift requested by sync is applied to. The
cut logic (tr slips, sync frame fields, mimo samples and cpr data) is not
checked by these proofs.

The commit engine is proved at P = 4 and P = 64 with 4-bit superframe
indices, so positions wrap after 16 superframes. The chain holds at
most three beats, and ``mi_tok`` is a free input that is only high while
the token is in the chain, so the OFFBOUND flag is not checked.

The bound checkers of ``rtl/common/sva.f`` and ``rtl/ctl/sva.f`` run in
every simulation and hold concurrent versions of the commit-stage
properties, the injection, refusal, ordering and one-outcome rules, the
bank lock, the progress bound, the watchdog exit and the restart causes.

No proof covers the cpr rotation pairs, in which test phases ``i`` and
``NPHASES - i`` share their four products. A SymbiYosys proof of one pair
against two ``zm_cmul`` rotations with the table constants had not
finished its base case after 10 minutes, and a Yosys miter of the former
and the present zm_cpr_dist stalled in the same way on the multiplier
arrays. The pairs were instead compared with the former rotation per test
phase by a Verilator simulation of both versions of zm_cpr_dist at P = 8.
It drove every 12-bit I and Q value in every lane in both formats, at 16,
32 and 64 test phases, and no distance differed. Every distance depends
only on one input symbol and the format of its beat, so this covers every
input. The simulation needs the former RTL and is not kept in the
repository.

Mutation testing
----------------

Mutation testing plants one-line faults in a copy of the RTL and checks
that the test of the faulty unit fails. The faults are deliberate test
bugs. They never appear in ``rtl/`` itself and are never selected by a
switch in the product.

The faults are kept in ``dv/mutants/mutants.tsv``, which is committed
before any run. Its first line says that the rows are deliberate test
bugs, and its columns are:

========= ==================================================================
Column    Contents
========= ==================================================================
id        two-digit row number
unit      unit folder under ``rtl/`` (``common`` for the shared modules)
file      RTL file, relative to the repository
line      line number in that file when the row was drawn
class     ``control`` or ``data``
old       the line as drawn, without its indentation
new       the line with the fault
test      pytest node ids that must fail with the fault
========= ==================================================================

Drawing faults
~~~~~~~~~~~~~~

``dv/mutants/draw.py`` reads every ``.v`` file of the units and of
``rtl/common``. It skips comments, declarations, port lists, instance
connections, generate labels and the reset branches of registers, and
keeps a line only if an operator of the list below applies to it. A line
is control if it holds a condition, a comparison or a logical operator, if
it assigns a state, counter, flag, enable or handshake signal, or if it
belongs to zm_ctl. Every other line is data.

The script draws 15 control and 15 data lines with
``shuf --random-source=<(yes zermatt)``, so the same RTL always gives the
same draw. For each line it numbers the operators that apply and takes the
one selected by a hash of the file name and line number.

===================== ==========================================================
Operator              Change
===================== ==========================================================
eq_to_ne, ne_to_eq    ``==`` and ``!=`` exchanged
lt_to_le, le_to_lt    ``<`` and ``<=`` exchanged in an expression
gt_to_ge, ge_to_gt    ``>`` and ``>=`` exchanged
and_to_or, or_to_and  ``&&`` and ``||`` exchanged
bitand_to_or, ...     binary ``&`` and ``|`` exchanged, ``^`` to ``~^``
add_to_sub, ...       binary ``+`` and ``-`` exchanged
arith_to_logic_shift  ``>>>`` to ``>>``
swap_ternary          the two arms of a ``?:`` exchanged
invert_if             an ``if`` condition negated
drop_not              a ``!`` removed
off_by_one            a constant increased by one
drop_term             the last term of a sum removed
stuck_at              ``1'b0`` and ``1'b1`` exchanged
===================== ==========================================================

Bit selects, part-select widths, replication counts and the assignment
operator are never changed. The script refuses to write over an existing
table. With ``--append`` it adds new rows after the existing ones and never
draws a line that is already in the table. A unit built after the first
draw gets its rows from an appended draw restricted to it, for example
``draw.py --append --units mon --control 2 --data 2``. A row is never
replaced by another, and rows are never written by hand. You can try it on a scratch
table with ``--out build/mutants/scratch.tsv``.

Running faults
~~~~~~~~~~~~~~

``make mutants`` runs ``dv/mutants/run.py``. It takes the rows of the
units listed in ``dv/mutants/joined.txt``, first runs their tests on the
unchanged RTL and stops if any of them fails, and then runs the rows in
parallel (``JOBS``). For each row it copies ``rtl/`` to
``build/mutants/<id>/rtl``, checks that the old text is still on its line,
puts in the new text, and runs the row's tests against the copy with
``ZM_RTL_ROOT`` pointing at it. The Verilator models of a row are built in
``build/mutants/<id>/sim`` under build names that end in the row id.

========== ======================================================== ========
Result     Meaning                                                  Kill
========== ======================================================== ========
killed     a test failed, including an assertion or the cycle        yes
           watchdog of the testbench
survived   every test passed                                        no
no build   the copy did not compile, and the row is to be removed    no
timeout    the wall-clock limit (``--timeout``, 1,800 s) ran out     no
moved to N the old text is on line N instead, and the table must    no
           be brought up to date
line gone  the old text is no longer in its file, and the row is     no
           to be removed
========== ======================================================== ========

The run prints one line per row, then a table, and ends with the line
``mutants: K killed, S survived, B no build``. It fails if a row survives,
times out, has moved or whose line is gone.

A survivor needs a new test that kills it or a proof that it is
equivalent to the design. A row proved equivalent with eqy names the
proof's command in its test column
(``python3 dv/mutants/run.py --equiv --ids 08``) and is settled by that
proof. ``make mutants`` lists it without running it, because each proof
takes 10 to 25 minutes. A survivor that neither a test nor a proof settles
can be waived in ``dv/mutants/waived.txt`` with its reason, and at most
two rows can be waived. A waived row is not run.

A zm_ctl row builds the ``main`` model once and runs its three test
modules in about 45 s. A row of the shared modules builds seven small
models and takes about 3 minutes. Both figures were measured with other
builds running on the same machine.

Status
~~~~~~

The first draw placed 30 rows across the units that existed then (rows 01
to 30). zm_mon and zm_adapt were built later, and each got four rows from
an appended draw restricted to it (rows 31 to 34 and 35 to 38). The units
listed in ``dv/mutants/joined.txt`` run in CI. A unit joins once its own
tests pass and each of its rows is killed, proved or waived.

The table below gives the last result of each row and the test that
killed it. The time is the wall-clock time of the row in its last run,
build included, with other builds running on the same machine.

==== ======= =========================== ===================================================== ======
Row  Unit    Result                      Killed or proved by                                   Time
==== ======= =========================== ===================================================== ======
01   cdeq    killed                      ``test_cdeq[8-identity]``
03   ingress killed                      ``test_ingress_residuals``                            143 s
06   cpr     killed                      ``test_cpr_main[slips_without_correction]``           381 s
08   tr      equivalent (eqy)            ``run.py --equiv --ids 08``
09   foe     equivalent (eqy)            ``run.py --equiv --ids 09``
10   cpr     killed                      ``test_cpr_main[slips_without_correction]``           382 s
11   ingress equivalent (eqy)            ``run.py --equiv --ids 11``
12   sync    killed                      ``test_sync_unit`` (``a_shift_after_corr``)           121 s
13   sync    survived, waived
16   cdeq    killed                      ``test_cdeq``
17   ingress killed                      ``test_ingress_residuals``                            141 s
18   tr      killed                      ``test_tr_model_with_aid[8--200]``                    85 s
19   cdeq    killed                      ``test_cdeq[8-overlap_save]``
20   tr      killed                      ``test_tr_pull_in[8-200]``
21   mimo    killed                      ``test_mimo_unit[main]``
22   mimo    killed                      ``test_mimo_unit[main]``
23   cdeq    killed                      ``test_cdeq[8-identity]``
24   mimo    killed                      ``test_mimo_unit[main]``
25   foe     equivalent (eqy)            ``run.py --equiv --ids 25``
26   cpr     killed                      ``test_cpr_main[slips_without_correction]``           314 s
27   foe     killed                      ``test_foe_atan``                                     35 s
28   cpr     survived, waived
29   demap   killed                      ``test_unit_against_model[demap-main]``               74 s
30   foe     killed                      ``test_foe_unit[first_training_symbol_unpaired]``     73 s
31   mon     killed                      ``test_mon_unit[main]`` (``a_pending_armed``)         90 s
32   mon     killed                      ``test_mon_unit[main]``                               100 s
33   mon     killed                      ``test_mon_unit[main]``                               102 s
34   mon     killed                      ``test_mon_unit[main]``                               101 s
35   adapt   killed                      ``test_adapt_unit.py``                                564 s
36   adapt   killed                      ``test_adapt_unit.py``                                565 s
37   adapt   killed                      ``test_adapt_unit.py``                                310 s
==== ======= =========================== ===================================================== ======

The rows of ``common`` and ``ctl`` (02, 04, 05, 07, 14, 15) run in CI
too. Row 38 left the table when the special unitary tracker step
replaced its line in ``zm_adapt_blind.v``, and rows 06, 10, 26 and 37
follow their lines, which moved when the cpr slip rule and the adapt
detector changed. The adapt rows name the whole adapt unit test file, whose three cases
take most of their time.

Row 18 also names the check of zm_tr against its model with the aid,
because the recentering term is held off while the integrator is past a
rail, and the pull-in and forced-slip cases it named no longer kill it.
Row 29 names the unit check of zm_demap against its model in place of
``test_top_acquire``, because the unit check kills it in about a minute
without a top-level build. Row 30 is killed by a foe case written for
it: trainings that are silent after their first symbol, where both
training sums are zero, so a first symbol paired with anything but zero
moves the frequency word, and the unit is compared with its model every
clock. The foe cases run one by one, so a row names only the case that
kills it.
Rows 06, 10 and 26 name only the cpr case that kills them
(``slips_without_correction``), which saves the three cases before it on
every run. Most of a cpr row's time is the build of its P = 8 model.

Six rows survive because they cannot change what the unit does at its
ports. Four of them are proved equivalent with eqy, and two are waived.

* Row 08 shifts the tr lock threshold right with ``>>`` in place of
  ``>>>``. The threshold is built with a zero sign bit, so both shifts give
  the same value. eqy proves the two versions of ``zm_tr_loop``
  equivalent (``dv/mutants/equiv/08.eqy``).
* Row 11 weakens the Gram-Schmidt busy flag of ``zm_ingress_pol``. Only
  the bound checker reads that flag, and a weaker flag cannot make its
  assertion fail. eqy flattens zm_ingress at P = 4, where the flag is
  dead logic in both versions, and proves them equivalent in 3,627
  partitions in about 10 minutes with four jobs
  (``dv/mutants/equiv/11.eqy``).
* Rows 09 and 25 set the enable and close pipes of the foe training
  estimator to ones on a clear instead of zeros. Both pipes are cleared
  together and shift in step, and an estimate is evaluated only where both
  are set, so the ones of one pipe always meet the zeros of the other.
  eqy proves each of them equivalent to the design with the two pipes left
  unmatched and proved together by induction (``dv/mutants/equiv/09.eqy``
  in 976 s, ``25.eqy`` in 870 s with one job, with the training coherence
  test in the design).
* Row 13 (waived) clears the last correlator symbol of zm_sync to ones
  instead of zeros. That symbol only enters the differential of lane 0 of
  the first beat after a clear. Its magnitude enters both running sums
  whose difference is a window energy, so it cancels, and the correlator
  discards the first ``HIST_BEATS + 1`` beats after a clear, so the
  differential and its code are never in a window that is evaluated. The
  equivalence rests on this reasoning only. An SBY miter of zm_sync at
  P = 4 timed out while it converted the design, and no eqy proof was
  tried, because the running sums of the two versions differ by a
  constant offset and so cannot be matched register for register.
* Row 28 (waived) opens every slot of the cpr hold on a restart without a
  beat instead of closing it. Only the beats in the hold at the restart
  are affected, and the cpr specification leaves the outputs of the beats
  inside the unit at a clear undefined, so no check of the specified
  behaviour can fail. The outputs do differ, so no equivalence proof
  applies.

Every unit is listed in ``dv/mutants/joined.txt`` and runs in CI. foe,
sync and cpr joined last, once rows 13 and 28 were waived. Their six
killed rows (06, 10, 12, 26, 27 and 30) took 35 to 382 s a row with two
jobs on a loaded machine
(``python3 dv/mutants/run.py --jobs 2 --ids 06 10 12 26 27 30``).

You rerun the eqy proofs of rows 08, 09, 11 and 25 with
``python3 dv/mutants/run.py --equiv``, which runs eqy with ``--jobs``
make jobs, or one of them with ``--equiv --ids``.

run.py never runs a row whose old text has left its line. It reports the
row as ``moved to N``, as ``moved, K candidates`` when the text is on
several lines, or as ``line gone``, and fails, so that the table is
brought up to date first. Rows 02 and 07 (ctl), 03, 11 and 17
(ingress), 08 and 20 (tr), 12 and 13 (sync), 30 (foe), 06, 10 and 28
(cpr) and 35 and 37 (adapt) have moved with edits of their files since
the table was drawn, and the table names their new lines. The lines of
rows 18 (tr), 29 (demap), 26 (cpr) and 21, 22 and 24 (mimo) were
rewritten, and each row now applies the same fault to the rewritten
line: the recentering term dropped from the word sum, the sign bit of the
scale set, a one for the zero of the offset correction, a logical shift
for the arithmetic one before the lane and matrix saturation, and ones
for zeros on a masked-off tap. The text of row 07 occurs on many lines of
``zm_ctl_regs.v``, so its line was found by its register (SH_FORMAT).

Receiver floor
--------------

The output SNR of the float receiver falls further below the channel SNR
as the channel gets cleaner, which is the mark of an impairment whose power
does not follow the noise. ``make floor`` runs
``dv/tests/test_float_floor.py`` to find where it comes from. The test runs
the blind float receiver in 16QAM at P = 8, first with every loop real,
then with each loop in turn replaced by the truth that the channel
generator keeps, and then with one setting of the real receiver changed.
It uses the 22 dB reconfiguration channel on the seeds of
``TrackerStepUnder16qam`` (4201) and ``RandomCommits`` (4101) and the 18 dB
accuracy channel on seed 8101. Each run receives eight superframes of ADC
beats, tracks from superframe 2 and is measured over the three whole
superframes after two more (48,195 data symbols per polarization). The RTL
takes no part.

The ideal runs replace these loops. Everything not named stays real.

=================================== =====================================================================
Run                                 Replacement
=================================== =====================================================================
known timing phase                  ADC sampled at the phase where the band-edge detector settles on the
                                    known channel, interpolator at zero phase, loop and synthesizer
                                    steering off
known DC, IQ and gain               known DC and hybrid IQ imbalance removed and the known signal power
                                    used, in place of the ingress estimates
known carrier phase                 true frequency offset and Wiener phase in place of the coarse NCO,
                                    the fine loop and the phase search (the static phase that the
                                    equalizer leaves is followed on the references at 1/32 per block)
FIR at the known channel            MMSE taps of the known CD residue, DGD and rotation, turned with the
                                    true SOP rotation on every beat, adaptation off
tracker and rotation at the true    rotation stage at the inverse of the true SOP rotation, tracker at
SOP                                 identity, both updates off
every loop known                    all five at once
=================================== =====================================================================

The table gives the output SNR of X / Y in dB and, in parentheses, the
symbol errors in the three superframes. The real receiver uses the float
model's defaults, which are the images of the reset settings: ingress
coefficients from one 8,192-sample block per period with ``DC_SHIFT`` 2
and a Gram-Schmidt step of 2^-2 after the first four updates, tracker and
rotation steps of 2^-6, a DD step of 2^-7 on every beat, the zm_adapt loop
delays of P = 8 (58 output beats for the DD update) and a cpr half window
of 8. The DD step of 2^-6 must lose lock, as a DD shift of 5 does in
zm_adapt (see the zm_adapt step sizes).

==================================== ===================== ===================== ======================
Run                                  22 dB, seed 4201      22 dB, seed 4101      18 dB, seed 8101
==================================== ===================== ===================== ======================
every loop real                      20.89 / 20.77 (0)     20.85 / 20.78 (0)     17.26 / 17.30 (242)
known timing phase                   20.96 / 20.81 (0)     20.90 / 20.84 (0)     17.31 / 17.33 (228)
known DC, IQ and gain                20.95 / 20.78 (0)     20.88 / 20.82 (1)     17.25 / 17.28 (254)
known carrier phase                  20.90 / 20.77 (0)     20.85 / 20.79 (0)     17.17 / 17.21 (209)
FIR at the known channel             21.40 / 21.24 (0)     21.34 / 21.16 (0)     17.34 / 16.94 (272)
tracker and rotation at the true SOP 21.26 / 21.16 (0)     21.23 / 21.14 (0)     17.52 / 17.53 (166)
every loop known                     22.01 / 21.84 (0)     21.97 / 21.85 (0)     17.76 / 17.79 (80)
no noise, every loop real            28.64 / 28.74 (0)     28.40 / 28.35 (0)     26.34 / 26.77 (0)
no noise, every loop known           39.02 / 38.94 (0)     39.05 / 39.00 (0)     31.64 / 31.71 (0)
tracker and rotation step 2^-5       19.38 / 19.34 (20)    19.84 / 19.72 (13)    16.56 / 16.57 (636)
tracker and rotation step 2^-8       21.23 / 21.13 (0)     21.20 / 21.12 (0)     17.29 / 17.32 (238)
DD step 2^-6                         13.20 / 10.93 (5080)  13.12 / 11.44 (5179)  13.99 / 14.15 (3550)
DD step 2^-8                         20.83 / 20.70 (0)     20.79 / 20.69 (2)     17.15 / 17.21 (262)
DD update without loop delay         21.26 / 21.14 (0)     21.20 / 21.12 (1)     17.46 / 17.50 (175)
every loop without delay             21.29 / 21.16 (0)     21.22 / 21.14 (0)     17.46 / 17.51 (195)
cpr half window 4                    21.05 / 20.92 (1)     21.01 / 20.93 (1)     16.69 / 16.91 (472)
cpr half window 16                   20.73 / 20.61 (0)     20.69 / 20.64 (0)     17.17 / 17.20 (238)
Gram-Schmidt full step               20.83 / 20.73 (0)     20.82 / 20.74 (1)     17.23 / 17.28 (246)
ingress ``DC_SHIFT`` 4               20.22 / 20.61 (0)     20.31 / 20.61 (0)     17.26 / 17.30 (241)
ingress exact square root            20.89 / 20.78 (0)     20.85 / 20.79 (0)     17.26 / 17.30 (242)
==================================== ===================== ===================== ======================

With every loop real the receiver loses 1.1 to 1.2 dB on the 22 dB channel,
which is a floor near 27 dB, and it reaches 28.4 to 28.7 dB when the
channel has no noise at all. With every loop known it comes within 0.2 dB
of the channel SNR and reaches 39 dB without noise, close to the
quantization noise of the ADC at 28 codes RMS (about 43 dB). The floor is
therefore held by the adaptive loops, and the CD filter and the 15-tap FIR
are not part of it.

The ingress is not part of it either. Known DC, IQ and gain raise the
output by 0.06 dB at most, and the full Gram-Schmidt step and the exact square root change
the output by 0.06 dB or less. The 0.9 dB that the ingress held in the
earlier float study came from the per-beat averaging of the earlier float
ingress, which zm_ingress does not have. A ``DC_SHIFT`` of 4 loses up to
0.67 dB on X and 0.17 dB on Y only because its DC estimate, with a time constant of eight
superframes at P = 8, has not settled by the measured superframes.

The floor now comes from the equalizer loops. The FIR at the known channel
gains 0.38 to 0.51 dB. Most of this is the delay of the DD loop, because
the DD update without its 58-beat delay gains 0.34 to 0.37 dB, and without
the delay of every loop the receiver gains only 0.02 to 0.03 dB more. The DD step
cannot be raised to shorten the loop, because a step of 2^-6 loses lock
and 2^-8 loses 0.06 to 0.09 dB. The tracker and rotation at the true SOP
gain 0.36 to 0.39 dB. The reconfiguration channel has no SOP rotation, so
this is the self-noise of their CMA gradient at the reset shift of 6. A
step of 2^-8 gains about the same there, and 2^-5 loses 1.0 to 1.5 dB with
symbol errors. The timing and carrier loops change the 22 dB result by
0.07 dB or less. A cpr half window of 4 gains about 0.15 dB there and one
of 16 loses as much.

On the 18 dB accuracy channel, which adds a 1 Mrad/s SOP rotation and
1,000 ps/nm, the real receiver loses 0.74 dB on X and 0.70 dB on Y, and
every loop known loses 0.24 and 0.21 dB. The tracker and rotation at the
true SOP give the most (0.26 and 0.23 dB) and the DD update without delay
0.20 dB. A tracker step of 2^-8 is no worse here than 2^-6 (0.02 to
0.03 dB better), although the accuracy channel rotates the SOP. The ingress, the
timing and the carrier loops each change the result by 0.09 dB or less,
and a cpr half window of 4 loses 0.4 to 0.6 dB, so the window cannot be
shortened for the 22 dB channel alone. The FIR at the known channel is
0.36 dB below every loop real on Y (see Known issues in detail). Without
noise the real receiver reaches 26.3 to 26.8 dB and every loop known
31.7 dB. The second figure is set by the 17-tap CD filter and the 15-tap
FIR at 1,000 ps/nm, whose MMSE bound without noise is 34.8 dB.

Note that these are float-model figures. The float receiver follows the
zm_ingress and zm_adapt rules at their reset settings, but not bit for bit
(see Float receiver timing and modes), so a change to a reset value must
still be measured at the top level.

The test asserts that every run except the DD step of 2^-6 tracks within
four superframes with a bit error ratio below 10^-2, that the DD step of
2^-6 falls at least 3 dB below every loop real on one polarization, that no
ideal run is more than 0.2 dB below the real one, that every loop known
comes within 0.5 dB of the channel SNR and that every loop known without
noise reaches 30 dB. ``make floor`` took 21 minutes and 2,385 s of CPU
with two processes on the shared machine, where a run took 10 to 62 s.
The accuracy channel is an expected failure, and both 22 dB channels pass.

Synthesis and timing
--------------------

``make synth`` synthesizes and times every unit of the default build
(P = 64) and then of the main build (P = 8) on ASAP7. ``SYNTH_BUILDS``
selects the builds and ``SYNTH_UNITS`` the units (all of them by
default), for example ``make synth SYNTH_BUILDS=main SYNTH_UNITS=zm_demap``.
Each unit of a build is a make target of its own
(``synth-<build>-<unit>``), and ``SYNTH_JOBS`` of them run at once, one
for each 8 GB of memory and no more than the cores (three on a machine of
24 GB). The largest units start first. A unit's folder is emptied before
its run, so no result of an earlier run is read.
For each unit, ``syn/synth.sh`` runs Yosys with
``read_slang`` on the unit as its own top with the build's parameters,
maps the registers with ``dfflibmap`` and the logic with ``abc`` to the
RVT slow-corner (WC: SS, 0.63 V, 100 C) NLDM libraries of the OpenROAD
flow platform, with a delay target of 2,500 ps. The RAM wrapper places the platform's
``fakeram7`` macros for arrays over 4,096 bits. Synthesis reads them as
black boxes from their liberty files in place of their simulation models,
and any other memory over 4,096 bits stops the run. OpenSTA then times the unit against a
2,500 ps clock.

The timing is taken before placement: the clock is ideal, there is no
wire load, the asynchronous reset is not timed (recovery checks off), and
unit inputs and outputs have zero delay, so a path that crosses a unit
boundary is only timed inside each unit. Each unit gets
``build/syn/<build>/<unit>/`` with the area report, the netlist, every
endpoint's slack and up to 200 failing paths, and
``build/syn/report.txt`` sums them up per unit: cells, area, register
area, worst slack, failing endpoints and each failing path with its start
and end register. ``make synth`` fails when any endpoint has negative
slack, as it does when a unit that was asked for has no result, or a
report is missing or cannot be read.

``read_slang`` flattens a unit into one module, and a flat zm_cpr or
zm_cdeq at P = 8 does not fit in 7 GB during techmap. A flat unit of a
few million cells at P = 64 also keeps abc busy for hours, and a
``make synth`` that mapped zm_ingress, zm_tr, zm_sync and zm_foe flat at
P = 64 was still running after six hours. The units named in
``SYNTH_HIER`` (every unit but zm_ctl and zm_mon by default) are
therefore read with their hierarchy. The reader gives every instance a module of its own.
Identical copies of a module (the mimo lanes, the lanes of one cpr test
phase, the cpr window phases, the cdeq butterflies with one twiddle, the X
and Y transforms of cdeq) are merged first, deepest first, so the later
steps see each distinct module once. The shared leaves (``zm_sincos``,
``zm_cmul`` and ``zm_delay``) are then folded into the modules that use
them, so that a table phase still reduces its multiplier to a constant
one, and the copies are merged once more. The cdeq butterflies take their
twiddle as a parameter for the same reason. The modules are mapped to
cells one at a time to bound the memory. The area report counts every
module once per instance, and OpenSTA times the hierarchical netlist as a
whole, so paths between submodules are timed. A flat unit's count likewise
includes every instance of its submodules.

An array of more than 4,096 bits that is written only at constant
addresses (a pipeline stage written in a loop over its lanes) is a
register bank and stays in flops. Any other writable array of that size
stops the run unless it is a delay line or the adapt regressor history.

OpenSTA on the whole netlist of zm_cpr at P = 8 (2.3 million cells)
passed 6 GB before its first report, so a unit of that size is not timed
whole. A unit read with its hierarchy that has more than
``SYNTH_PART_CELLS`` cells (one million by default) is timed in parts
instead, and every other unit is timed whole. Timed whole, zm_mimo at
P = 64 (12 million cells) was killed twice. Every module with more than one instance and more than
20,000 cells with its submodules is a part of its own. Smaller repeated
modules (a butterfly, an interpolator lane) are timed inside their parent.
Then, while a part with its submodules still holds more than
``SYNTH_PART_CELLS`` cells (one million by default), its largest submodule
becomes a part as well. A part left with no cells of its own (an FFT
whose stages are all parts) is not timed. The first part timed is the unit
with every other
part reduced to its ports, and each other part is then timed once with the
same rule applied below it. At the pins of a reduced module, paths start
and end with zero delay, as at the unit's ports. A path through those pins
is thus timed in pieces, each against the whole period, and the sum of the
pieces is not checked. A module with one instance stays inside its parent
unless the size rule takes it, so the slip correction loop between zm_cpr
and its hold is timed whole while the cpr part stays under the limit.
``syn/synth.sh`` prints the parts of each unit before it times them.
``build/syn/report.txt`` lists each part with its instance count, its own
cells and area and its worst slack, and counts the endpoints of a part
once.

The main build is synthesized unit by unit, not under zm_top, because a
whole-design run had not left coarse synthesis after 48 minutes on the
shared machine.

Results of the default and main builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tables are one plain ``make synth`` on the present RTL, run with two
units at a time (``SYNTH_JOBS=2``) beside layouts on an 8-core machine
with 24 GB. It took 3 hours and 13 minutes, most of it zm_cpr at P = 64
(128 minutes, 21 of them in Yosys) and zm_cdeq at P = 64 (81 minutes). The
units zm_ingress and zm_tr were run again on their own
(``make synth SYNTH_UNITS='zm_ingress zm_tr'``) after the changes
described below, and ``build/syn/report.txt`` was then written over the
results of both runs. Every figure is taken at the slow corner against
2.5 ns, before placement. No endpoint fails in either build.

========== ========== ========== =========== ===========================================
Unit       Cells      Area (um2) Worst slack Worst path (part where timed in parts)
========== ========== ========== =========== ===========================================
zm_ctl     7,775      1,072      +1,205 ps   APB address to the commit target
zm_ingress 1,691,923  211,538    +779 ps     Gram-Schmidt coefficient copy to its
                                             product in zm_ingress_sample
                                             (zm_ingress_pol)
zm_cdeq    11,635,301 1,716,365  +1,304 ps   coefficient to its product
                                             (zm_cdeq_coef_bin)
zm_tr      3,740,973  475,936    +1,321 ps   loop step of the PI loop (zm_tr)
zm_mimo    12,124,945 1,604,833  +1,024 ps   sample to the Booth sum (zm_mimo_mat)
zm_adapt   6,010,076  793,560    +919 ps     rotation matrix of zm_adapt_store to the
                                             rotation-stage product of zm_adapt_rot
                                             (zm_adapt)
zm_sync    1,507,819  209,516    +1,233 ps   chosen lane to the rotated term of the
                                             full-precision sum (zm_sync_corr)
zm_foe     1,113,234  148,076    +1,061 ps   training tag to the polarization-alignment
                                             product (zm_foe)
zm_cpr     14,896,500 2,006,041  +710 ps     window mask to the level of the argmin
                                             tree (zm_cpr_window)
zm_demap   558,016    71,718     +1,046 ps   LLR product stage
zm_mon     48,426     32,069     +520 ps     capture write enable to a capture macro
========== ========== ========== =========== ===========================================

The default build (P = 64) above. Every unit but zm_ctl, zm_demap and
zm_mon is timed in parts. The main build (P = 8) below, where zm_cpr,
zm_mimo and zm_adapt are timed in parts and the rest whole.

========== ========== ========== =========== ===========================================
Unit       Cells      Area (um2) Worst slack Worst path (part where timed in parts)
========== ========== ========== =========== ===========================================
zm_ctl     8,041      1,093      +1,233 ps   APB address to the commit target
zm_ingress 414,315    53,737     +770 ps     Gram-Schmidt coefficient to its product in
                                             zm_ingress_sample
zm_cdeq    870,455    128,984    +1,309 ps   coefficient bank select to the coefficient
                                             register of a bin
zm_tr      508,216    65,248     +56 ps      interpolator select register to the Farrow
                                             coefficients of every lane
zm_mimo    1,530,823  203,312    +736 ps     tracker matrix to the Booth sum (zm_mimo)
zm_adapt   3,323,940  438,818    +743 ps     tracker matrix of zm_adapt_store to the
                                             back-rotation product (zm_adapt)
zm_sync    301,344    46,222     +1,281 ps   chosen lane to the rotated term of the
                                             full-precision sum
zm_foe     207,756    28,869     +1,038 ps   alignment turn count to the
                                             polarization-alignment product
zm_cpr     1,969,914  273,141    +815 ps     training tag to the quarter counts of the
                                             hold (zm_cpr)
zm_demap   76,424     9,864      +1,139 ps   noise estimate
zm_mon     23,640     9,013      +981 ps     EVM block length to the held EVM result
========== ========== ========== =========== ===========================================

zm_ingress and zm_tr keep a copy of each broadcast coefficient for every
group of 16 lanes, and Yosys merged the identical copies into one
register. In the first run that register drove all 128 sample lanes of a
polarization stage at P = 64 through one inverter (3,003 ps), and
zm_ingress failed by 2,624 ps on 11,656 endpoints. The copies now carry
the ``keep`` attribute, as the rotation-matrix copies of zm_mimo do, and
zm_ingress passes with +779 ps. At P = 8 there is one group, so the
interpolator select register of zm_tr still drives the 64 Farrow lanes of
its four interpolators through one inverter (1,439 ps), which leaves
+56 ps before placement. At P = 64 each copy drives the same 64 lanes, but
the Farrow interpolators are parts there, so that load is not timed (see
Scope of the results).

Results of the small build
~~~~~~~~~~~~~~~~~~~~~~~~~~

The small build (P = 4) is synthesized for the gate-level check and is
not timed by ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Result
     - Test or target
   * - Synthesis of the small build (P=4, 25 taps, 16 test phases) for the
       gate-level check, not timed
     - flat: zm_ctl 7,844 cells, 1,072 um2; zm_ingress 205,903 cells, 26,470
       um2; zm_tr 183,488 cells, 26,420 um2; zm_foe 105,804 cells, 14,576
       um2; zm_demap 39,586 cells, 5,233 um2; zm_mon 22,731 cells, 8,777 um2
       with two fakeram7_256x256; module by module: zm_cdeq 342,342 cells,
       50,914 um2; zm_cpr 638,440 cells, 89,170 um2; zm_mimo 1,184,229
       cells, 157,925 um2 (4 lanes x 253,331); zm_adapt 2,926,223 cells,
       385,807 um2; flat: zm_sync 164,062 cells, 29,000 um2
     - ``make gates GATES_UNITS=<unit>``
   * - zm_adapt at P=4 (small build), slow corner, 2.5 ns, in parts as
       ``make synth`` times it
     - 2,926,223 cells, 385,807 um2 (100 x zm_adapt_grad_coef at 16,972
       cells); +630 ps (block fill count of zm_adapt_grad into the 100 block
       sums), 0 of 227,563 endpoints failing; every other part +939 ps or
       more
     - the former ``sta_parts`` step of ``syn/synth.sh``, since replaced by
       the parts rule of ``make synth`` and not rerun, on the netlist of
       ``make gates GATES_UNITS=zm_adapt`` (the small build is not timed by
       ``make synth``)

zm_adapt synthesis
~~~~~~~~~~~~~~~~~~

zm_adapt is synthesized module by module. The whole netlist is past what
OpenSTA holds in 6 GB at P = 8, so ``make synth`` times it in parts with
the rule of every unit. Its parts at P = 8 are the unit,
the 60 block sums (+1,211 ps), the history (+1,896 ps) and the two matrix
products (+1,194 ps). The earlier rule of its own (every module below the
top with its submodules) gave +550 ps on ``gr_block`` through the step
shift of zm_adapt_grad into the block sums. The shared rule cuts that
path at the block-sum pins and times it in pieces. The small-build figure
still comes from the earlier rule and was not remeasured.

The regressor history is flops (138 kbit at P = 64), because it needs a
write and a read every clock and the RAM wrapper has one port. The
decision-error phase FIFO of zm_adapt_dd keeps one array of 32 entries of
10 bits for each adaptation lane (320 bits), because one array for the 16
lanes of P = 64 would be 5,120 bits and needs a read and a write in the
same clock.

At P = 64 (``make synth``) zm_adapt on the present RTL, with the rate path, the low-pass start taps,
the decided training lanes and the decision rule above P = 8, comes to
6,010,076 cells and 793,560 um2 (138,916 um2 of registers), with 0 of
235,106 endpoints failing. The unit took 40 minutes in the run of the
tables above. Its parts are listed below.

=================== ========= ========= ========== =========================================
Part                Instances Cells     Worst      Worst path
                              (own)     slack
=================== ========= ========= ========== =========================================
zm_adapt            1         16,255    +919 ps    rotation matrix of zm_adapt_store to the
                                                   rotation-stage product of zm_adapt_rot
zm_adapt_hist       1         701,886   +1,903 ps  read pointer to the read register
zm_adapt_back       1         316,907   +1,285 ps  tracker matrix to the back-rotation product
zm_adapt_blind      1         285,421   +1,243 ps  format to the CMA error of a lane
zm_adapt_grad_coef  60        59,810    +1,266 ps  accumulator to the tap step
zm_adapt_matmul     2         56,537    +1,209 ps  matrix input to the first product stage
=================== ========= ========= ========== =========================================

Scope of the results
~~~~~~~~~~~~~~~~~~~~

Every figure is before placement, with an ideal clock and no wire load,
and no buffer tree is built for a net of high fanout. A unit of more than
one million cells is timed in parts, and a path through the pins of a
part is timed in pieces, each against the whole period, without the load
of those pins and without the sum of the pieces being checked. At P = 64
this leaves out the fanout of the Farrow select and fraction copies into
the interpolator lanes of zm_tr, and of the zm_mimo matrices and window
samples into its lanes, whose P = 8 counterparts are timed whole above.

The mapping script runs abc with one choice pass and delay-driven sizing
and leaves out resource sharing. With the default abc script, which starts
with ``&fraig`` and ``scorr``, zm_ingress did not finish mapping in 95
minutes on the main build. At P = 64 the reader gives zm_mimo about 20,000
modules, one per instance, and the copies merge in under a minute with one
``chtype`` per merge pass, where one ``chtype`` per copy was stopped after
3 minutes.

No failing path is left, and the merged copies of zm_ingress are the only
failing path that was fixed from a synthesis result.

Layout
------

``make pnr`` lays out every unit on ASAP7 with the stock OpenROAD flow at
the small build's parameters (P = 4, 25 taps, 16 test phases). A unit of
up to 40,000 cells is laid out whole (zm_ctl, zm_demap and zm_mon). Every
other unit is past that size at P = 4 and is laid out by the modules that
make up most of it, each alone with the parameters that the unit gives it
at P = 4. These are set in ``syn/pnr/config.mk``
(``ZM_MODULE_PARAMS_<module>``), so ``PNR_UNITS`` takes a module name as
well as a unit name. The README lists the modules of each unit, and the
table below says what each stands for.

``PNR_UNITS`` picks the layouts (all 17 by default), ``PNR_JOBS`` the
layouts run at once (one per 12 GB of memory, two on a machine of 24 GB)
and ``NUM_CORES`` the flow's threads in each (the cores shared among the
jobs), for example ``make pnr PNR_UNITS=zm_ctl NUM_CORES=3``.
zm_cdeq_fft_stage, zm_demap and zm_mon, whose detailed routing takes 10
to 15 GB, run one after another in one job, so that two of them never
route at once, and the other jobs take the small layouts. zm_adapt_dd and
zm_cpr_hold, which take 17 to 21 GB, then run alone on every core
(``PNR_ALONE_CORES``). Each layout
runs in an emptied ``build/pnr/<unit>``, and its flow is started without
the job and keep-going flags of ``make pnr``, because the flow's own
makefile runs its steps in order and stops at the first error.

Every unit uses ``syn/pnr/config.mk`` and ``syn/pnr/constraint.sdc``. The
flow reads the RTL with ``read_slang``, maps adders without ABC's adder
chains (``SYNTH_ARGS = -noabc``), and times two corners, WC (SS, 0.63 V,
100 C) for setup and BC (FF) for hold. It repairs hold on the
global-route parasitics to zero slack, except in zm_mon and zm_demap,
whose inputs are launched from a register of their own (see the port
table) and which repair it to 40 ps. zm_mon places the platform's
``fakeram7`` macros of its capture banks with a halo of 2 um. The sine
table of ``zm_sincos`` in zm_foe_lane is inferred as two ROMs of 512 x 11
bits, which Yosys maps to gates, so the flow's memory limit
(``SYNTH_MEMORY_MAX_BITS``) is raised to exactly 5,632 bits for that module
and for zm_adapt_dd, which holds the same tables. zm_adapt_dd, with its
pilot reference gate as a free input, and zm_cpr_hold are single
modules, laid out because they hold the decision error and the slip
correction. The state decode and settling term of the zm_adapt top are
in no layout, like the rest of that top.

The constraints are those of a unit inside zm_top. Every unit output
comes straight from a flop of the unit, with only wires between the flop
and the port, except the outputs listed below. A path between two units
therefore starts at a register of the driving unit and ends in the input
logic and first register of the receiving unit, and the input budget of
the receiving unit covers the launch. For each unit alone at the main
build's parameters, ``make elab`` (``syn/port_check.ys``) fails if an
output bit is driven by any cell other than a flop or directly by an
input.

============== ============= =====================================================
Port           Delay         Reason
============== ============= =====================================================
``clk``        2,500 ps      the 400 MHz clock, with 50 ps of setup and 20 ps of
                             hold uncertainty (cycle jitter does not apply to a
                             check between flops on the same edge)
inputs         max 500 ps,   driven from a register of another unit through a
               min 100 ps    ``BUFx2`` driver. The 500 ps must hold that
                             register's clock-to-output delay, the wire between
                             the units and the skew between their clock trees.
                             The minimum stands for the driving unit's own clock
                             insertion delay (about 95 ps at BC for a unit of
                             zm_ctl's size)
inputs of      max 500 ps,   launched at the clock arrival of a register of
zm_mon and     min 0 ps,     the unit (``-reference_pin``), because their
zm_demap       from a        trees are balanced to macros or wide input banks
               register      and the driving unit sits on the same tree
outputs        max 500 ps,   straight from a register of the unit, with a 2 fF
               min 0 ps      load. The receiving unit times the rest of the path
                             against its own input delay
``rst_n``      as an input   the output of the reset synchronizer of zm_top
============== ============= =====================================================

The ports of zm_top are ports of its units, and zm_top has no logic of
its own. Its inputs (the ADC lanes, ``adc_valid`` and the APB inputs)
must be driven from registers outside the block, like the inputs in the
table. Its outputs (``prdata``, ``pready``, ``pslverr``, ``synth_freq``,
``synth_valid``, ``llr_*`` and ``irq``) come straight from flops like
every other unit output, so the table holds at the block boundary too.

Five outputs of zm_adapt are still formed by logic, and ``make elab``
leaves them out (see Unit outputs through logic).

``rst_n`` of a unit is driven by the reset synchronizer of zm_top, so its
release is synchronous to ``clk``. It is timed like any other input, and
the recovery and removal checks of the registers stay on. Its assertion is
asynchronous and is not timed. There is no other timing exception.

After the final report, ``syn/pnr/signoff.tcl`` writes
``6_signoff.rpt`` with the signal nets that have no wire, the cells and
area without fill and tap cells, and the worst setup and hold slack of
each corner. ``syn/pnr/check.py`` then fails the unit if a net is
unrouted, if the router's last count of DRC violations is not zero, if
any slack is negative, or if the report or a line of it is missing or
cannot be parsed, and a layout whose flow stops fails as well. Each check
leaves its figures and verdict in ``build/pnr/<unit>/verdict.txt``, and
``make pnr`` ends by printing them all and fails unless every layout
passed.

Every layout in the table passes. Each routes all of its nets with no
router DRC violation, and every part is placed at 30 % core utilization
and 0.50 placement density. The rows marked present were laid out by
``make pnr`` as it stands, in calls of some units each on an 8-core
machine with 24 GB (a zm_mon run of 81 minutes on three threads, zm_demap
in 61 minutes and zm_adapt_grad_coef in 29 minutes on four, and the small
layouts two or three at a time on two threads each, 5 to 44 minutes
each, and zm_foe_lane 60 minutes with a pause of 21 minutes to leave
memory to zm_demap). The
rows marked earlier were laid out before ``make pnr`` took every unit and
were not run again, because neither their RTL, their parameters nor
their settings changed since. The 17 layouts have not been run together
in one call of ``make pnr``.

==================== ======== ========== ========== ========= ========== ========= ========
Part                 Cells    Area       WC setup   WC hold   BC setup   BC hold   Run
==================== ======== ========== ========== ========= ========== ========= ========
zm_ctl               12,272   1,434.4    533.7      19.9      1,433.2    13.0      earlier
zm_demap             39,296   4,851.2    469.9      84.0      1,542.7    30.0      present
zm_mon               33,155   9,647.4    613.4      63.4      1,356.3    7.5       present
zm_adapt_grad_coef   18,583   2,385.7    447.9      40.2      1,283.4    7.8       present
zm_adapt_dd          58,564   7,232.4    744.2      38.5      1,423.1    7.8       earlier
zm_cpr_hold          59,916   8,927.9    5.8        50.1      893.8      6.4       earlier
zm_cpr_window_phase  6,642    1,005.1    1,055.3    28.6      1,525.0    31.1      present
zm_cpr_dist_pair     2,848    363.1      899.6      13.6      1,483.9    16.3      present
zm_cpr_dist_lane     805      100.0      1,342.2    70.8      1,677.9    24.8      present
zm_mimo_dot          2,718    354.0      620.3      173.2     1,345.2    75.8      present
zm_tr_farrow_lane    6,432    814.9      767.7      12.0      1,419.1    11.7      present
zm_ingress_lane      4,239    521.2      1,097.8    4.9       1,563.8    2.4       present
zm_ingress_sample    11,522   1,403.8    702.7      39.0      1,391.8    11.1      earlier
zm_foe_lane          11,120   1,350.7    674.6      38.9      1,385.9    12.2      present
zm_sync_lane         17,520   2,252.3    1,401.7    34.4      1,712.6    15.8      present
zm_cdeq_fft_stage    30,513   3,948.5    407.0      38.9      1,275.3    6.6       earlier
zm_cdeq_coef_bin     11,610   1,440.8    659.9      41.7      1,374.3    12.5      present
==================== ======== ========== ========== ========= ========== ========= ========

Areas are in square micrometres and slacks in picoseconds, each from the
command in the table below. The zm_ctl layout holds at every P, because P
enters zm_ctl only as a constant of the build register.

.. list-table::
   :header-rows: 1
   :widths: 16 14 40 14 16

   * - Part
     - Parameters
     - What it stands for
     - Result
     - Command
   * - zm_ctl
     - P=4
     - The same registers, commit engine and sequencer at every P (6,757
       cells synthesized at P=64 against 6,786 at P=8)
     - Passes
     - ``make pnr PNR_UNITS=zm_ctl``
   * - zm_adapt_grad_coef
     - NADAPT=4
     - The block sum of one FIR coefficient, 100 copies at P=4 (4 filters x
       25 taps) and 58 % of the cells of zm_adapt; the block controls that
       fan out to all copies are not in it
     - Passes
     - ``make pnr PNR_UNITS=zm_adapt_grad_coef NUM_CORES=2``
   * - zm_adapt_dd
     - NADAPT=4
     - The decision-directed error of every adaptation lane, with its
       decisions on training lanes, its pilot reference gate and its sine
       tables, one instance; 58,696 nets, 43 minutes on four threads on an
       otherwise idle machine, about 17 GB in use on the machine in
       detailed routing
     - Passes
     - ``make pnr PNR_UNITS=zm_adapt_dd NUM_CORES=4``
   * - zm_cpr_hold
     - P=4, NPHASES=16, SIDE_W=52
     - The 128-symbol hold of zm_cpr with its slip correction, one
       instance; its 6,144 bits of symbol slots shift one slot a beat and
       map to flops, so the memory limit is raised to exactly that size.
       59,770 nets, 44 minutes of detailed routing on four threads at a
       peak of 21.1 GB on an otherwise idle machine. Two earlier runs did
       not finish (the out-of-memory killer at 17.6 GB beside a P=64
       build, and a run on two threads stopped with no memory left)
     - Passes, WC setup by only 5.8 ps
     - ``make pnr PNR_UNITS=zm_cpr_hold NUM_CORES=4``
   * - zm_cpr_window_phase
     - P=4, HB=4
     - The window sums of one test phase and polarization, 32 copies; with
       the 4 distance lanes of the same phase it forms a phase slice
     - Passes
     - ``make pnr PNR_UNITS=zm_cpr_window_phase NUM_CORES=4``
   * - zm_cpr_dist_pair
     - TEST_PHASE=16 (22.5 degrees)
     - The rotation of one symbol by test phases 16 and 240, which share
       four products, 8 copies (2 polarizations x 4 lanes); each pair folds
       its own table constants, and 16 is the first phase off the axes.
     - Passes
     - ``make pnr PNR_UNITS=zm_cpr_dist_pair NUM_CORES=1``
   * - zm_cpr_dist_lane
     - None
     - The slicer and distance of one rotated symbol, 128 copies (2
       polarizations x 16 test phases x 4 lanes), all alike. With the
       rotation inside, as before the pairs, a lane at phase 16 took 3,137
       cells and passed with 869.9 ps of WC setup slack.
     - Passes
     - ``make pnr PNR_UNITS=zm_cpr_dist_lane NUM_CORES=1``
   * - zm_mimo_dot
     - A_W=12, B_W=16, OUT_W=30, NEGATE=4'b1010
     - One four-product Booth term of the butterfly FIR (one tap of one
       output part), 400 copies at P=4 (4 lanes x 25 taps x 4 parts); the
       recoding and the fan-out of the window samples to the lanes are not
       in it
     - Passes
     - ``make pnr PNR_UNITS=zm_mimo_dot NUM_CORES=4``
   * - zm_tr_farrow_lane
     - P=4, RANGE=8
     - One cubic Farrow lane (sample select, coefficients and the Horner
       products), 32 copies at P=4 (4 components x 8 samples), 6,455 cells
       each in the flow synthesis; the Farrow interpolator holds the worst
       path of zm_tr in synthesis at P=8, and the timing detector and loop
       are not in it
     - Passes
     - ``make pnr PNR_UNITS=zm_tr_farrow_lane NUM_CORES=4``
   * - zm_ingress_lane
     - P=4
     - The deskew, DC removal and DC statistics of one ADC component, 4
       copies, 3,898 cells each in the flow synthesis; it stands for the
       front end only, because the polarization stage zm_ingress_pol (2
       copies, 117,905 cells each in the flow synthesis) holds most of
       zm_ingress
     - Passes
     - ``make pnr PNR_UNITS=zm_ingress_lane NUM_CORES=4``
   * - zm_ingress_sample
     - STAT=1
     - The Gram-Schmidt and AGC datapath of one sample with its block-sum
       terms, 16 copies at P=4 (8 sample lanes x 2 polarizations), most of
       zm_ingress_pol; the coefficient updates and the shared reciprocal
       are not in it
     - Passes (35 minutes, 4.2 GB)
     - ``make pnr PNR_UNITS=zm_ingress_sample NUM_CORES=2``
   * - zm_foe_lane
     - P=4
     - The NCO rotation of one lane (phase sum, quarter-wave sine table and
       the complex products of both polarizations), 4 copies, 11,460 cells
       each in the flow synthesis against 4,226 for each of the 8 training
       lanes (zm_foe_trn_lane); the polarization-alignment product, the
       worst path of zm_foe in synthesis at P=8, is not in it
     - Passes
     - ``make pnr PNR_UNITS=zm_foe_lane NUM_CORES=4``
   * - zm_sync_lane
     - none
     - The coarse correlation of one candidate lane (8 sum trees of 63
       three-bit code terms and the pair magnitudes), 4 copies, 17,161 cells
       each in the flow synthesis; the correlator lanes are 99 % of zm_sync
       at P=64, and the peak pick and the full-precision sum are not in it
     - Passes
     - ``make pnr PNR_UNITS=zm_sync_lane NUM_CORES=4``
   * - zm_cdeq_fft_stage
     - N=16, DW=16, STAGE=0
     - One stage of a 16-point forward FFT (8 butterflies, twiddles as
       constants), 16 stages at P=4 (4 in each of the 2 FFTs and 2 IFFTs),
       25,789 cells in the flow synthesis; six of the eight twiddles of
       stage 0 are not trivial, the most of any stage, and the 16
       coefficient bins are not in it
     - Passes
     - ``make pnr PNR_UNITS=zm_cdeq_fft_stage NUM_CORES=2``
   * - zm_cdeq_coef_bin
     - DW=16, CW=12, SHIFT=11
     - The bank select and the two complex products (X and Y) of one
       frequency bin by its coefficient, 16 copies at P=4 (one per FFT
       point)
     - Passes
     - ``make pnr PNR_UNITS=zm_cdeq_coef_bin NUM_CORES=2``
   * - zm_demap
     - P=4
     - The whole unit (39,296 cells after layout)
     - Passes (detailed routing peaks at 13.0 GB, see below)
     - ``make pnr PNR_UNITS=zm_demap NUM_CORES=4``
   * - zm_mon
     - P=4, two fakeram7_256x256
     - The capture banks are the only macros of the block
     - Passes, with hold repaired to 40 ps (see below)
     - ``make pnr PNR_UNITS=zm_mon NUM_CORES=3``


Modules laid out alone
~~~~~~~~~~~~~~~~~~~~~~

Every unit past 40,000 cells at P = 4 but zm_cdeq is represented by a
finished layout of a repeated module alone. Such a module is timed with
the port constraints of a unit, so a path through its ports is checked
only up to the port. In zm_adapt, the block controls of
zm_adapt_grad_coef (``gc_take``, ``gc_first``, ``gc_shift``) fan out from
zm_adapt_grad to all 100 copies, and this net was the worst path of
zm_adapt at P = 4 in synthesis (+630 ps). In zm_mimo, the Booth digits of
zm_mimo_dot come through zm_mimo_recode with no register between, and
each window sample drives every lane. Neither fan-out is part of a
layout.

zm_tr_farrow_lane leaves out the timing detector and the loop of zm_tr,
zm_foe_lane the polarization-alignment product of zm_foe (its worst path
in synthesis), and zm_sync_lane the peak pick and the full-precision sum
of zm_sync. The polarization-alignment product of zm_foe is therefore in
no layout. zm_ingress is represented by zm_ingress_lane, the deskew and
DC removal of one ADC component, and by zm_ingress_sample, the
Gram-Schmidt and AGC datapath of one sample, which holds most of the
unit. The coefficient updates of zm_ingress_pol and the shared reciprocal
are in no layout.

zm_demap layout
~~~~~~~~~~~~~~~

zm_demap is laid out whole and passes. It has 39,296 cells, 4,851.2 um2
and 39,383 nets, none of them unrouted, with no router DRC violation,
+469.9 ps of setup and +84.0 ps of hold slack at WC and +1,542.7 ps and
+30.0 ps at BC (``make pnr PNR_UNITS=zm_demap NUM_CORES=4``, 61 minutes
beside other jobs). Its detailed routing peaked at 13.0 GB and took 41
minutes on four threads. The router's memory grows through its first
iteration (4.0 GB at 10 %, 8.0 GB at 20 %, 10.1 GB at 50 %) and then
levels off, so the earlier runs, stopped at 10 and 11 GB, were cut short
by the memory budget of the machine they ran on, not by a fault of the
block.

zm_mon layout
~~~~~~~~~~~~~

zm_mon is laid out whole with its two 256 x 256 capture macros and
passes. It has 33,155 cells, 9,647.4 um2 and 34,193 nets, none of them
unrouted, with no router DRC violation, +613.4 ps of setup and +63.4 ps
of hold slack at WC and +1,356.3 ps and +7.5 ps at BC
(``make pnr PNR_UNITS=zm_mon NUM_CORES=3``, 81 minutes, 57 of them in
detailed routing at a peak of 15.0 GB). Its register tree is balanced
against the clock pins of the two capture macros, so its registers see a
larger insertion delay than the 100 ps that the fixed minimum input delay
assumes. zm_mon and zm_demap therefore take their input launch from the
clock pin of one of their own registers (``ZM_INPUT_LAUNCH = register``
in ``syn/pnr/config.mk``, which applies ``set_input_delay -reference_pin``
with a minimum of 0 ps), because inside zm_top the driving unit sits on
the same balanced tree.

With hold repaired to zero slack on the global-route parasitics, the
routed zm_mon missed hold by 23.5 ps at BC and 5.1 ps at WC, from the
capture row register ``u_cap.ca_row_s1`` to the data pins of a capture
macro, because the extracted parasitics of the routed block give lower
hold slack than the estimate the repair works on. Both units launched
from a register now repair hold to 40 ps (``HOLD_SLACK_MARGIN``), which
leaves +7.5 ps at BC after routing. No constraint was changed.

zm_cdeq layout
~~~~~~~~~~~~~~

zm_cdeq is represented by two repeated modules laid out alone, because the
whole unit is past 40,000 cells at P = 4. The first stage of the forward
FFT (``zm_cdeq_fft_stage``, N = 16, STAGE = 0) has eight butterflies with
six twiddles that are not trivial, the most of any stage. One coefficient
bin (``zm_cdeq_coef_bin``) stands for the 16 bins of the coefficient
multiply. Both layouts pass ``make pnr`` with the flow's two threads
(``NUM_CORES=2``).

==================== ======= ========== =================== ===================
Module               Cells   Area (um2) WC setup / hold     BC setup / hold
==================== ======= ========== =================== ===================
zm_cdeq_fft_stage    30,513  3,948.5    +407.0 / +38.9 ps   +1,275.3 / +6.6 ps
zm_cdeq_coef_bin     11,610  1,440.8    +659.9 / +41.7 ps   +1,374.3 / +12.5 ps
==================== ======= ========== =================== ===================

The FFT stage layout took 49 minutes and peaked at 9.7 GB. Its first
attempt was stopped at global routing, after hold repair in clock tree
synthesis had added 4,512 buffers, mostly on the first butterfly registers (``cd_sum_*_s1``,
``cd_diff_*_s1``), which take the stage inputs through an adder and a clip.

Gate-level reset check
----------------------

``make gates`` synthesizes every unit at the small build's parameters
with ``syn/synth.sh small`` and simulates each netlist from unknown values
in Icarus with the ASAP7 cell models of the flow platform and the
simulation models of the RAM macros. ``dv/gates/xcheck.py`` writes a
testbench per unit that holds every input at zero, asserts ``rst_n`` for
8 clocks from time zero and then releases it. For the next 32 clocks every
control output must be known. A control output is a one-bit output or one
whose name contains valid, sof, tok, tag, regs, state, status, cause,
irq, pready, pslverr, lock, los, slip, req, err, flag, busy, done or
clear. The tags of zm_cpr and zm_foe are checked only while their valid
is high, because their specifications leave them undefined otherwise.
Where the unit has an APB port, the testbench then reads register 0
and checks that ``pready`` rises, ``pslverr`` is low and ``prdata`` is
known. ``GATES_UNITS`` picks the units. A missing netlist, a build error or
any unknown value fails the check.

In zm_mimo the four filter lanes, and in zm_adapt the modules without
reset (``zm_adapt_grad_coef``, ``_hist``, ``_back``, ``_matmul``,
``_norm``, ``_rot`` and ``_trk``), are replaced by modules that drive X on
every output. Unknown inputs can only make more outputs unknown, so a pass
holds for the real modules. Icarus takes about 11 kB per cell (1.21 GB for
zm_foe, 2.09 GB for zm_tr), so the whole zm_mimo netlist, with four lanes
of 253,331 cells, would need about 13 GB and zm_adapt about 33 GB. The
whole 2.9-million-cell netlist of zm_adapt, and a netlist with only the
block sums and history replaced, do not build in Icarus within 6 GB. With
zm_adapt_store replaced as well, the detector magnitude in ``ad_status``
is unknown, so the store stays in the check.

The table lists the last run of each unit. zm_cpr, zm_demap, zm_mimo,
zm_adapt, zm_ingress and zm_tr ran on the present RTL (the last two beside
layouts, their peaks not measured), the others on the RTL before the
128-symbol cpr hold, the decided training lanes, the rate path and the
decision rule above P = 8, none of which changed them. Peak memory is
that of Icarus.

============ ========== ================ ======== ==================================
Unit         Cells      Control outputs  Peak     Result
============ ========== ================ ======== ==================================
zm_ctl       7,844      18               0.5 GB   every output known, APB read
zm_ingress   221,887    2                --       every output known
zm_cdeq      342,342    3                3.6 GB   every output known
zm_tr        182,190    6                --       every output known
zm_mimo      1,194,760  3                --       every output known, with the
                                                  lanes driving X
zm_adapt     2,921,244  11               4.7 GB   every output known, with the
                                                  modules above driving X
zm_cpr       585,587    7                5.5 GB   every output known
zm_foe       105,804    5                1.2 GB   every output known
zm_demap     31,503     4                --       every output known
zm_mon       22,731     7                0.5 GB   every output known, with two
                                                  ``fakeram7_256x256`` models
zm_sync      164,062    12               --       every output known
============ ========== ================ ======== ==================================

On the present RTL, zm_cpr, zm_demap and zm_mimo ran in one call
(``syn/synth.sh small zm_cpr zm_demap zm_mimo``, 85, 20 and 33 s in
Yosys, then ``dv/gates/xcheck.py zm_cpr zm_demap zm_mimo``, 85 s), whose
largest resident size by ``/usr/bin/time -v`` was 5.5 GB, taken as that
of zm_cpr, the largest of the three netlists, which ran whole and with no
module driving X. The table gives it to zm_cpr. zm_adapt ran on its own
(791 s in Yosys, then 56 s in the check). The peaks of zm_demap, zm_mimo
and zm_sync were not measured apart.

The netlists are those of ``syn/synth.sh``, not of the flow, and the
check covers reset only.

Gate-level smoke test
---------------------

``make gates`` then runs the small build's top-level smoke test
(``SmokeAcquire``: QPSK at 20 dB, 300 ps/nm, fixed taps, lock from reset,
every unit boundary and the LLRs against the models, zero bit errors) with
one unit's netlist in place of its RTL, once for each unit in
``GATES_TOP_UNITS``. The simulator is Verilator, the simulator of the RTL
benches. ``dv/gates/top.py`` prepares each netlist as follows:

1. Yosys replaces every cell by the function of its liberty file
   (typical corner) and keeps the netlist's own modules. It then
   propagates the constants of the tie cells, which removes the unused
   set or reset pin of each flop, merges identical gates and drops the
   unused inverted flop that the liberty function gives each flop cell.
   These steps keep the function of every output.
2. The netlist's modules are renamed with the prefix ``zm_gl_``, and a
   wrapper with the unit's name and the RTL's parameters (with a check
   that they are the small build's) instantiates the netlist's top.
3. Verilator builds the netlist on its own into a library
   (``--lib-create``), and the top-level build links it in place of the
   unit's RTL and bound checkers. A netlist module with more than one
   instance gets a library of its own, built once and linked by the
   modules above it. The simulation models of the RAM macros are built
   into the library of the module that uses them.

The liberty functions are used instead of the flow's Verilog models,
because those build their flops from UDPs, which Verilator updates in the
active region, so that one flop can pass a new value to the next in the
same edge. The cells are expanded before Verilator reads the netlist,
because Verilator takes far more memory for a cell instance than for the
gates inside it. For the zm_tr netlist alone it took 2.7 GB with the cells
expanded, against more than 4.5 GB (stopped unfinished) with cell
instances. The separate libraries keep Verilator from holding a netlist
and the RTL of the top level at once. Verilator's own hierarchical mode is
not used, because its first run holds the whole netlist while the blocks
are built. The netlists carry no delays.

The table lists the last run of each unit. Peak memory is the summed
resident size of the run's processes, sampled every second. The C++ is
compiled at ``-O1``. The rows above zm_adapt were run with two compile
jobs. ``make gates`` now uses one (``GATES_JOBS``), because the
zm_adapt_hist piece passes 8 GB with two, and each job can take more than
a gigabyte.

============ ========== ======= ========= ============= ========== ====== ======== ======
Unit         Cells      Netlist Libraries Library build Top build  Run    Peak     Result
============ ========== ======= ========= ============= ========== ====== ======== ======
zm_ctl       7,844      1.0 MB  1         17 s          122 s      159 s  0.9 GB   pass
zm_demap     31,503     3.6 MB  1         62 s          52 s       107 s  --       pass
zm_mon       22,731     2.6 MB  1         46 s          125 s      173 s  0.9 GB   pass
zm_foe       105,804    13 MB   1         199 s         127 s      186 s  1.7 GB   pass
zm_tr        182,190    --      1         609 s         103 s      268 s  --       pass
zm_ingress   221,887    --      1         796 s         100 s      262 s  --       pass
zm_cdeq      342,342    30 MB   3         472 s         108 s      190 s  3.2 GB   pass
zm_cpr       585,587    14 MB   17        509 s         63 s       136 s  --       pass
zm_mimo      1,194,760  9.6 MB  9         213 s         36 s       140 s  --       pass
zm_sync      164,062    22 MB   1         --            134 s      234 s  --       pass
============ ========== ======= ========= ============= ========== ====== ======== ======

The zm_cpr, zm_demap, zm_mimo, zm_tr and zm_ingress rows are of the
present RTL, run beside other jobs with their peaks not measured (zm_tr
and zm_ingress with the ``keep`` on their coefficient copies, by
``syn/synth.sh small``, ``dv/gates/xcheck.py`` and ``dv/gates/top.py
--each`` on those two units). The other rows
above are of earlier RTL, which the later changes left as it was in those
units.

Library build is the Verilator and C++ time of all of a unit's
libraries, and top build that of the top level that links them. The run
time is mostly the testbench, which replays every unit boundary through
its model. zm_tr and zm_ingress peak in Verilator on the netlist, and
zm_cdeq, zm_cpr and zm_mimo in Yosys while it expands the cells, because
their largest modules are built as libraries of their own (the zm_cdeq
figure is from an earlier call whose expanded netlist the run reused).
Every passing run locked from reset, matched every unit boundary and the
LLRs against the models and made no bit error. A zm_demap netlist with
the flop of one ``llr_data`` bit swapped for an inverting one fails at
the demap boundary (expected 31, seen -1), so the test does see the
netlist.

zm_adapt (2,928,315 cells) is run in pieces, because only
``zm_adapt_grad_coef`` (100 instances) and a few small modules repeat, so
about 1.1 million cells would be verilated in one library. An argument of
the form ``unit/module,module`` to ``dv/gates/top.py`` puts the netlist's
top module of the unit in gates, together with the named submodules and
every module below them. Every other child of the netlist's top is
replaced by a shim, which has the netlist module's name and ports and
instantiates the RTL module. The netlist's modules have their parameters
folded in, so the shim takes the parameter values of the RTL instance at
the same path in Verilator's elaborated tree (``--json-only``). A shim
that would stand for RTL instances with different parameters is refused.
Each module of a piece is expanded on its own with its children as black
boxes, and each child of the top gets a library of its own, so that Yosys
and Verilator hold one module at a time. A module above 200,000 cells is
first cut by Yosys (``submod``) into one submodule per output port, each
taking the input cone of its port that the earlier ones left.

The three zm_adapt pieces in ``GATES_TOP_UNITS`` cover the netlist once:

1. the commit stages, ``zm_adapt_ops``, ``_blind``, ``_trk``, ``_norm``,
   ``_matmul``, ``_rot``, ``_dd``, ``_back``, ``_store``, ``_cent`` and
   ``_det``
2. ``zm_adapt_grad`` with its 100 instances of ``zm_adapt_grad_coef``
3. ``zm_adapt_hist``

The netlist's top (5,095 cells, with the delay lines and registers that
synthesis folded into it) is in gates in every piece. The cells of a piece
include those of the top and count every instance.

===== ========== ========= ============= ========= ======== ========= ======
Piece Cells      Libraries Library build Top build Run      Peak      Result
===== ========== ========= ============= ========= ======== ========= ======
1     740,305    18        2,533 s       55 s      185 s    --        pass
2     1,702,463  6         153 s         75 s      190 s    --        pass
3     488,660    8         1,154 s       57 s      129 s    --        pass
===== ========== ========= ============= ========= ======== ========= ======

The table is of the present RTL, run in one call
(``dv/gates/top.py --each --jobs 1`` on the three pieces) beside a
zm_adapt synthesis at P = 64, so the library builds took longer than on
an idle machine and the peaks were not measured. An earlier call on the
RTL before the decision rule above P = 8 peaked at 2.9, 1.0 and 5.5 GB.

The libraries include those of the shims that repeat (``zm_adapt_norm``
and a commit stage), which are built from the RTL. The first piece's
peak is that of Yosys expanding ``zm_adapt_store`` (173,370 cells). Its
libraries were built in a call that stopped at the top's library on an
error of the script, since fixed, and the rerun that reused them peaked
at 1.2 GB.

The cut of the third piece left 482,452 cells in the part of the first
output port (``hs_rd_xi``), because the four read ports share their read
logic, so that part is expanded and verilated whole. Its peak is that of
Yosys expanding it (5.05 GB in Yosys, 5.5 GB summed). The first call was
stopped at 7.85 GB while two jobs compiled the part's library, in which
one C++ file alone takes 4.6 GB in the compiler. A second call compiled
the rest of that library with one job (807 s, peak 4.6 GB) and then ran
the test. Its library build time adds the Verilator run (290 s) and the
two jobs' compile (175 s) of the first call.

The smoke test keeps the adaptation off, so the loop that computes the
tap updates (the history, the gradient, the blind and decision-directed
errors, the back rotation and the trackers) sends no result to the
outputs. In every piece the adapt boundary saw 1 taps load, no tracker or
rotation load, 101 window accesses, 60 status and 77 centroid changes, all
as the model expects. A pass shows that the loop's netlists build, reset
and hold their outputs, not that their arithmetic is
right. A copy of the netlist in which the AND2 cell that drives bit 8 of
the energy output of ``zm_adapt_cent`` is swapped for a NAND2, run as the
piece ``zm_adapt/zm_adapt_cent``, fails at the adapt boundary (centroid,
expected 0, seen 1048576), so the test does see the pieces' netlists.

``make gates-blind`` (the last step of ``make gates``) runs the pieces
again in the blind QPSK acquisition ``BlindQpsk`` of the small build, with
the adaptation on from reset (20 dB, metro channel) and the zm_adapt
boundary replayed against its model. On the present RTL all three pieces
pass. Each locks after 2.09 superframes, ends in DD with no bit error at
19.35 / 19.26 dB, and the adapt boundary matches the model over 26,188
clocks (17,779 tap loads, 17,779 tracker loads, 17,772 rotation loads and
17,556 error changes), so the blind and decision-directed errors, the
trackers, the back rotation, the tap store, the gradient and the history
compute in gates as in the RTL at P = 4. The three runs took 78, 58 and
41 s on the libraries of the smoke test. On the earlier RTL only the
first piece had been run in this case (57 minutes with one compile job,
2.4 GB).

For zm_sync the library build time and the peak memory were not
recorded. The whole top level as one netlist has not been run.

Coverage
--------

Every simulation of ``make test`` and ``make test-p64`` records Verilator
line and branch coverage of the RTL and the hit counts of the ``cover
property`` statements of the bound checkers when you set ``ZM_COVERAGE=1``.
CI sets it, so the coverage builds are the test builds and no test runs
twice. ``make coverage`` then merges every ``coverage.dat`` under
``build/sim`` with ``verilator_coverage``, counts the lines and branches of
the ``.v`` files under ``rtl/`` per unit, and lists each line, branch and
cover property that no run reached in ``build/coverage/missed.txt``. A
point counts as hit when any run reached it. Only the builds at the main
build's P = 8 (every unit and the top level) and the builds of modules
without a P (the FFT wrappers, the common modules) carry the counters,
because counters double the build time of a unit. The builds of the other
sizes run the same lines with other widths and are not counted, so a line
that only another size elaborates is no point at all.

The target is 90 % of the lines and of the branches, and every cover
property hit. ``make coverage`` fails below it, and also when no coverage
data is found or a line of the merged data cannot be parsed. The option
``--known-below`` reports a shortfall without failing, for a run whose
shortfall is a listed known issue. The last CI run reached 98.0 % of the
lines (5,192 of 5,297) and 97.7 % of the branches (6,020 of 6,159), with
every unit at 89 % or more and all eight cover properties hit, so CI runs
the report without it. zm_mimo is the lowest (182 of 204 lines), because
the functions that form its low-pass start taps are called only by
builds above P = 8, and Verilator still counts their lines in the P = 8
build. Verilator (``--coverage-line``)
counts the lines and branches of procedural code and the arms of conditional
expressions, so a continuous assignment without a condition
is not a point of its own.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one path (with an
optional line span) and its reason per row. A row without a reason stops
the report.

=========================== =====================================================
Excluded                    Reason
=========================== =====================================================
``rtl/common/macros``       simulation models of the platform's RAM macros,
                            replaced by the macros themselves in a layout
=========================== =====================================================

Continuous integration
----------------------

``.ci/run`` runs every CI step on a clean clone and sizes its parallelism
from ``nproc``. The test step gets one pytest worker per core. The other
steps keep few cores busy for most of their run, so they start in the
background beside it and fill the cores that it leaves idle while builds
compile and its last cases run. Coverage runs last, because it reads the
results of the test step.

============ ======================================= ==========================================
Step         Command                                 Parallelism
============ ======================================= ==========================================
test         ``ZM_COVERAGE=1 make test``             ``nproc`` workers, two compile jobs a
                                                     build from 4 cores up (``ZM_BUILD_JOBS``),
                                                     four for the top levels
lint         ``make -j <nproc> lint``                one rule per tool and build, alone and with
                                                     the bound checkers, the default build last,
                                                     once 10 GB are available, its two
                                                     Verilator runs one after the other
test-p64-top ``make test-p64-top``                   two cases, its build on four compile jobs,
                                                     started when lint ends and 10 GB are
                                                     available (both verilations peak near 8 GB)
elab         ``make -j 2 elab``                      one rule per build and one per unit for
                                                     its registered outputs
formal       ``make formal``                         one proof at a time
mutants      ``make mutants JOBS=<nproc/2>``         half the cores, at least one job
coverage     ``make coverage``                       after every other step
============ ======================================= ==========================================

The test step hands out the first case of each long build first, longest
build first, then the cases that need no build, then the longest cases
(``dv/tests/conftest.py``), so no long case is left to run alone at the
end. Tests that ask for the same top level, parameters and arguments share
one Verilator build, and ccache (in ``build/ccache``, held to 2 GB)
compiles the Verilator run-time library once per set of flags. A finished
build keeps its simulator and drops its C++ sources, objects and
precompiled headers, which are about ten times the simulator's size.

Two sets of cases run outside CI, each from its own make target, to lower
the CPU time of CI:

=================================== ==================== ==========================================
Cases                               Target               Why they are left out
=================================== ==================== ==========================================
``test_cdeq[64-*]`` (two cases)     ``make test-p64``    the P=64 zm_cdeq build serves only these
                                                         two cases, and the P=64 top-level smoke
                                                         test replays zm_cdeq bit for bit at P=64
``test_top_smoke[small, mid]``      ``make test-sizes``  each top level serves one case, and the
                                                         two builds and runs took 1,070 s of CPU
                                                         with coverage on
=================================== ==================== ==========================================

``test_top_accuracy_small`` runs in CI and so builds the small top level
there, which took 181 and 221 s of CPU in two builds on two compile jobs,
and its run took 9 to 14 s of CPU.

Memory and disk set the limits of the parallel steps as much as the cores
do. With the default build's lint beside the first builds of the test
step, an 8-core machine with 24 GB once ran out of memory, so the two
verilations that peak near 8 GB wait until 10 GB are available (for at
most 900 s). ``.ci/run`` prints the free disk space at its start, the
largest memory in use on the machine during the run, and the size of
``build/`` at its end.

Every simulator build and run, a mutant's included, appends its wall and
CPU time to ``build/sim/times.txt``. At the end ``.ci/run`` prints the wall
time and the CPU time of every step, the 15 builds and runs with the most
CPU, and the CPU time of all steps together. The CPU time divided by the
cores of a smaller machine is a lower bound of its wall time there.

The CPU figures below were measured on a shared 8-core machine, one step
at a time, each under ``/usr/bin/time``. The test step ran without ccache,
so each of its 55 builds also compiled the Verilator run-time library
(about 20 s of CPU, which ccache serves in CI).

=========== ======== ========= ==============================================================
Step        CPU (s)  Wall (s)  Where the CPU goes
=========== ======== ========= ==============================================================
test        8,023    3,862     builds 4,614 (zm_top P=16 651, P=8 564, P=4 222), runs 3,017
                               (the 62 P=8 top-level cases 2,459), pytest 406
test-p64    253      154       the P=64 zm_cdeq build 246, without coverage, with ccache
test-sizes  185      129       the two cases on their existing coverage builds
elab-small  118      100       ``check`` 46 %, ``opt_clean`` 23 %
=========== ======== ========= ==============================================================

The test step was measured with ``ZM_COVERAGE=1 ZM_BUILD_JOBS=1 make test
JOBS=3`` before the two sets above left CI, test-p64 with ``make test-p64
P64_JOBS=1``, test-sizes with ``ZM_COVERAGE=1 make test-sizes`` and
elab-small with ``make elab-small``, each under ``/usr/bin/time``.

Measured runs
~~~~~~~~~~~~~

The last run, on a clean clone of commit ``70b3d4a`` with an empty HOME
and 8 cores on an otherwise idle machine, passed 569 checks with 0
failures in 2,736 s of wall time, with 16,278 s of CPU (test 9,690 s,
P=64 top level 2,057 s, mutants 1,765 s, lint 1,453 s, elab 1,073 s,
formal 198 s), at most 16.3 GB in use. The machine was slower than in the
run below, by about as much in every step, the proofs included: ``make
speed`` on the same clone right after it gave 1,427 beats per process
second for the whole bench and 1,903 for the simulator alone, against
3,177 and more before, although the P = 8 build that it simulates is the
same RTL as before (the ``keep`` copies added since exist only above
P = 8). Its CPU figures therefore do not compare with the run below, and
on two cores of such a machine CI would take at least 136 minutes.

The run before, on a clean clone of commit ``d2c9f3b`` with an empty HOME
and 8 cores on an otherwise idle machine, passed 569 checks with 0
failures in 1,593 s of wall time, with 8,857 s of CPU (test 5,288 s,
P=64 top level 1,077 s, lint 902 s, mutants 866 s, elab 607 s, formal
95 s). The test step ran 585 cases, 23 of them expected failures or
skipped, and at most 15.1 GB was in use on the machine. Coverage came to
98.1 % of lines and 97.8 % of branches with 8 of 8 cover properties hit,
and 31 of 31 mutants were killed. The earlier run on ``8779774``, beside a
zm_adapt synthesis at P = 64, took 2,037 s and 11,004 s of CPU. No
two-core run was made of either commit.

An earlier run, on 8 cores, passed 421 checks in 2,500 s of wall time
with 17,176 s of CPU on a machine that was slower than in the runs below
(``make speed`` on the former commit beside it gave 1,174 beats per process
second against 3,177), so its CPU figures do not compare.

The last run of ``.ci/run`` restricted to two cores was made on a clean
clone of commit ``05a8e1e`` with an empty HOME, under ``taskset -c 0,1``,
while other jobs kept the machine's six other cores busy. 402 checks
passed and none failed, in 4,622 s (77 minutes) of wall time. The test
step ran 413 cases, 17 of them expected failures or skipped.

============ ============ ==========================================
Step         CPU time     Wall time
============ ============ ==========================================
test         5,499 s      4,612 s for 413 cases
test-p64-top 1,456 s      3,164 s, beside the test step after lint
lint         623 s        1,637 s, beside the test step
elab         175 s        754 s
formal       78 s         341 s
mutants      973 s        1,298 s
coverage     --           10 s
============ ============ ==========================================

All steps together took 8,831 s of CPU. A two-core machine therefore
finishes inside the 120-minute limit, but the CPU is above the 7,200 s
(one hour on two cores) that CI aims at. At most 19.8 GB of memory was in
use on the whole machine, other jobs included, and ``build/`` held 2.3 GB
at the end.

The last run of ``.ci/run`` on 8 cores, on a clean clone of commit
``35e41ee`` with an empty HOME and a synthesis run on one core beside it,
passed 403 checks with none failed, in 1,858 s of wall time and 10,260 s
of CPU (test 6,222, test-p64-top 1,418, mutants 1,507, lint 773, elab 211,
formal 105), at most 14.7 GB in use. The same work takes more CPU time on
eight busy cores than on two, so the two-core figures above are the ones
that bound a two-core machine.

In the two-core run the simulator builds and runs took 7,636 s: the top-level builds
2,006 s (P = 64 1,379 s, P = 8 627 s), the unit builds 1,996 s (zm_cpr
at P = 16 and P = 8 248 and 245 s, zm_tr at P = 64 226 s), the mutant
builds 889 s, the 65 top-level runs 2,288 s and the unit runs 457 s.
``ResetMidTraffic`` (106 s), ``CaptureRawHost`` (87 s), ``AccuracyTarget``
and ``GapsInTrainingPilotCommit`` (81 s each) are the costliest cases.
``.ci/run`` prints the 15 builds and runs with the most CPU at its end.
The three cases of the adaptation options (``TapCentering``,
``LeakageInTracking`` and ``LongBlocks``) came after this run. Without
coverage counters on the loaded machine they took 95 to 104 s, 106 s and
69 to 89 s of CPU, so they add about 300 s to the CPU time of CI.

The run already had these cuts: coverage counters only in the builds at
P = 8 and in those without a P, Yosys elaboration of the main build only,
and the replay of every boundary in one blind case with the other blind
and short-reset cases replaying the units their feature drives. An
earlier run on 8 cores without them (commit ``002477f``, nothing beside
it) took 8,928 s of CPU and 1,496 s of wall time, so the cuts were about
offset by the load of the shared machine. The ways still open are a
cheaper replay of the unit models, the P = 64 top level at a lower C++
optimization and fewer top-level cases of one feature.

The seven top-level cases added after these runs (the frequency ramp, the
timing range edges, the sender beyond the range and the three cause-order
cases) took 45 to 90 s of CPU each and 503 s together, run two at a time
without coverage on a loaded machine. No CI run includes them yet.

Known issues in detail
----------------------

Each subsection below gives the measurements and the reason behind one
line of the known-issues list of the README. Known issues of the P = 64
build, synthesis, layout, the gate-level checks, the mutants, the proofs
and the CI time are described in their own sections.

Unit outputs through logic
~~~~~~~~~~~~~~~~~~~~~~~~~~

These unit outputs are still formed by logic after their last flop, and
``make elab`` leaves them out of its check (``PORTS_LATE_*`` in the
Makefile):

========== ======================================================= =========
Unit       Outputs                                                 Read by
========== ======================================================= =========
zm_adapt   ``ad_trk_re``, ``ad_trk_im``, ``ad_rot_re`` and          zm_mimo
           ``ad_rot_im`` (the two elements that carry the
           saturating negation of an accumulator view)
zm_adapt   ``ad_centroid`` (saturation of the moment and energy     zm_ctl
           sums)
========== ======================================================= =========

Each side of a path through one of these outputs is laid out against its
own 500 ps budget, so the two halves together, the wire between the
units and the skew between their trees are timed by no run. A register
after the logic would move each of these outputs by a clock. The
matrices must show the new values in the clock of their load, so the
negation would have to follow the accumulator update in the same stage.
The centroid fields must show the working set of clock c - 7, and at
NTAPS = 25 the squares and the sum tree fill all seven stages, so no
stage is free for the saturation.

Step sizes that lose lock
~~~~~~~~~~~~~~~~~~~~~~~~~

The step-size shifts of ``SH_MU`` accept 1 to 15, but not every value
holds lock. In 16QAM at 22 dB (seed 4201, on the ``TrackerStepUnder16qam``
channel, run outside the test suite) a commit of ``MU_TRK`` 4 or of
``MU_DD`` 4 or 5 loses lock within half a superframe, and ``MU_TRK`` 5
holds lock but lowers the output SNR from about 21 dB to 19.5 to 20.0 dB.
A faster tracker follows its noisy CMA gradient more closely, and the
spread of the tracker and rotation gains grows from 0.3 % at 8 and 0.5 %
at 6 to 1.7 % at 5 and 7 to 9 % at 4. The loss of lock with a faster DD
loop was not traced. The 50-commit run therefore draws the DD and tracker
shifts only at their reset value or slower.

At the reset ``MU_TRK`` of 6 the accuracy channel meets its target with
0.15 dB to spare on X (seed 8101). At ``MU_TRK`` 8 the same channel
restarts from DD on half-turn slips of the X phase estimate (run outside
the test suite), because from FOE entry only the tracker follows the
1 Mrad/s rotation. The blind 16QAM cases at 22 dB lose 0.3 to 0.5 dB of
output SNR in their first whole superframe at the reset of 6 against 8
(``Blind16qam`` 20.74 / 20.61 dB against 21.26 / 21.04 dB), because the
tracker gains spread more.

Phase-search lock count
~~~~~~~~~~~~~~~~~~~~~~~

zm_cpr locks only while both slip scores are at most
``CPR_CTRL.LOCK_SCORE``, and the equalizer leaves CMA only after that
lock (RDE and DD follow CPR). On the 16 dB slip channel at the reset
``CPR_CTRL.HALF`` of 8, seed 8304 entered CPR at 3.06 superframes and was
still there at 8.13, the end of a trace run outside ``make targets``,
because its X search kept changing quadrant every few pilots. The former
rule locked there on chance agreements, restarted from LOCKED nine pilots
later and locked at 5.94 superframes with the taps it kept. At ``HALF``
15 with the score check off the seed locks at 3.99 superframes, so the
interface specification gives that window and ``LOCK_SCORE`` 63 for a
16 dB link (see the cycle-slip runs). Only ``SEQ_TO_CPR`` (reset 0x2000,
about 1,000 superframes at P = 8) bounds such a stay. The acquisition
target at 18 dB is not affected (20 of 20, the same lock times as before).

Ideal FIR run on the accuracy channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The floor study on the accuracy channel (``test_float_floor[accuracy8101]``,
in ``make floor``) is an expected failure. Its run with the FIR at the
known channel reaches 17.34 / 16.94 dB against 17.26 / 17.30 dB with
every loop real, 0.36 dB below on Y, where the test allows 0.2 dB. That
run turns the known taps with the true SOP rotation on every beat but
leaves the tracker and rotation loops running at their reset step of
2^-6, so these two loops only add the noise of their CMA gradient to taps
that already follow the SOP. With tracker and rotation steps of 2^-8 the
same run reaches 17.62 / 17.68 dB, and with the tracker and rotation also
at the true SOP 17.65 / 17.70 dB (both run alone on seed 8101 outside the
test suite). The ideal run, not the receiver, is at fault, and the study
has not been changed to hold the two loops in that run.

Accuracy at P = 64
~~~~~~~~~~~~~~~~~~

``test_top_reset_accuracy_p64`` (``make targets``) runs the whole
accuracy channel, 1,000 ps/nm of either sign included, at the default
build on seeds 8500 to 8519, as a host starts the block: CD bank 1 and its
commit for superframe 0 are written before the first ADC beat, ``CTRL``
enables the sequencer and adaptation in the first clocks of traffic, every
other register stays at reset, and superframes count ADC beats from the
first beat. Each seed must enter LOCKED within four superframes, hold it
for two superframes more and reach the channel SNR less 1.2 dB and the
float receiver less 0.4 dB in the last whole output superframe. At most
one seed may miss the lock or its hold. ``test_top_reset_accuracy_p64_ci``
runs seed 8511 in CI. ``test_top_accuracy_p64`` and
``test_top_acquisition_p64_19_of_20`` (``make targets``) run the same
channel without CD, with the sequencer started after the CD commit, on
seeds 8111 to 8114 and 8400 to 8419.

=================================================== =====================================================
Run at P = 64 on the present RTL (``make targets``) Result
=================================================== =====================================================
``test_top_reset_accuracy_p64``                     met: 20 of 20 enter LOCKED at 3.75 to 3.81
                                                    superframes and hold it, output SNR 17.27 to
                                                    17.70 dB against 17.26 to 17.73 dB for the float
                                                    receiver, at most 0.39 dB below it (8511)
``test_top_acquisition_p64_19_of_20``               met: 19 of 20 enter LOCKED at 3.03 to 3.06
                                                    superframes and hold it. 8419 enters LOCKED at
                                                    3.06 superframes and restarts with cause EVM 64
                                                    beats later
``test_top_accuracy_p64``                           met on 8111, 8113 and 8114: LOCKED at 3.03 to 3.17
                                                    superframes, no restart, 17.55 / 17.55,
                                                    17.54 / 17.54 and 17.31 / 17.34 dB. Not met on
                                                    8112 (expected failure): LOCKED at 3.06
                                                    superframes, no restart, 16.83 / 16.67 dB, against
                                                    17.50 / 17.54 dB for the float receiver
=================================================== =====================================================

The 20 runs take 110 s of wall time with six at a time on one P = 64
build (about 30 s of simulation and 10 s of float receiver each).

From the first beat, the sequencer spends about 100 beats filling the
chain to zm_tr, whose aid measures over 32 blocks of four beats and hands
over to the PI loop, which sets ``tr_lock`` at 1.56 to 1.69 superframes.
CMA ends with it, just after a training has passed zm_sync, so zm_sync
finds the frame on the next training (FOE at 2.59 to 2.68 superframes),
zm_cpr resolves its quadrants on the training after that and RDE follows
at 3.61 to 3.68 superframes. The lock time on this channel is therefore
set by the trainings, and each of the last three steps waits for one.
Run outside the test suite with ``TR_CTRL.AID`` clear, ``tr_lock`` came at
1.06 superframes and seeds 8500 and 8501 entered LOCKED at 2.78 and 3.22
superframes. The aid stays on at reset, because at P = 64 the PI loop
alone pulls in only about 20 ppm.

Before the decision rule above P = 8 (zm_adapt specification, Modes),
the same 20 runs gave 17 of 20. 8505 entered LOCKED at 4.06 superframes
after its first DD blocks failed, with the Y output at 13.0 to 14.5 dB
in the eighths of a superframe after DD, and 8511 and 8518 restarted from
LOCKED with cause EVM at the end of the first 64-pilot block, at 15.1 to
15.8 dB on both outputs of 8518 there. The FIR then took its first
decisions in DD, 27 to 35 beats before LOCKED, and needs about 128 beats
to settle. With decisions from CPR on and the pilot references from RDE
on, all 20 locked at 3.75 to 3.78 superframes and held, at 17.28 to
17.70 dB. The pilot gate from DD on and the settling count of the
present rule (design review D2 and D3) left that unchanged. In CPR the
FIR has 120 to 210 beats of decisions before RDE on this channel, so the
settling count held no run back.

Seed 8419 of the channel without CD restarts on the present rule and did
not on the rule before it. Its outputs read about 16 dB in the first
superframe after LOCKED, and the pilot EVM per 16 pilots was 17 to 22 %
against the limit of 18.75 %, so a block of 64 pilots failed. Every unit
from zm_sync to zm_mon matched its model over that run (4,304 clocks). At
P = 64 the outputs reach about 17.5 dB only one to two superframes after
LOCKED, and the reset ``EVM_MAX`` leaves about 1.5 dB of margin in the
first of them. Seed 8112 dips in the same way: over four superframes
after the lock, outside the test suite, it reads 16.2 to 17.8 dB by
eighths of a superframe, and the superframe that the test measures falls
below 16.8 dB on Y. What sets these dips was not found.

The float receiver at P = 64 lost one polarization on this channel with
its former timing loop, whose gains per beat were those of P = 8, so that
it pulled in eight times more slowly in symbols and the phase still moved
after four superframes (seed 8111, 1,000 ps/nm: Y at 1 to 7 dB, 17.66 /
17.64 dB with the timing at its known value). With the gains scaled by P
it tracked, but with its FIR error moved to RDE after one superframe it
lost both outputs of 8504 and 8514. With RDE after two superframes it
reads 17.26 to 17.73 dB on seeds 8500 to 8519, and 17.47 to 17.72 dB on
seeds 8111 to 8130 without CD, where its former rules lost seed 8121.

The runs below were made on earlier rules, with the sequencer started
after the CD commit, on the channel without CD. Above P = 8 zm_adapt then
had the rotation rate path, whose sums take each gradient twice before
DD, the low-pass start taps and the doubled RDE step, and took its first
decisions in DD. Every seed left CMA at 1.25 to 1.52 superframes, and the
sequencer entered RDE at 2.89 superframes and DD 16 beats later on all but
one of them (8416 at 2.97 in one run).

=================================================== =====================================================
Run at P = 64 on earlier rules (``make targets``)   Result
=================================================== =====================================================
decisions from DD, ``test_top_accuracy_p64``        8111, 8113 and 8114 met: LOCKED at 3.06
                                                    superframes, no restart, 17.50 / 17.46,
                                                    17.46 / 17.45 and 17.37 / 17.52 dB. 8112 not met:
                                                    LOCKED at 3.06 superframes, no restart,
                                                    16.82 / 16.66 dB
decisions from DD,                                  18 of 20. The 18 enter LOCKED at 3.06 to 3.56
``test_top_acquisition_p64_19_of_20``               superframes and hold it. 8405 and 8418 enter
                                                    LOCKED at 3.06 and 3.18 superframes and restart
                                                    with cause EVM 64 beats later
RDE step not doubled                                the same on the four accuracy seeds (8112 at
                                                    16.83 / 16.68 dB). 18 of 20 acquisitions, 8413
                                                    and 8416 restart with cause EVM
RDE step not doubled, rate sums taking each         8112 restarts from LOCKED with cause EVM at the
gradient once                                       end of the first 64-pilot block. 18 of 20
                                                    acquisitions, 8407 restarts from LOCKED with
                                                    cause EVM and 8416 from DD with cause SLIP
=================================================== =====================================================

With the RDE step not doubled, seed 8416 read 14.5 / 13.4 dB in the
eighths of a superframe that hold the first 64-pilot block of LOCKED and
17.1 to 17.8 dB a superframe later, and the float receiver on 8416 read
16.0 / 16.7 dB in the first eighth after DD, against 16.9 / 17.3 dB with
the step doubled. With the rate sums taking each gradient once, the float
receiver on seeds 8112 and 8416 read 13.9 and 5.4 dB in the first eighth
after DD at the RTL's time, with each gradient twice 15.2 and 16.1 dB,
and four times 1.7 dB on 8416. Over seeds 8111 to 8130 the float receiver
of those rules read 17.48 to 17.77 dB on 19 seeds and lost seed 8121
(9.4 / 4.5 dB), which read 17.4 to 17.6 dB with either of the two rules
undone.

The zm_adapt model weights the rate sums by 2 before DD and doubles the
RDE step above P = 8, as the adapt runs above did. It now also clamps
the sums at VMAX, weights them by 1 with ``TRK_EN`` low and restarts on
the start row of the active count, which the adapt runs above did not.
``test_unit_against_model[adapt-mid]`` (P = 16) compares zm_adapt with
it over 2400 clocks while the sequencer state steps from CMA to LOCKED
and back, on every other round through IDLE with beats in flight,
``TRK_EN`` turns over, ``ROT_EN`` or ``ADAPT_EN`` drops for single
clocks, and active counts of 3 and 5 are each followed by a restart. Its
last 790 clocks have coherent inputs that drive the rate sums to VMAX
and then reverse the gradient. It passes. With the clamp, the weight
rule or the restart row undone in the RTL, one at a time, it fails (the
clamp through ``a_rate_clamp``).

Before the rules above P = 8, no seed of ``test_top_accuracy_p64``
entered LOCKED within four superframes. zm_adapt steps every loop once
per beat on the mean gradient of 16 lanes, so at P = 64 a loop moves
eight times less per symbol than at P = 8. The runs below were made outside the test suite on seeds 8111
and 8112, with one channel condition removed or ``SH_MU`` committed with
the format:

=================================================== =====================================================
Run at P = 64                                       Result
=================================================== =====================================================
no SOP rotation                                     LOCKED at 3.04 superframes on both, no restart,
                                                    16.73 / 16.86 and 16.79 / 16.83 dB
no DGD                                              LOCKED at 3.61 and 3.04 superframes, then a restart
                                                    (EVM on 8111, frame on 8112)
no laser linewidth (8111)                           stays in CPR
``SH_MU`` 0x5575, 0x4464 or 0x3353 (every step      no lock within four superframes, at 0x3353 not
two, four or eight times larger)                    even past CMA
``SH_MU`` 0x5686 or 0x3686 (tracker step twice      no lock within four superframes, except 8112 at
or eight times larger), 0x5586 (tracker and DD      0x5686, LOCKED at 3.98 and restarted on the EVM
step twice larger)
=================================================== =====================================================

The float receiver with the same rules missed at P = 64 as well, so the
algorithm, not the RTL, fell short there, and the rate path and the
low-pass start taps were chosen from the float study below.
``test_float_accuracy_p64`` (in CI) runs the float receiver with these
rules on seeds 8111 to 8114 of the channel of ``test_top_accuracy_p64``
and requires 16.8 dB on both outputs. With the present rules, RDE after
two superframes and the timing gains scaled by P, it reads
17.57 / 17.52, 17.50 / 17.54, 17.57 / 17.53 and 17.70 / 17.72 dB. With
RDE after one superframe and the timing gains of P = 8, on seeds 8111 to
8130, outside the test suite, it read 17.48 to 17.77 dB
on both outputs of 19 seeds and lost the track on 8121 (9.42 / 4.49 dB,
BER 8.6e-2). On 8121 it read 17.60 / 17.56 dB with the rate weight 1
throughout, 17.57 / 17.38 dB with the RDE step not doubled and
17.61 / 17.62 dB with neither change, so the two rules added after the
study lose that seed together. The
study ran before the rate sums took each gradient twice before DD and
before the RDE step was doubled. It ran
``float_rx.measure_blind`` over eight superframes, with its RDE change at
256 beats and its frame search at 512 beats, so that it enters DD at
about the time of the RTL, and measured the superframes from two after
the frame search on:

=================================================== =====================================================
Float receiver at P = 64                            Output SNR X / Y, seeds 8111 and 8112
=================================================== =====================================================
rules of the present RTL                            14.41 / 0.94 and 2.76 / 1.82 dB, track lost
every step eight times larger (the step per symbol  track lost, the taps diverge
of P = 8)
tracker and rotation at the true SOP                16.85 / 16.80 and 16.77 / 16.82 dB
tracker and rotation steps twice larger, on all 64  16.01 / 15.98 and 16.00 / 15.95 dB
lanes
rate path only                                      16.68 / 16.63 and 16.60 / 16.66 dB
low-pass start taps only                            16.29 / 13.65 dB, and track lost on 8112
rate path and low-pass start taps                   17.60 / 17.54 and 17.56 / 17.59 dB, 17.47 to 17.72 dB
                                                    on every output of seeds 8111 to 8122
P = 8, RDE change and search at 1024 beats          17.56 / 17.54 and 17.59 / 17.55 dB, the same as
                                                    before (the rules of P = 8 are unchanged)
=================================================== =====================================================

The polarization loops fell short first. At P = 64 they step once per
64-symbol beat over the same delay in clocks as at P = 8, and a first-order
rotation loop that is stable over that delay lags a 1 Mrad/s rotation. The
rate path removes the lag. The FIR then limits, because from a unit tap it
learns to stop the noise above the signal band only slowly. A FIR leakage
of 2^-12 in place of the low-pass taps (with the rate path and the
polarization gradients on all 64 lanes) reached 16.9 to 17.3 dB on five
of seeds 8111 to 8116, which points to that cause, but lost track on 8115.
With the RDE change at 128 beats and the frame search at 256, one
superframe earlier, and six superframes in all, the new rules read 16.95
to 17.76 dB on 11 of seeds 8111 to 8122 over the two superframes measured.
On seed 8121 the Y output read 6.5 dB in the first of them and 17.54 dB
in the next, so an early DD entry can still cost a superframe.
Larger FIR steps are not stable over the loop delays. Twice the CMA step
lost the signal, and twice the decision step cost about 2 dB even with
the rotation stage at the true SOP. With 1,000 ps/nm of CD the float
receiver of that study lost the Y output on seeds 8111 and 8112, because
its timing loop with the gains of P = 8 still moved (see above), while
P = 8 and P = 16 tracked.

At the mid build (P = 16, 7 taps) the low-pass start taps are worth
about 0.25 dB in the float receiver. Over eight superframes, with the RDE
change at 512 beats and the frame search at 1024, it reads 17.40 / 17.59
and 17.53 / 17.39 dB on seeds 8111 and 8112 with them, and 17.15 / 17.35
and 17.28 / 17.17 dB from the unit tap.

Float receiver timing and modes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The float receiver of the accuracy bound follows the zm_ingress and
zm_adapt rules at their reset settings, in floating point. Each of its
adaptive loops uses an update from a fixed number of output beats after the
beat whose error it carries: 15 for the tracker, 35 for the rotation
stage, 27 for the blind FIR and 58 for the decision-directed FIR. These are
the zm_adapt loop latencies at P = 8 (10, 17, 15 and 46 clocks) plus the
zm_mimo stages from where the set is used to the output, and the float
receiver uses the same beat counts at every P. They also hold at P = 64,
where zm_mimo has the same look-ahead (D = 2) and zm_cpr the same 22
clocks to its pre-hold outputs, but at P = 4 and P = 16 the RTL differs
by one or two clocks, so the bound there is approximate. Below eight
lanes the float receiver scales every step by the lanes over eight, as
zm_adapt does. Above P = 8 it starts the FIR from the low-pass taps,
doubles the RDE step and adds the rate path to the rotation steps, with
each step counted twice in the sum before DD, as the zm_adapt
specification gives them, and with the sum of every earlier step where
the specification leaves out the last five beats. Its decision error takes the known symbol on
pilots only and decides training symbols like data, as zm_adapt does. It
changes the FIR error from CMA to RDE at a fixed beat and to the decision
error on its own frame search rather than by the sequencer, and it has
no tap centering, no error saturation and no clamp on the rate sum. Its
tracker always runs, so its rate weight before DD is always 2. It reads
the pilot references from its first decision on, where zm_adapt above
P = 8 decides the pilots like data until DD. At P = 64 the accuracy runs
move its FIR error to RDE after two superframes and search the frame
after two, so it takes decisions from about 3.0 superframes, where the
RTL enters CPR at 2.8 to 3.1.

Its timing loop is a Godard detector with a PI loop per beat, not the
zm_tr loop. Above P = 8 it scales its gains per beat by P / 8
(proportional) and (P / 8)^2 (integral), so that it pulls in as fast in
symbols as at P = 8, as zm_tr does with its loop of 512 samples at every
P.

Half turn at a reference
~~~~~~~~~~~~~~~~~~~~~~~~

A reference error of two quarter turns while locked still clears the lock
of zm_cpr, and zm_mon restarts the sequencer from LOCKED with cause SLIP,
although the rotation at the reference is known. Only the places of the
two quarter-turn slips between the references are not. On seed 8301 at
the reset ``CPR_CTRL.HALF`` of 8 one half turn came 30.1 superframes after
the first LOCKED, and the restart cost 3.88 superframes to the next
LOCKED, where a correction at the reference would have lost at most the
64 + P symbols of one pilot interval on one polarization. The only other
half turn seen followed the false lock of the former lock rule (seed
8304), where a correction would have kept the lock on an X output that
changed quadrant every four to five pilots. At the 16 dB settings
(``HALF`` 15, ``LOCK_SCORE`` 63) no half turn came after the first LOCKED
in the 4 x 10^6 symbols of the slip runs, so the restart rule never acted
there and was kept. A correction needs zm_mon to count the half turn without a
loss-of-lock cause and the sequencer table to change with it, and a
corrected half turn still counts against the cycle-slip target.

Targets outside CI
~~~~~~~~~~~~~~~~~~

The acquisition target is met (19 of 20), but seed 8200 enters LOCKED at
beat 8197, 5 beats past the bound of 8,192, and seed 8211 at 3.97
superframes. DD waits for its first pilot EVM result, a block of eight
pilots. DD entry is at 3.94 superframes on seed 8200, and its first
block did not pass, so it waited for a second one. The 128-symbol cpr
hold delays every LOCKED by 8 clocks at P = 8, which took seed 8200 from
3 beats inside the bound to 5 beats past it. The acquisition and
cycle-slip targets run from ``make targets``, outside CI, because 20
acquisitions and four 10^6-symbol runs do not fit the CI time. In
``make test`` they show as skipped. ``test_top_reconfig[RandomCommits]``
runs there too, because it takes about 16 minutes.

Short EVM blocks in DD
~~~~~~~~~~~~~~~~~~~~~~

DD is left for LOCKED only after a pilot EVM result under the limit, and
a block in DD is eight pilots so that this result comes soon after the
DD entry. Just after the entry such a block often does not pass. In the
20 acquisition runs, seeds 8200 and 8208 waited for one more block and
seed 8209 for two, and in the cycle-slip runs at 16 dB (``EVM_MAX``
25 %), seeds 8301 and 8302 waited for one more and 8303 for two. Each
block costs 64 beats at P = 8, which brings seed 8200 to 5 beats past
the acquisition bound. On a link within about 3 dB of the limit's SNR, an
eight-pilot block can also pass by chance and the first full block in
LOCKED then restarts the sequencer with cause EVM (the interface
specification, Settings for the link, gives the computed rates). Neither
a longer first block nor a wait for more than one result was run.

Symbol errors under random commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reconfiguration target is not met
(``test_top_reconfig[RandomCommits]``, an expected failure, in
``make targets``). The 50 commits hold lock and every boundary is
bit-exact, but 3 symbol errors fall in 51 output superframes. All three
are in 16QAM superframes, 570 symbols or more from any commit, at 20.6 to
21.0 dB output SNR, where white noise alone gives 0.03 to 0.06 symbol
errors in each of those superframes and 1.36 over the 19 whole 16QAM
superframes of the run.

Run outside the test suite on the same 22 dB channel and seed in 16QAM,
the blind float receiver reaches 20.41 / 20.30 dB and makes 2 bit errors
in 3 superframes, so the target of no symbol error at 22 dB is limited by
noise at the present implementation loss, not by the commits. The error
tails at the cpr output match a Gaussian to 4 sigma (88 errors beyond
4 sigma per dimension against 77). The DD and tracker shifts are drawn
only at their reset value or slower (DD 8 to 12, tracker 6 to 10),
because faster ones lose lock in 16QAM (see Step sizes that lose lock).
The CMA and RDE step shifts have no effect in LOCKED, so for them only the
token and ``ACT_MU`` are checked.

Errors before a tracker step commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_top_reconfig[TrackerStepUnder16qam]`` is an expected failure. Its
commit of ``MU_TRK`` from 6 to 7 keeps lock and is followed by 0 symbol
errors in 3 output superframes, but the first whole output superframe,
before the commit, has 2 symbol errors on Y at 20.71 / 20.60 dB, where
white noise gives 0.07.

Output SNR with blocks of four beats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_top_blind[LongBlocks]`` is an expected failure. With
``ADAPT_CTRL.BLOCK`` 2 from reset, 16QAM at 22 dB on the metro channel
(seed 3401) locks after 2.03 superframes with no restart, the FIR writes
once every four beats in CMA, RDE, DD and LOCKED, zm_mimo and zm_adapt
match their models on every clock, and the first whole output superframe
has no bit error. Its output SNR is 20.50 / 20.48 dB, 1.50 / 1.52 dB below
the channel, where the blind cases allow 1.5 dB. The same seed and channel
with one-beat blocks reached 20.72 / 20.67 dB in a run outside the test
suite, made while zm_adapt still took training references, and
``ADAPT_ERR.POWER`` at the end was 44 against 38. Because the unit
matches its model, the loss comes from the update rule, which steps once
per block on the block mean, so a block of four beats moves the taps a
quarter as far per beat. Whether the gap closes in later superframes was
not measured.

Centering driven by written taps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_top_blind[TapCentering]`` starts from taps written six taps off
centre, because no channel condition of the testbench moves the FIR energy
(see Equalization and adaptation). Centering of energy that walks during
CMA, as a drifting sampling clock outside the timing loop would cause, is
run in no test. The unit test checks one shift of written taps
(``centering_shift`` of ``test_adapt_update_rules``).

Bit-error bound in 16QAM
~~~~~~~~~~~~~~~~~~~~~~~~

In 16QAM at 20 dB the acquisition tests bound the bit errors by the
white-noise count at the float receiver's SNR rather than requiring zero,
because a few symbol errors per superframe are expected from noise alone
there. QPSK cases require zero bit errors.

Fixed taps across a frequency sign change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fixed taps serve only the band that the carrier offset moves the signal
to. Taps computed for +0.24 Rs leave 2.3 dB SINR once the offset turns to
-0.24 Rs (float figure, 15 taps, 20 dB), and with them the pilots at the
foe output fall to 2 to 4 dB SNR, so the foe lock count cannot fill and
the sequencer stays in FOE. ``test_top_directed[FrequencySignChange]``
therefore writes one MMSE tap set for both signs, which leaves 18.0 dB at
either. Its cpr pilots reach 16.8 % RMS error per 64 pilots, close to the
reset ``MON_LOL.EVM_MAX`` of 18.75 %.

At the band edge the cubic interpolator of zm_tr also attenuates the
signal by an amount that depends on the timing phase, which fixed taps do
not undo. Before the reset ``RC`` became 6, ``FrequencyEdgeUp`` failed on
the pilot EVM (15 to 21 % RMS error per 32 pilots), and it passes now at
10.7 to 15.3 %. With the adaptation on, the equalizer takes up both
effects.

In both sign-change cases the turn costs one restart with cause SLIP. In
the fixed-tap run the training of the superframe in which the turn
arrives still carries +0.24 Rs (its update moves F by 1.4e-6 Rs), and the
pilots after it reach zm_cpr at a residual of 0.48 Rs until the next
training. A reference with a half-turn error then restarts the sequencer
at FRAME, and FOE starts 8 clocks after the coarse estimate of the next
training (-0.2402 Rs).

Distance precision of the phase search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cpr distance lanes rotate the 12-bit symbol by 12-bit table values
before they slice it. A rotation of a symbol and table rounded to fewer
bits was tried in the float receiver only, over eight superframes of 16QAM
at P = 8 on the accuracy channel (a script outside the repository).

====================== ===================================== =====================================
Distance rule          18 dB, seed 8101 (SNR X / Y, errors)  16 dB, seed 8102 (SNR X / Y, errors)
====================== ===================================== =====================================
float                  17.10 / 16.70 dB, 343                 15.44 / 15.10 dB, 1,805
12 bits (the RTL rule) 17.10 / 16.70 dB, 344                 15.44 / 15.10 dB, 1,790
8-bit symbol and table 17.02 / 17.14 dB, 303                 15.43 / 14.92 dB, 1,828
7-bit symbol and table 17.10 / 16.69 dB, 351                 15.44 / 14.93 dB, 1,832
====================== ===================================== =====================================

The errors are data symbol errors, not slips, and no 10^6-symbol slip run
was made. Because Y loses 0.18 dB at 16 dB with either shorter rule, the
specification, the models and the RTL keep the 12-bit rotation. The
distance path was made smaller without a change of function instead, by
sharing the rotation products of mirror test phases (see Results of the
main build).

Place of the interpolator slip
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interpolator slip of
``test_top_directed[InterpolatorSlipOnBlockBoundary]`` lands on the first
beat of a timing block (512 samples), but its place in the frame is not
chosen by the test. After the timing aid hands over, the synthesizer word
can swing by several tens of ppm for about 40 blocks while the
recentering term takes over the phase preset.

Cause order with long gaps
~~~~~~~~~~~~~~~~~~~~~~~~~~

The three rules of when restart causes are decided that the interface
specification draws from the zm_mon specification now run at the top
level (``test_top_causes``, see Restarts and recovery). These are a dead
input between gaps of 1 to 12 clocks, a weak input that is not dead over
sample lanes 0 to 3, and a slip while a frame miss is counted.

The specification states the order of the dead input cause only while
four dead beats arrive well within the chain latency to zm_cpr (about 115
clocks at P = 8). One run outside the test suite, with 60 clocks of
``adc_valid`` low before every beat (four dead beats over 183 clocks),
also restarted with LOS from LOCKED, ``LOS_DEAD`` five clocks after the
fourth dead beat and WAIT two clocks later, with no loss-of-lock cause
before it. The order for such gaps is neither specified nor in the
suite.

Loss-of-lock EVM limit at low SNR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the reset ``MON_LOL.EVM_MAX`` (18.75 %) the sequencer cannot reach
LOCKED below about 14.5 dB pilot SNR. The host must raise it for low-SNR
links, as ``test_top_mon[TrainingBer]`` does.

Word-path compensation
~~~~~~~~~~~~~~~~~~~~~~

The timing loop compensates the word path with ``TR_PATH``, whose reset is
the word path of the top level at each P (172, 116, 92 and 84 clocks at
P = 4, 8, 16 and 64; at P = 64 that is 26 loop blocks). The phase that the
words in flight have yet to produce is added to the interpolator offset.
The compensation is exact only when ``TR_PATH`` matches the path. With the
reset value at P = 64 and a word that acts on the next beat, the loop is
no better than without compensation, and gaps in ``cd_valid`` make the
blocks longer than the path assumes. The unit tests that answer each word
on the next beat set ``TR_PATH`` to 0, which is the loop without
compensation.

The reset ``TR_CTRL.RC`` is 6 at every P, and the P = 64 build resets
``ACQ`` to 1 (``TR_CTRL`` 0x2010_3633, and 0x2010_3613 at P = 64). A wider
gear was not measured with the compensation. The compensation does not
make the loop fully independent of the path. For paths much longer than
the top level's, the phase swing after lock grows with the path (seen in
model runs at P = 16 with 220 and 250 clocks, not covered by a test),
though it stays well below that of the loop without compensation.

Synthesizer word in the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The synthesizer model of the testbench applies a word two blocks after its
strobe, but the ADC driver makes beats eight at a time, so a word can
reach the samples up to eight beats later. At P = 64 that is two blocks
past the synthesizer's share of the word path that zm_tr is set for. The
unit tests of the word path do not include these eight beats.

Frequency aid at low SNR
~~~~~~~~~~~~~~~~~~~~~~~~

When the SNR is too low for the foe lock count to fill, the frequency aid
stays on and the frequency word jitters by about 1e-4 Rs at P = 16.

Simulation speed in CI
~~~~~~~~~~~~~~~~~~~~~~

``test_top_speed[SpeedFull]`` is an expected failure in CI only. With the
coverage counters on and seven other workers beside it, the whole bench
measured 1,707 beats per process second in an earlier CI run, below the
budget of 2,000, and passed in the last one. ``make speed`` measures the
bench without coverage (3,177 to 3,228).

Recorder sampling edge
~~~~~~~~~~~~~~~~~~~~~~

The recorder samples on the falling edge, so an input changed in the first
half of a clock (the asynchronous reset in
``test_top_traffic[ResetMidTraffic]``) shows in that clock's record.

Regressor lane overlap
~~~~~~~~~~~~~~~~~~~~~~

zm_adapt relies on the overlap of the regressor lanes of zm_mimo (lane k
at sample n equals lane k-1 at sample n-2). A regressor bus without it
gives wrong FIR gradients. The specification says so.

Coarse frame search margin
~~~~~~~~~~~~~~~~~~~~~~~~~~

zm_sync searches on three-bit differential codes (8 trees of 63 terms per
candidate lane, 32,256 adders of 5 to 9 bits at P = 64) and forms the
full-precision sum only for the best pair peak of each beat. Against the
full-precision ratio of the former search, the coarse ratio is about 0.1
lower on the training at 10 dB (0.89) and reaches 0.53 on data windows, so
the training clears the threshold by 0.14 at 10 dB and the data windows
stay 0.22 below it. At P = 64 the 64 lanes are still 951,360 cells and the
correlator 99 % of zm_sync. The Y row shift corrects offsets of one or two
symbols only.

Monitor windows and capture depth
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At P = 64 the capture macros are used at half depth, because the platform
has no shallower macro. The SNR, EVM and BER windows are powers of two
superframes. The 16QAM training BER estimate reads about two thirds of the
data BER, because training symbols sit on the outer corners.

Timing aid
~~~~~~~~~~

The timing aid slows timing lock at P = 4 to 16 (about 100 blocks from
+/-200 ppm, against 17 without it). Clear ``TR_CTRL.AID`` where the PI
loop alone pulls in. After the handover the integral path can swing the
word by up to 80 ppm at P = 64 (measured before the reset ``RC`` became
6). Past the rails of the word the integrator and the word together take
up to about 890 ppm of drift. Beyond that the integrator is clamped too,
the loop is left with its proportional path, and it can lose the timing
phase without a slip flag. This limit follows from the formats and has
not been run. The model at 600 ppm (P = 8, run outside the test suite)
slipped once per symbol of drift past the rail with the phase held.

Frequency ramp rate by P
~~~~~~~~~~~~~~~~~~~~~~~~

``FrequencyRampThroughZero`` runs at P = 8 only. During the ramp the
lock count of zm_foe stays low, so the frequency aid runs, and the aid
removes 1/P of the residual per pilot. A ramp of r per pilot therefore
leaves a residual of about P x r, which the aid measures without wrapping
only below 1/128 Rs. At P = 8 that limit is 0.25 Rs a superframe, which
agrees with the runs with faster ramps (0.2 Rs a superframe followed, 0.4
Rs a superframe not). By the same rule the limit at P = 64 is 0.031 Rs a
superframe, close to the 0.025 Rs a superframe of the case. This was
found by reasoning and has not been run at P = 64.

Return from beyond the timing range
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``test_top_directed[TimingBeyondRange]`` the sender clock returns
from 500 ppm, 100 ppm past the rail of the synthesizer word, to +190 ppm
after 259 blocks. The integrator has run on past the rail by then, and it
takes about three superframes to unwind (the word reads +360 ppm a
quarter superframe after the return and +206 ppm after 2.84
superframes). The sequencer reaches CPR in that time and stays there
without ``cp_lock``. The case therefore sets the timeouts of FRAME to DD
to four superframes, and the CPR timeout restarts the sequencer at WAIT,
which returns the timing loop to reset, and it locks 5.93 superframes
after the return. With the reset timeouts of 1,024 superframes at P = 8
the sequencer would leave CPR only after that long. Why zm_cpr does not
lock while the word unwinds was not investigated.

Register header kept by hand
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sw/zm_regs.h`` is kept in step with ``rtl/include/zm_regs.vh`` by hand.
``test_regs_header`` checks that they agree.
