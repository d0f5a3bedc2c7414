Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later from the same two
documents. Each row gives the failing case they showed, its severity, the
fix now in the design, and the test or run that covers it. A test marked
as failing is listed in the README known issues.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - #
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - R1
     - The aligner sat after mimo, so at offset 3 (P=8) each DD error met a
       regressor three symbols off, and at P=64 the pilot lane fell outside
       the adaptation lanes three times in four.
     - high
     - Alignment moved to the mimo input window. The mimo output is frame
       aligned, and the adaptation lanes are the first lanes, lane 0
       included.
     - ``test_mimo_unit`` (``alignment_offsets``: every shift 0 to P-1 at
       P=8 against the reference) and ``test_top_blind[AlignmentOffset0]``
       to ``[AlignmentOffset7]`` (blind 16QAM lock and decision-directed
       convergence with the superframe on every lane offset at P=8). The
       pilot-lane check at P=64 is not yet written.
   * - R2
     - A swap found after the training that the coarse FOE used gave a
       random frequency estimate and a lost superframe.
     - high
     - The coarse statistic is the correlation sum with the matching
       reference. The row exchange lands on a marked beat, and the fine
       loop starts after the mark. The fine loop turns the Y pilot by
       quarters towards X, because the exchange can leave the outputs
       half a turn apart.
     - ``test_sync_unit`` (``swapped_outputs``), ``test_foe_unit``
       (``lock_with_opposite_polarizations``) and
       ``test_top_directed[SwappedPolarization]`` (lock after 2.79
       superframes, every boundary bit-exact).
   * - R3
     - A change of test-phase count mixed two phase grids in one window,
       and the estimate fell 13 to 35 degrees off.
     - high
     - Distances are always on the NPHASES grid, run-time counts are
       divisors with a stride, and a straddling window takes its argmin
       over the centre symbol's subset.
     - ``test_cpr_main[commit_count_and_format]`` (32, 16, 32, 16, 32
       phases and both formats, no symbol error) and
       ``test_top_reconfig[PhaseCountUnderTraffic]`` (32 to 16 and back
       under 16QAM traffic, cpr bit-exact across both switches, no symbol
       error near either switch). The 50-commit reconfiguration target is
       not yet written.
   * - R4
     - The CD bank selected by an armed commit could still be written, so
       cdeq switched to a half-stale bank.
     - high
     - Writes to both banks are refused from commit acceptance until the
       commit is done.
     - ``test_ctl_commit`` (``bank_lock``), ``test_cdeq`` (``window``)
       and ``test_top_reconfig[CdBankRefusal]`` (each bank written before,
       while armed, in flight and after done, refused words read back
       unchanged).
   * - R5
     - A rebase with a token in flight either lost the commit or broke its
       switch point.
     - high
     - An armed commit is checked again on a rebase. A token in flight is
       moved to the next aligned beat and flagged off-boundary.
     - ``test_ctl_commit`` (``rebase``), the ``zm_ctl_commit`` proof of
       ``make formal``, ``test_top_reconfig[CommitAcrossRebase]`` (armed
       commit checked again) and ``test_top_reconfig[TokenInFlightAcrossRebase]``
       (token in flight moved, OFFBOUND).
   * - R6
     - A slip at symbol 16,330 was found only at symbol 64 of the next
       superframe, after 54 rotated symbols had left.
     - medium
     - The cpr hold keeps 128 symbols, so the first pilot after the
       training corrects the slip while every symbol after the last pilot
       before it is still held. While locked, the training symbols are no
       references, because a corrupted training would turn those symbols
       before its check.
     - ``test_cpr_main[slips_corrected]``,
       ``test_cpr_main[corrupted_trainings_keep_data]`` and
       ``test_top_directed[QuarterTurnSlips]``.
   * - R7
     - With ``adc_valid`` held low nothing exited.
     - medium
     - LOS includes a no-beat watchdog counted in clocks, every sequencer
       state has a timeout in clocks, and an armed commit can be cancelled.
     - ``test_ctl_seq`` (``timeouts``, ``watchdog_and_los``), the
       ``zm_ctl_seq`` proof, and ``test_top_directed[LosValidLow]``
       (``adc_valid`` held low past the watchdog: cause LOS, interrupt,
       restart and relock).
   * - R8
     - A 64-clock DD loop at P=64 lags a 1 Mrad/s rotation by 0.20 rad.
     - high
     - A one-tap 2x2 tracker after the FIR, updated every beat, with its
       loop within 10 clocks.
     - The tracker update is built in zm_adapt, and the assertion
       ``a_trk_loop`` of ``zm_adapt_sva`` checks its 10-clock loop on every
       update. The tracker follows the CMA error in every mode.
       ``test_top_accuracy`` passes at the reset ``MU_TRK`` of 6 (LOCKED
       at 3.94 superframes, 16.95 / 17.12 dB). ``test_top_blind[SopAfterDgd]`` and
       ``[SopBeforeDgd]`` follow a 1 Mrad/s rotation at P=8. The P=64 accuracy run is
       not yet written.
   * - R9
     - The DD loop budget at P=8 was filled by the plan's own stages.
     - medium
     - The correlator works on a side copy, and the tag stage adds one
       clock to the main path.
     - Latencies are stated in each unit document. The DD loop is 46 clocks
       at P=8 (16 measured in ``test_adapt_bringup`` plus 30 stated for
       sync, foe and cpr), and ``a_dd_loop`` of ``zm_adapt_sva`` checks the
       64-clock bound in every top-level run that reaches DD.
   * - R10
     - P=4 with 7 taps cannot equalize 1,000 ps/nm.
     - medium
     - The builds pair P=4 with 25 taps and P=16 with 7 taps, and the cdeq
       document states the reach per P.
     - ``test_cdeq`` at P = 4, 8, 16 and 64, ``test_cpr_range`` on the
       small and mid builds, ``test_top_smoke[small]`` (P=4 at 300 ps/nm)
       and ``test_top_smoke[mid]`` (P=16 at 1,000 ps/nm).
   * - R11
     - Capture kept one beat in 16, too short for a training sequence.
     - medium
     - The capture buffer is banked 2P entries wide.
     - ``test_mon_unit`` at P = 8 (a raw record with random gaps and a
       symbol record, each compared entry by entry with the driven beats).
       ``test_top_mon[CaptureRawHost]`` compares a raw record with the
       driven ADC samples across random gaps at the top level.
   * - R12
     - A commit of 25 taps or 64 phases cannot apply on the default build.
     - medium
     - No change to the sizes. A commit value beyond the build maximum is
       refused with PSLVERR.
     - ``test_ctl_apb`` (``out_of_range``) on all four builds.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - #
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - S1
     - After a re-seed, Y's main tap sat two T/2 samples from X's, so Y's
       output was one symbol off X's and one alignment shift could not
       serve both. Frame search repeated forever.
     - high
     - sync measures the X and Y offsets separately and orders a Y row
       shift by whole symbols (``sy_yshift``), which adapt applies as a
       marked tap set before the alignment.
     - ``test_sync_unit`` (``y_one_symbol_late``), ``test_adapt_unit``
       (``row_operations``) and ``test_top_blind[YOutputLate]`` (recovered
       without a host write, net Y shift of one).
   * - S2
     - With the rotation on the receiver side of the DGD, a flat tracker
       after the FIR left crosstalk that cost about 5 dB at P=64.
     - high
     - A 2x2 rotation stage ahead of the FIR, with its own matrix swapped
       like the tracker's and readable over APB. Its update belongs to the
       adaptation.
     - ``test_mimo_unit`` (matrix loads and swaps against the
       reference). The rotation update is built in zm_adapt and runs in
       ``test_adapt_bringup``. ``test_top_blind[SopAfterDgd]`` and
       ``[SopBeforeDgd]`` (16QAM at 18 dB, 1 Mrad/s on either side of
       the DGD) lock after 3.05 superframes and hold lock at 17.4 and
       17.5 dB output SNR.
   * - S3
     - The interpolator offset never returned to zero, so at P=64 drift
       beyond 61 ppm slipped symbols.
     - medium
     - A slow integral term from the interpolator's total offset feeds the
       synthesizer word, so the offset's only resting point is zero.
     - ``test_tr_unit`` (``pull_in`` from -200 to +200 ppm at P=4, 8, 16
       and 64 with the frequency aid, ``recentering`` and ``ramp``).

Later changes
-------------

A later change of a port, a register or a loop's decision rule is listed
here in the same form, with the case that called for it. The 128-symbol
hold of zm_cpr (R6) was reviewed from the requirements and the
specification alone, and that review found T1 and T2. It found the hold
depth, the latencies at every P and the midpoint placement across the
training sound.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - #
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - I1
     - A sender at exactly +/-200 ppm needed the synthesizer word at its
       full scale. The 16-bit word railed there, the integrator ran on
       beyond the rail, and the recentering term, which is not applied
       beyond a rail, stopped returning the interpolator offset to zero
       (on 266 of 743 PI updates at +200 ppm, P=8).
     - medium
     - ``synth_freq`` widened to 17 bits with the same step of
       200 / 32768 ppm, so its rails sit at +/-400 ppm, twice the pull
       range. The integrator runs on to +/-800 ppm past the rails, and
       ``TR_FREQ`` shows the 17-bit word sign extended.
     - ``test_tr_unit`` (``edge_of_range`` at exactly +200 ppm at P=8 and
       -200 ppm at P=64: no word at a rail and the integrator inside the
       word range on every PI update, with all pull-in bounds;
       ``beyond_pull_range`` at 300 ppm; ``forced_slip`` 100 ppm past the
       rail), ``test_top_directed[PullInUp]``, ``[PullInDown]`` and
       ``[InterpolatorSlipOnBlockBoundary]``.
   * - L1
     - zm_cpr locked after two agreeing references in a row. On the 16 dB
       slip channel (seed 8304) the X reference error changed on 55 of 240
       references during CPR, so two agreements came by chance two pilots
       after the quadrant report. LOCKED followed at 3.99 superframes and a
       half-turn error nine pilots later restarted the sequencer from
       LOCKED (cause SLIP).
     - high
     - Each polarization keeps a slip score that rises by 8 at every change
       of the reference error and falls by 1 at every steady reference. The
       unit locks only while both scores are at most
       ``CPR_CTRL.LOCK_SCORE`` (reset 24), so a steady output still locks
       two references after its quadrant report. An output that keeps
       slipping stays in CPR instead, so a 16 dB link takes
       ``CPR_CTRL.HALF`` 15 with the check off (``LOCK_SCORE`` 63), where
       the blind equalizer can leave one polarization slipping until DD.
     - ``test_cpr`` (``lock_after_steady_references`` and the bit-exact
       cases), ``test_top_cycle_slips`` and
       ``test_top_acquisition_19_of_20`` in ``make targets``.
   * - T1
     - A training of random corners while in DD or LOCKED. zm_adapt took
       the reference symbol of every training lane as its decision-directed
       target, and the received corners are uncorrelated with it, so the
       eight training beats at P=8 stepped every filter towards a smaller
       output within one loop delay. On the blind 16QAM link at 20 dB the
       data of the superframe were wrong from its seventh block on.
     - high
     - Training lanes are decided like data, and only lane 0 of a pilot
       beat takes its reference.
     - ``test_adapt_update_rules`` (``fir_decision_update``: a training
       beat whose references oppose every decision) and
       ``test_top_causes_blind[CorruptedTraining16qamSeed6321]`` (2 / 1
       wrong data symbols in the superframe of the training, 2 / 1 with it
       intact), with seed 6322 in ``make targets``.
   * - T2
     - A quarter-turn slip between the last pilot of a superframe and its
       training. zm_cpr corrects it at the first pilot after the training,
       so every training symbol reached zm_adapt a quarter turn off its
       reference, and the references turned the taps: 108 wrong data
       symbols of Y after the training on seed 6321 and a restart with
       cause EVM from LOCKED on seed 6322.
     - high
     - The decision of T1 follows the turned symbols.
     - ``test_top_causes_blind[SlipBeforeTraining16qamSeed6321]`` (no
       restart, 0 / 3 wrong data symbols after the training), with seed
       6322 in ``make targets``.
   * - T3
     - A training of random corners while in DD or LOCKED. zm_demap added
       the error power of every training beat to its noise estimate, which
       grew about 30 times for that block in 16QAM, so the inner-level LLRs
       of the next block rounded to zero. With T1 in place, seed 6321 still
       had 2,792 / 2,670 wrong data symbols in blocks 60 to 123.
     - high
     - The noise estimate takes the pilots alone, as the loss-of-lock check
       of zm_mon does.
     - ``test_model_demap::test_training_leaves_the_noise_estimate``,
       ``test_top_causes_blind[CorruptedTraining16qamSeed6321]`` and
       ``[CorruptedTraining16qamSeed6322]``.

Review of the P = 64 adaptation rules
-------------------------------------

The rate path and the low-pass start taps of zm_adapt were reviewed from
the requirements and the zm_adapt and zm_mimo specifications.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - #
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - A1
     - Above P = 8 with ``ADAPT_CTRL.TRK_EN`` low, the rotation loop alone
       took the rate weight of 2 before DD. With its delay of about 35
       beats its phase margin is negative at every step size, and a
       discrete root check gives a radius above 1 for every gain from
       5e-4 to 0.04.
     - medium
     - The weight is 2 only with ``TRK_EN`` high and S neither DD nor
       LOCKED, and 1 otherwise.
     - ``test_model_adapt`` (weight by state and tracker enable),
       ``test_unit_against_model[adapt-mid]`` with ``TRK_EN`` turning
       over.
   * - A2
     - The rate sums saturated at 24 bits, but their rate term saturates
       p2 once it passes 32767. A sum beyond 2^6 * 32767 held p2 at its
       limit whatever the gradient, so after a reversal the loop was open
       for up to about 190 beats.
     - medium
     - The sums are clamped at ``VMAX = 2^6 * 32767``, and the bound
       checker asserts the range (``a_rate_clamp``).
     - ``test_model_adapt`` (clamp, reversed gradient off the clamp),
       ``test_unit_against_model[adapt-mid]`` (coherent inputs to the
       clamp and back).
   * - A3
     - With ``CTRL.SEQ_EN`` cleared in mid-traffic, S becomes IDLE while
       rotation writes of earlier beats are still to come, and the weight
       was defined only for CMA to LOCKED.
     - low
     - The weight rule of A1 covers every state, IDLE and WAIT included.
     - ``test_model_adapt`` (weight in IDLE and WAIT),
       ``test_unit_against_model[adapt-mid]`` through IDLE.
   * - A4
     - The rate path stated both that a write not made leaves the sums
       unchanged and that they clear in every clock with ``ADAPT_EN`` or
       ``ROT_EN`` low.
     - low
     - Clearing takes precedence, and the sums are unchanged only in a
       clock without a write made for another reason.
     - ``test_model_adapt`` (clear with a beat at the write stage).
   * - A5
     - Under an active tap count below NTAPS a restart loaded the
       truncated NTAPS row. At 7 active taps of 15 its active taps summed
       to 15300, g_f read 3825 and the detector 223, against the stated
       16384.
     - low
     - A restart loads the start row of the active count, with rows for
       1, 3 and 5 taps added.
     - ``test_model_adapt`` (row of the active count),
       ``test_unit_against_model[adapt-mid]`` (restarts under 3 and 5
       active taps).
   * - A6
     - The zm_mimo specification stated that the start taps pass the
       signal band with unit gain. The 7-tap row reads +1.26 dB at
       0.3 Rs and -1.76 dB at 0.5 Rs, and the 15-tap row -1.25 dB at
       0.5 Rs and -6 dB at 0.6 Rs.
     - low
     - Both specifications give the response in figures.
     - ``test_model_adapt`` (stated gains of each row).

Review of the decision rule above P = 8
---------------------------------------

Above P = 8 zm_adapt takes the decision error from CPR on. The rule was
reviewed from the requirements and the zm_adapt, zm_cpr, zm_sync and
zm_mon specifications, before the convergence term and the pilot gate of
rows D2 and D3 were added. D1 is the fault that the rule mends.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - #
     - Failing case
     - Sev.
     - Fix
     - Test or run
   * - D1
     - At P = 64 the decision-directed FIR steps once per 64-symbol beat
       and settles over about 128 beats, and DD is left for LOCKED after
       one passing block of eight pilots. On the accuracy channel with
       1,000 ps/nm from reset, 8511 and 8518 restarted from LOCKED with
       cause EVM at the end of the first 64-pilot block, and 8505 locked
       at 4.06 superframes after its Y output read 13.0 to 14.5 dB in DD.
     - high
     - Above P = 8 the FIR takes decisions from CPR on, which zm_cpr
       leaves at the next training, so the FIR has had 115 to 210 beats
       of decisions when DD is entered.
     - ``test_top_reset_accuracy_p64`` (20 seeds, ``make targets``),
       ``test_top_reset_accuracy_p64_ci`` (8511, in CI).
   * - D2
     - In RDE a pilot with a half-turn reference error clears the lock and
       the resolved state of zm_cpr, and zm_mon restarts on that only in
       DD and LOCKED. A pilot reference read in RDE is then a half turn
       from the symbol, and on one lane of sixteen it pulls the gain of
       every filter down by about 2 dB while RDE waits for the next
       training.
     - medium
     - Above P = 8 the reference of a pilot is read only while S is DD or
       LOCKED, where the restart follows.
     - ``test_model_adapt::test_pilot_reference_by_state_and_p``,
       ``test_unit_against_model[adapt-mid]``.
   * - D3
     - The rule helps only as long as CPR lasts. If FOE ends a few beats
       before a training, CPR ends a few beats after it, RDE and DD pass
       in about 40 beats, and the first 64-pilot block of LOCKED again
       ends while the FIR settles.
     - medium
     - Above P = 8 ``ad_converged`` also needs 128 / 2^b decision blocks
       below threshold, so RDE and DD wait until the FIR has taken
       decisions for 128 beats.
     - ``test_model_adapt`` (convergence with and without the term at
       P = 8, 16 and 64 and BLOCK 0 to 7),
       ``test_unit_against_model[adapt-mid]`` (233 clocks where the term
       changes ``ad_converged``).
   * - D4
     - Up to P = 8 a state gate on the pilot reference, read in the clock
       in which the beat is on ``cp_pre_*``, would decide a pilot that
       enters the FIR in DD but was seen in the last clocks of CPR, so
       P = 8 would change.
     - low
     - Up to P = 8 the reference is read in every state, as before.
     - ``test_model_adapt::test_pilot_reference_by_state_and_p`` (CPR then
       DD at P = 8), ``test_unit_against_model[adapt-main]``.
   * - D5
     - The specification gave a reason that holds only at P = 64 (a beat of
       64 symbols), and the rule also applies at P = 16.
     - low
     - The reason is given in beats (about 128 to settle) for every P.
     - ``test_unit_against_model[adapt-mid]``. No blind top-level run at
       P = 16 was made.
   * - D6
     - Statements of the specification and of the interface specification
       still said that the equalizer adapts blind until zm_cpr locks, that
       the rate weight of 2 covers the blind phases, and gave study
       readings in place of rules.
     - low
     - The texts state the rule and its reason, and the readings are in
       the verification document (Accuracy at P = 64).
     - Reading of the changed documents.
   * - D7
     - The float receiver of the accuracy bound takes decisions from its
       own frame search and reads pilot references in every state, so its
       schedule differs from the RTL's above P = 8.
     - low
     - Stated under Float receiver timing and modes in the verification
       document. At P = 64 it takes decisions from about 3.0 superframes,
       where the RTL enters CPR at 2.8 to 3.1.
     - ``test_float_accuracy_p64``, ``test_top_reset_accuracy_p64``.
