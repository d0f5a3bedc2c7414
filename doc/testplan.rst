Test plan
=========

The block is verified at the top level by a cocotb and pyuvm testbench
that drives ``zm_top`` from a simulated optical link and checks every unit
boundary against a bit-exact transaction model. Unit testbenches exist only
for the hardest units (cdeq, cpr, adapt) and for the shared modules, and are
described in the unit specifications.

Testbench
---------

The testbench lives in ``dv/``. You run it with ``make test``, or one file
at a time with ``pytest dv/tests/test_top_acquire.py``.

=============================== ================================================================
Part                            Contents
=============================== ================================================================
``zmdv/framing.py``             superframe, LFSR, Gray maps, max-log LLRs in floating point
``zmdv/channel.py``             transmitter pulse shaping, channel, receiver front end and ADC
``zmdv/synth.py``               sampling synthesizer model
``zmdv/coeffs.py``              CD bank contents and fixed MIMO taps computed from the channel
``zmdv/float_rx.py``            floating-point receiver of the same algorithms
``zmdv/apb.py``                 APB4 requester
``zmdv/env.py``                 ADC driver with gaps, decoder model, symbol monitor, pyuvm agents
``zmdv/boundary.py``            unit-boundary probe and comparison against ``zmdv/model``
``zmdv/recorder.py``            recorder of the ``zm_top`` nets, bound into each top-level build,
                                and the harness that holds the ADC player
``zmdv/model/``                 bit-exact transaction model of every unit
``tests/top/``                  cocotb test modules of ``zm_top`` and the ADC player
``tests/test_top_*.py``         pytest entries, one build per parameter set
``tests/test_channel.py``       checks of the channel, the transmitter and the float receiver
``tests/test_float_p64.py``     the float receiver at the default build on the accuracy channel
=============================== ================================================================

Each top-level test is a pyuvm ``uvm_test``. Its environment holds the ADC
agent, the APB agent and the decoder monitor, and the bench object that
they share is passed through the configuration database. Each top-level
build wraps ``zm_top`` in a harness (``zm_top_tb``) with the same ports,
and a player module in the harness drives the ADC ports. The ADC driver
plans a beat or a gap for each clock and loads the plan into the player
through VPI, a delay of the synthesizer model at a time (512/P clocks),
so Python wakes once per load instead of on every clock. It plans no
further ahead than the synthesizer words already read fix the sampling
clock, and it plans again from the next clock when a test flushes the
link, holds the lanes low or adds a gap. The bench reaches ``zm_top``
through the harness by the same names. Note that a VPI read of an ADC port
then shows the harness port, not the player, so a monitor reads the ports
through ``env.adc_port``. Every other per-clock read goes through a
recorder module that is bound into ``zm_top`` in each top-level build: it
samples the probed nets, the LLR port, the cpr output
and the synthesizer word on every falling edge and writes them to two binary
files in the run folder. The bench drives its inputs after rising edges, so the
records are the same as a VPI read in the read-only phase of every clock
(``test_top_recorder`` compares the two in one run). The exception is an
input changed in the first half of a clock, such as an asynchronous reset,
which shows in that clock's record instead of the next. The bench reads the files in
batches, when the decoder model, the symbol monitor, the synthesizer model
or the probe records are looked at. A monitor that a test adds to the ADC
driver is still called in the read-only phase of every clock. The
simulation budget is 2,000 beats per second at P=8 for the whole bench, and
``make speed`` measures it (see Results). Every test runs under a clock
watchdog and prints its progress (sequencer states, commits,
superframes received) while it runs.

Channel
~~~~~~~

All channel figures are normalized to the symbol rate, so a test gives the
same conditions at every P. Figures in physical units are converted at the
25.6 GBd reference rate and 1550 nm.

================== =========================================================================
Impairment         Model
================== =========================================================================
pulse shape        root-raised cosine, roll-off 0.2, at T/2
CD                 all-pass quadratic phase, given in ps/nm
DGD                differential delay in symbols between two rotated axes
SOP rotation       rotation about a fixed Stokes axis, given in rad/s
frequency offset   given in cycles per symbol (fraction of Rs)
phase noise        Wiener process, given as linewidth times symbol period
IQ imbalance       gain and quadrature angle error per polarization
DC                 per lane, in ADC LSB
skew               per lane, in T/2 samples, fractional values allowed
clock offset       sender clock in ppm against the synthesizer setting
AWGN               Es/N0 per polarization, added at the ADC
ADC                8-bit rounding and clipping, 28 LSB rms per lane by default
================== =========================================================================

The synthesizer model applies a ``synth_freq`` word two timing-loop
blocks (2 x 256/P clocks) after its ``synth_valid`` strobe, which is the
synthesizer's share of the word path in the reset ``TR_PATH``. It follows
the word over its whole range, 200 / 32768 ppm per step up to the rails
at +/-400 ppm. The ADC driver generates beats eight at a time, so a
new setting can reach the samples up to eight beats later than that, past
that share (two more blocks at P=64). The sampler computes the samples of
several such requests in one NumPy pass and serves a request from that
pass only while its step, ADC mode, start time and noise draws still
hold, so the samples are exactly those of a pass made at the request
(``test_channel::test_samples_do_not_depend_on_look_ahead``).

Expected values
~~~~~~~~~~~~~~~

Bit-exact expected values come from the unit models, which are driven with
the probed inputs of each unit. The first unit whose output differs from
its model is reported with the stream, beat, lane and field. The LLR
output is checked by the demap model, and the decoder model checks
``llr_sof``, ``llr_format`` and the LLR range on every beat and compares
hard decisions with the sent bits. The output SNR is measured on the cpr
output against the sent symbols, and the float receiver sets the bound
for it.

Fixed taps and CD coefficients are computed from the channel. The CD set
is a least-squares fit of 2P + 1 taps to the inverse dispersion over the
occupied band (including the carrier offset), scaled to a largest magnitude
of 1.0. The taps are the MMSE solution for what the CD filter leaves,
at the sampling phase where a band-edge timing detector settles, scaled
from the AGC level of 512 rms per component to symbols at 1024.

Features and cover points
-------------------------

============================== ================================================= ============================================ ==========
Feature                        Cover points                                      Test                                         Status
============================== ================================================= ============================================ ==========
acquisition, fixed taps        reset to LOCKED in QPSK and in 16QAM, CD bank     ``AcquireQpsk<seed>``,                       written
                               loaded and committed while unlocked               ``Acquire16qam<seed>``
bit-exact chain                every unit boundary and the LLR port match the    the cases of each unit in the top-level      written
                               models                                            checks of the verification document
output SNR                     DUT against float model and channel SNR, printed  ``AcquireQpsk<seed>``,                       written
                                                                                 ``Acquire16qam<seed>``
gaps in ``adc_valid``          random gaps, gaps inside the training, inside a   ``GapsInTrainingPilotCommit``                written
                               pilot block and around a commit token
format change                  QPSK to 16QAM on the programmed superframe,       ``FormatChangeUnderTraffic``                 written
                               no bit error
CD bank switch                 switch to a reloaded bank under traffic           ``GapsInTrainingPilotCommit``                written
commit on the training         commit written just ahead of its lead time,       ``CommitOnTraining``                         written
                               token on beat 0 of the next superframe at every
                               symbol-domain unit, ``llr_sof`` on the token beat
commit too close (deferral)    commit written inside ``COMMIT_LEAD``, DEFERRED,  ``CommitTooClose``                           written
                               token on beat 0 of the superframe after
second commit while armed      PSLVERR, REFUSED, the first commit and its        ``SecondCommitRefused``                      written
                               pending bank unchanged
cancel before the token        CANCELLED, no token at any unit, no field change  ``CancelBeforeToken``                        written
commit across a rebase (R5)    timing step with a commit armed, sync rebases,    ``CommitAcrossRebase``                       written
                               the commit checked again, OFFBOUND exactly when
                               the token is moved
test-phase count change (R3)   32 to 16 and back under 16QAM, cpr bit-exact      ``PhaseCountUnderTraffic``                   written
                               across both switches, no symbol error in the 32
                               data symbols each side of either switch
format change on the token     QPSK to 16QAM, ``llr_format`` switches on the     ``FormatChangeOnTarget``                     written
                               token beat of the programmed superframe, no
                               symbol error in the 32 data symbols each side
reset                          asynchronous reset in mid-traffic, a transfer     ``ResetMidTraffic``                          written
                               held across reset, a read in the first clock
                               after reset, reset values, relock
every build                    acquisition with fixed taps and two bit-exact     ``SmokeAcquire``                             written
                               superframes at P=4, 16 and 64 (P=64 from
                               ``make test-p64-top``)
deskew                         0 and 16 samples on every lane                    ``DeskewIOnLanes``, ``DeskewQOnLanes``       written
skew change under traffic      every beat deskewed with the skews of its own     ``test_ingress_skew_change`` (unit)          written
                               input clock, writes in the clock of a beat
false frame detection          no 16QAM data window reaches the threshold, the   ``Acquire16qam1602`` (frame found on the     written
                               frame is found on the training                    training), ``test_model_sync``
coarse frame search            codes on both sides of each decision edge, a      ``test_model_sync``, ``test_sync_unit``      written
                               quarter turn of the codes, a tie of the coarse    (``coarse_tie_goes_to_xx``)
                               sums won by XX with the full precision sum of XX
timing pull-in                 +200 ppm and -200 ppm through the synthesizer     ``PullInUp``, ``PullInDown``                 written
timing range edge              sender at exactly +200 and -200 ppm, ten          ``TimingRangeEdgeUp``,                       written
                               superframes held after lock, no slip or restart,  ``TimingRangeEdgeDown``
                               word within 5 ppm from block 400, offset within
                               one sample from block 800 and within 0.2 samples
                               of the word-path compensation from block 820,
                               tr bit-exact
timing beyond the range        locked at +190 ppm, then 500 ppm for four         ``TimingBeyondRange``                        written
                               superframes, first restart SLIP or EVM from
                               LOCKED, a SLIP restart with its interrupt, every
                               restart a cause of the
                               recovery table, a new attempt after each one,
                               relock at +190 ppm without a host write
coarse FOE range               +0.24 Rs, -0.24 Rs, sign change between           ``FrequencyEdgeUp``, ``FrequencyEdgeDown``,  written
                               superframes, with fixed taps and acquired blind   ``FrequencySignChange``,
                                                                                 ``FrequencyEdgeUpBlind``,
                                                                                 ``FrequencySignChangeBlind``
frequency ramp through zero    blind lock at +0.05 Rs, phase-continuous ramp to  ``FrequencyRampThroughZero``                 written
                               -0.05 Rs over four superframes while locked, no
                               restart, no uncorrectable or timing slip, every
                               superframe of the ramp whole with bit errors
                               within the white-noise count, ``fo_lock`` at the
                               end, foe and cpr bit-exact
polarization swap (R2)         swapped channel, row exchange, lock within four   ``SwappedPolarization``                      written
                               superframes
quarter-turn slips (R6)        slip at symbol 16,330 and on the pilots of        ``QuarterTurnSlips``                         written
                               blocks 2, 4, 100 and 254, each corrected and
                               counted on both polarizations, no bit error
interpolator slip              sender clock 30 ppm past the rail of the          ``InterpolatorSlipOnBlockBoundary``          written
                               synthesizer word (430 ppm), the offset walks to
                               the edge of its elastic range with the phase
                               held and slips on
                               a timing block boundary, counted, flagged at tr,
                               tagged at mimo, cause SLIP from LOCKED, no cpr
                               uncorrectable slip, relock
LOS (R7)                       all-zero input, ``adc_valid`` held low,           ``LosAllZero``, ``LosValidLow``,             written
                               saturated input, each the first restart from      ``SaturatedInput``
                               LOCKED with its cause, the LOS interrupt and
                               ``irq``, WAIT while the loss lasts, relock
                               within four superframes, the LLR stream back
                               with ``llr_sof`` on symbol 0
dead input between gaps        all-zero beats with 1 to 12 clocks of             ``LosDeadInputBetweenGaps``                  written
                               ``adc_valid`` low before each, ``LOS_DEAD`` five
                               clocks after the fourth dead beat, WAIT two
                               clocks later, the only restart LOS from LOCKED,
                               no LOL cause or uncorrectable slip before it,
                               mon bit-exact
weak input                     input at 3.8 LSB rms from just after an ingress   ``LosWeakInput``                             written
                               statistics strobe, no ``LOS_DEAD``, a SLIP or EVM
                               restart from LOCKED first, ``mo_los`` in the
                               clock after the first strobe that reports the
                               low power, WAIT two clocks later, mon bit-exact
slip while a miss is counted   corrupted training and a half-turn pulse over one ``SlipWhileMissCounted``                     written
                               pilot of the same superframe, the uncorrectable
                               slip held with one miss counted, ``LOL_SLIP`` two
                               clocks after the next training check passes, one
                               restart SLIP from LOCKED, mon bit-exact
COMMIT write without strobes   ``COMMIT`` written with ``pstrb`` 0 after a       ``CommitStrobeZero``                         written
                               cancel, while armed and while in flight,
                               ``COMMIT_STATUS``, ``COMMIT``, the commit bits of
                               ``STATUS`` and ``IRQ_STATUS`` unchanged, no
                               ``cm_bank_lock``, no commit applied in three
                               superframes, no REFUSED or ``COMMIT_REFUSE``, the
                               armed commit done on its target
EVM block length lowered       QPSK at 30 dB, ``EVM_SHIFT`` 6 to 1 with 32       ``EvmShiftLowered``                          written
                               pilots in the open block, no restart in ten
                               superframes, then ``EVM_SHIFT`` 0 with
                               ``EVM_MAX`` 1 after 40 pilots of a block of 64,
                               one restart EVM from LOCKED within 96 clocks,
                               mon bit-exact
pilot EVM cause in DD          QPSK at 30 dB, ``EVM_MAX`` 1, one restart EVM     ``EvmBeforeLock``                            written
                               from LOCKED with only the ``LOL`` interrupt, then
                               FRAME, FOE, CPR and DD with no LOCKED, interrupt,
                               LLR beat or restart for three superframes,
                               LOCKED within two superframes of ``EVM_MAX``
                               0x30 with its interrupt and LLR beats, mon
                               bit-exact
corrupted training             the 64 training symbols of X and Y of one         ``CorruptedTraining``,                       written
                               superframe replaced by random corners at 30 dB,   ``CorruptedTraining6311``,
                               pilots and data unchanged, one miss counted and   ``CorruptedTraining6312``
                               cleared by the next training check, no restart,   (``test_top_causes`` and
                               cause or restart interrupt, ``CPR_STATUS.UNCORR`` ``test_top_causes_small``)
                               unchanged, every data symbol of the superframes
                               before, at and after the corrupted training and
                               of every other whole superframe right, cpr and
                               mon bit-exact, on channel seeds 6304, 6311 and
                               6312 at P=8 and P=4
corrupted trainings in a row   ``MISS_MAX`` (3 at reset) corrupted trainings in  ``CorruptedTrainingThrice``                  written
                               a row, restart FRAME from LOCKED five clocks
                               after the last miss with only ``FRAME_LOSS``, no
                               slip or EVM cause before it, relock within four
                               superframes, every data symbol of the whole
                               superframes from the one before the first
                               corrupted training right, cpr and mon bit-exact
corrupted training in 16QAM    16QAM at 20 dB on the metro channel, acquired     ``CorruptedTraining16qamSeed6321``,          written
                               blind at the reset settings and LOCKED in DD,     ``IntactTraining16qamSeed6321``,
                               one training replaced by random corners, the      ``SlipBeforeTraining16qamSeed6321`` and the
                               same seed with intact trainings as control, and   same three on seed 6322
                               a 50 degree carrier step at symbol 16,330 before  (``test_top_causes_blind``, seed 6321 of
                               a training; no restart, one miss (none in the     the first and third in CI, the rest from
                               control and the slip), no uncorrectable slip,     ``make targets``)
                               one or two corrected slips for the step, and the
                               data bit errors of the superframes before, at
                               and after the training, and of its first 32
                               blocks, within the white-noise count at the
                               blind float receiver's SNR less 0.4 dB, cpr, mon
                               and (corrupted and control) adapt bit-exact
accuracy target                16QAM, 18 dB, 2e-5, 0.08 Rs, 1,000 ps/nm,         ``AccuracyTarget``, ``AccuracySeed8102``     written
                               0.25 symbol DGD, 1 Mrad/s, blind, against the     to ``AccuracySeed7001``
                               blind float receiver on the same channel          (``make targets``)
accuracy by build              the accuracy channel without CD at P=4 and P=64,  ``test_top_accuracy_small`` (8111),          written
                               lock within four superframes, no restart and      ``test_top_accuracy_small_seeds`` and
                               16.8 dB on each polarization                      ``test_top_accuracy_p64`` (``make targets``)
acquisition target             19 of 20 seeded channels lock blind within four   ``test_top_acquisition_19_of_20``            written,
                               superframes, misses printed                       (``make targets``)                           own target
acquisition at P=64            19 of 20 accuracy channels without CD (seeds      ``test_top_acquisition_p64_19_of_20``        written,
                               8400 to 8419) lock blind at the default build     (``make targets``)                           own target
                               within four superframes and hold LOCKED for one
                               superframe after it, misses printed
accuracy and acquisition at    the whole accuracy channel with 1,000 ps/nm of    ``test_top_reset_accuracy_p64``              written,
P=64 from reset                either sign (seeds 8500 to 8519) at the default   (``make targets``),                          own target
                               build, CD bank and commit written before the      ``test_top_reset_accuracy_p64_ci`` (8511)
                               first ADC beat: 19 of 20 lock within four
                               superframes of the first beat, each lock held
                               two superframes, channel SNR less 1.2 dB and
                               float receiver less 0.4 dB on every seed
cycle-slip target              10^6 symbols at 16 dB on each of four seeds from  ``CycleSlipsSeed8301`` to ``8304``           written,
                               the first LOCKED, no restart, half turn or        (``make targets``)                           own target
                               rotated block, after a lock within eight
                               superframes with ``MON_LOL.EVM_MAX`` at 25 %,
                               ``CPR_CTRL.HALF`` at 15 and ``LOCK_SCORE`` at 63
reconfiguration target         50 random commits at 22 dB after blind            ``RandomCommits``                            written,
                               acquisition, one a superframe, every field and    (``make targets``)                           own target
                               format in both directions (loop shifts within
                               two of their reset values, DD and tracker shifts
                               at their reset or slower, CD bank 0 set 6
                               ps/nm off the channel), token on beat 0 at
                               every unit, every unit bit-exact, ``ACT_*``,
                               no loss of lock, no symbol error
tracker step commit            16QAM at 22 dB after blind acquisition, one       ``TrackerStepUnder16qam``                    written
                               commit of ``MU_TRK`` from its reset 6 to 7,
                               spread of the output gains of tracker times
                               rotation logged before and after, no loss of
                               lock, no symbol error
frame loss recovery            training misses on four superframes, with the     ``FrameLossRecovered``                       written
                               cpr reference lanes kept and the reset
                               settings, cause FRAME,
                               ``FRAME_LOSS`` interrupt and ``irq``, restart at
                               FRAME, relock within four superframes, LLR
                               stream back on the superframe grid with zero
                               bit errors, foe and cpr equal to their models
corrupted training in foe      random symbols in every lane but the last of      ``corrupted_trainings_leave_the_word``       written
                               three trainings while locked, the word held       (foe unit), ``test_model_foe``
                               within 1e-4 Rs and the lock kept, equal to the
                               model
corrupted training in cpr      random corners on every training symbol while     ``corrupted_training_model``,                written
                               locked at P=4, 8 and 16, the lock kept, no slip   ``corrupted_trainings_keep_data``
                               or uncorrectable error counted, no symbol error   (cpr unit)
                               from the lock on, before, in and after the
                               training, equal to the model. Three such
                               trainings in a row, every symbol checked
                               against the sent one
training while locked (model)  at P=8 a training of random corners on both       ``test_training_while_locked``               written
                               polarizations (eight noise and corner seeds), a   (``test_model_cpr``)
                               quarter-turn step 30 symbols after the last pilot
                               or inside the training, and both together: no
                               symbol turned by the training, the step corrected
                               at the first pilot after the training, the lock
                               kept and no uncorrectable error
training in the noise          at P=8 in 16QAM a training of random corners      ``test_model_demap`` (training case),        written
estimate                       inside a block of 32 pilots leaves S equal to     ``test_unit_against_model[demap-*]``,
                               the mean lane-0 pilot error power and to S with   ``CorruptedTraining16qamSeed6321``
                               an intact training, one turned pilot raises S
                               by its error power, and the RTL equal to the
                               model with trainings in DD and LOCKED
noise estimate at a restart    a restart from LOCKED to FRAME, CMA or WAIT       ``test_model_demap`` (both restart cases),   written
                               with S above 1e6 gives S and R of 16,384 in       ``test_unit_against_model[demap-*]``,
                               its first clock, a block ending after the         ``a_estimate_dropped`` (demap checker)
                               restart is dropped, and the LLRs after the
                               relock use the initial scale, equal to the
                               model through random restarts
pilot EVM recovery             pilot amplitude errors for one superframe, cause  ``PilotEvmRecovered``                        written
                               EVM, ``LOL`` interrupt and ``irq``, restart at
                               FRAME, relock within four superframes, LLR
                               stream back on the superframe grid
blind acquisition              reset to LOCKED with no host taps, QPSK at 20 dB  ``BlindQpsk``, ``Blind16qam``                written
                               and 16QAM at 22 dB, decision-directed at the end,
                               every zm_adapt output (tap, tracker and rotation
                               loads, ``ad_err``, ``ad_status``,
                               ``ad_centroid``, ``ad_converged``) bit-exact
                               against the chain model on every clock
alignment offsets (R1)         blind 16QAM lock and decision-directed            ``AlignmentOffset0`` to ``AlignmentOffset7`` written
                               convergence with the superframe on every lane
                               offset 0 to P-1
late Y output (S1)             Y row one symbol late at the start, net Y shift   ``YOutputLate``                              written
                               of one, lock without a host write
SOP on both sides (S2)         1 Mrad/s after and before the DGD, output SNR     ``SopAfterDgd``, ``SopBeforeDgd``            written
                               within 1.2 dB of 18 dB
tap centering                  start taps six taps after the centre, taken by    ``TapCentering``                             written
                               the adaptation in CMA, three shifts in CMA,
                               CSHIFT 3, centroid within two taps from the last
                               shift to the end, 50 ppm clock offset, no
                               restart, no bit error, mimo and adapt bit-exact
FIR leakage                    LEAK 11 written in LOCKED, tap energy three       ``LeakageInTracking``                        written
                               superframes later within 0.25 dB of the leakage
                               rule applied to the earlier taps with the
                               measured regressor covariance, no restart, no
                               bit error, adapt bit-exact
FIR blocks of several beats    BLOCK 2 from reset in 16QAM, tap loads four       ``LongBlocks``                               expected
                               clocks apart in CMA, RDE, DD and LOCKED, mimo and                                              failure
                               adapt bit-exact, lock, no restart, output checks
                               of the blind cases
rate path and start taps       the start taps of the specification's table after ``test_model_adapt``,                        written
(above P = 8)                  reset, and after a restart the row of the active  ``test_model_mimo``
                               count of its own clock, for counts 0 to 31 (the
                               unit tap up to P = 8), every row equal to that of
                               the float receiver and with the stated gains,
                               rate sums that grow by n times the gradient of
                               each rotation write, stop at +/-VMAX, hold in
                               suspended clocks and clear on ROT_EN or ADAPT_EN
                               low (also with a beat at the write stage) and on
                               a restart, n of the write clock's TRK_EN and S,
                               IDLE and WAIT included, a reversed gradient that
                               moves p2 and q2 off their limit at once from the
                               clamp, rate terms from the sums ten clocks after
                               the beat, a constant SOP rate followed without
                               the lag of the first-order loop
bit-exact models at P = 64     zm_mimo and zm_adapt models beside the float      ``test_adapt_trajectory_p64``                written
                               receiver on the P = 64 accuracy channel, seeds
                               8111 to 8114, output SNR within 1.2 dB of 18 dB
IQ imbalance and DC residual   residual after ingress against the specified      none                                         not yet
                               limit
AGC settling                   from saturated and all-zero input                 ``SaturatedInput``, ``LosAllZero``           recovery only
commit during loss of lock     commit during LOS applied on the flywheel count,  ``CommitUnlocked``                           written
                               UNLOCKED
rebase with a token in flight  timing step sized so that sync rebases while the  ``TokenInFlightAcrossRebase``                written
(R5)                           token is in flight, OFFBOUND and the moved bit
singularity                    both outputs on one source at the start, SINGULAR ``SingularRecovered``                        written
                               code and interrupt, ``irq``, every restart a
                               re-seed in CMA, lock within four superframes of
                               the last one without a host write, the LLR
                               stream on ``llr_sof`` at symbol 0
causes that meet               every pair of restart events in one clock in      ``causes_in_one_clock`` (ctl unit)           written
                               LOCKED against the recovery table
dead input and held results    dead beats (zero, low, saturated, with gaps),     ``test_model_mon``,                          written
                               slips and EVM results held during a training      ``test_mon_against_model``
                               check and while misses count, every
                               ``MON_STATUS`` bit clock for clock
EVM block at DD entry          one pilot per clock, turned in CPR up to DD and   ``pilots_before_dd`` (mon unit),             written
                               correct after it, gives no EVM cause. Five        ``test_model_mon``
                               turned pilots after the 20th DD pilot set
                               ``LOL_EVM`` when their block of eight ends
EVM result before LOCKED       DD waits for ``EVM_VALID`` with every lock level  ``acquisition_path`` (ctl unit),             written
                               high, which rises N + 2 clocks after the eighth   ``evm_result_in_dd`` (mon unit),
                               DD pilot. At the top level, ``EVM_MAX`` 1         ``test_top_causes[EvmBeforeLock]``
                               written in LOCKED gives one EVM restart and DD
                               then holds with no LOCKED interrupt until
                               ``EVM_MAX`` is raised
EVM block length lowered       ``EVM_SHIFT`` lowered below the pilots of the     ``evm_shift_lowered`` (mon unit),            written
                               open block drops it, and every later pilot is a   ``test_top_causes[EvmShiftLowered]``
                               block. At the top level, ``EVM_SHIFT`` 0 or 1
                               written in LOCKED on a healthy link gives
                               results under the limit and no restart
``COMMIT`` without strobes     a ``COMMIT`` write with ``pstrb`` zero arms       ``refusal`` (ctl unit),                      written
                               nothing when idle, and while armed answers        ``test_top_causes[CommitStrobeZero]``
                               PSLVERR without REFUSED or ``COMMIT_REFUSE``.
                               At the top level, after a cancelled commit,
                               ``COMMIT_STATUS`` and ``cm_bank_lock`` unchanged
writes without strobes         ``CTRL`` (restart, ``SEQ_EN`` 0),                 ``test_ctl_strobe_zero`` (ctl unit)          written
                               ``MON_CAP_CMD``, ``IRQ_STATUS`` with a flag set,
                               ``COMMIT`` idle and armed, ``COMMIT_CANCEL``
                               armed and every read-write and read-only register
                               written with ``pstrb`` 0 while locked, from the
                               random initial values of simulator seeds 1 to 8
                               with the bound checkers: nothing changes, no
                               capture command or ``seq_clear``, ``irq`` held,
                               PSLVERR from the address and state alone
adaptation update rules        CMA and decision FIR blocks, leakage, tracker,    ``test_adapt_update_rules`` (unit)           written
                               decided training lanes beside the pilot
                               reference, rotation, centering and re-seed of
                               adapted taps against the bit-exact model, load
                               clocks, CMA error in the rotation under RDE
adaptation against the float   bit-exact zm_mimo and zm_adapt models on the      ``test_adapt_trajectory`` (models)           written
receiver                       float receiver's timing recovery output on the
                               accuracy channel, tracker and rotation gain and
                               common phase, tap energy and output gains beside
                               the float's, output SNR within 0.4 dB
raw capture (R11)              record equal to the driven ADC samples beat for   ``CaptureRawHost``                           written
                               beat across random gaps, PRE of 100, K and the
                               trigger beat, reads refused before DONE, writes
                               refused, a second trigger flagged MISSED,
                               ARM with TRIGGER gives K = 0, CAPTURE interrupt
symbol capture                 record equal to the cpr output stream, CAP_FRAME  ``CaptureSymbolHost``                        written
                               equal to the tags of the trigger beat
capture triggers               LOS from an all-zero input, a commit applied      ``CaptureRawLos``, ``CaptureRawCommit``,     written
                               unlocked, an uncorrectable cpr slip from a        ``CaptureSlip``, ``CaptureLol``
                               half-turn phase step (the record holds the step),
                               LOL from a wrong training seed, each with its
                               cause and K
pilot SNR and EVM              published MSE equal to the pilot errors of the    ``PilotSnrEvm``                              written
                               cpr output over the same two superframes, SNR
                               and EVM from M as specified, within 1.0 dB of the
                               float receiver's pilot SNR and 1.8 dB of the
                               channel SNR at 16 dB
training BER estimate          published errors equal to the training errors of  ``TrainingBer``                              written
                               the cpr output over the same eight superframes,
                               count within the 99.9 % Poisson interval of the
                               decoder's data BER, QPSK acquired at 10 dB
                               with ``MON_LOL.EVM_MAX`` at 50 % within four
                               superframes and measured at 8 dB
zm_mon against its model       every output, register and window answer of the   ``test_mon_against_model`` (P = 8 and 64),   written
                               unit under random traffic, captures, commands,    every top-level mon test
                               rebases, format tokens and a reset
CD bank write refusal (R4)     writes to each bank before, during and after a    ``CdBankRefusal``                            written
                               commit, read back unchanged
out-of-range commit (R12)      SH_TAPS and SH_NPHASE above the build maximum     none at the top level                        ctl test
============================== ================================================= ============================================ ==========

Seeds
-----

Every test uses a fixed seed named after its case (for example
``SEED_QPSK_METRO``), and the channel, the data bits, the noise and the
gap pattern are drawn from separate generators derived from it. The same
seed and channel give the same ADC samples as long as the synthesizer word
sequence is the same.

Channel and float receiver checks
---------------------------------

``dv/tests/test_channel.py`` checks the testbench itself against direct
NumPy computations and runs without the RTL.

============================================== ==============================================================
Test                                           Check
============================================== ==============================================================
``lfsr_recurrence_and_seed``                   LFSR output obeys b(n) = b(n-23) xor b(n-18), seed first
``lfsr_matches_model_and_header``              same bits as the unit models, seeds equal to the register header
``gray_maps``                                  16QAM and QPSK levels, slicer round trip, unit power
``maxlog_signs_follow_decisions``              LLR signs equal the hard decisions
``superframe_layout``                          64 training, 255 pilots, outer corners, data power
``pack_order``                                 sample 0 in the low bits
``awgn_sets_the_snr``                          matched-filter SNR within 0.3 dB of the set value
``frequency_offset_rotates``                   measured rotation equals the set offset
``cd_is_undone_by_the_bank``                   residual after the CD set below 2 %, every coefficient legal
``skew_delays_one_lane``                       a 16-sample skew delays exactly that lane
``clock_offset_and_synth``                     synthesizer delay, word scale and sample spacing
``quantizer_saturates_and_zeroes``             saturated and all-zero ADC modes
``float_receiver_fixed_taps``                  float receiver within 1.2 dB of 18 dB on the accuracy channel
                                               without SOP rotation, coarse offset within 0.002 Rs
``float_receiver_accuracy_channel``            blind float receiver on the channel and seed of the accuracy
                                               target (the accuracy bound), tracking within four superframes,
                                               within 1.2 dB of 18 dB
``float_receiver_accuracy_channel_other_seed`` the same with another seed and starting SOP
``float_receiver_blind_qpsk_sop``              blind QPSK at 14 dB with 1 Mrad/s, BER below 1e-3
``float_receiver_recovers_a_singular_start``   both outputs on X at the start, re-seed of the Y row
============================================== ==============================================================

Results
-------

The table gives the state of the top-level tests at P=8 and of the smoke
tests at the other builds, as seen in the last full run of ``make test``.
Runs start from a random initial state (``+verilator+rand+reset+2``). The
SNR figures are X/Y, against the float receiver on the same channel and
seed, at a channel SNR of 20 dB.

============================== ==============================================================
Test                           Result
============================== ==============================================================
``AcquireQpsk1101`` to 1103    pass, lock after 2.79 superframes, every boundary bit-exact,
                               zero bit errors, 19.44/19.39, 19.71/19.67 and 19.85/19.51 dB
                               against 19.28/19.24, 19.34/19.30 and 19.41/19.35 dB
``Acquire16qam1601`` to 1603   pass, lock after 2.79 superframes, bit errors within the
                               white-noise bound, 19.36/19.49, 19.30/19.46 and 19.57/19.48 dB
                               against 19.12/19.20, 19.08/19.14 and 19.18/19.04 dB
blind tests                    every case passes but ``LongBlocks``; ``SopAfterDgd`` and
                               ``SopBeforeDgd`` lock after 3.05 superframes and reach
                               17.46/17.59 dB and 17.51/17.57 dB at 18 dB with 1 Mrad/s
                               rotation; ``TapCentering`` shifts three times in CMA and holds
                               the centroid within 0.105 taps; ``LeakageInTracking`` settles
                               at +3.674 dB tap energy against +3.670 dB from the rule
``LongBlocks``                 expected failure. With blocks of four beats zm_mimo and zm_adapt
                               match their models and no bit error falls, but the output SNR
                               is 20.50/20.48 dB at 22 dB, Y 0.02 dB short of the margin
reconfiguration tests          every directed case passes (``RandomCommits`` and
                               ``TrackerStepUnder16qam`` below)
traffic tests                  every case passes (gaps, format change, reset in mid-traffic)
monitor tests                  every case passes; ``TrainingBer`` locks after 3.8 superframes
                               at 10 dB and, at 8 dB, counts 21 training errors in 2,048 bits
                               against a data BER of 9.1e-3 (interval 6 to 34)
directed tests                 ``DeskewIOnLanes``, ``DeskewQOnLanes``, ``PullInUp``,
                               ``PullInDown``, ``SwappedPolarization``, ``LosAllZero``,
                               ``LosValidLow``, ``SaturatedInput``, ``FrequencyEdgeDown`` and
                               ``InterpolatorSlipOnBlockBoundary`` and ``QuarterTurnSlips`` pass (the LOS cases restart
                               first with LOS 11 clocks after the first all-zero or saturated
                               beat and with WATCHDOG after 4,099 clocks without a beat, and
                               relock 3.30, 2.79 and 3.30 superframes after the input returns);
                               ``FrequencyEdgeUp`` passes (lock after 2.79 superframes, cpr
                               pilots at 10.7 to 15.3 % RMS error per 64 pilots after lock,
                               zero bit errors); ``FrequencySignChange``, with one fixed tap
                               set for both signs, restarts once with cause SLIP after the
                               turn, relocks 2.03 superframes after the restart with zero bit
                               errors, and mimo, sync, foe, cpr and demap match their models.
                               The blind variants of both pass:
                               ``FrequencyEdgeUpBlind`` locks after 3.05 superframes with no
                               restart, cpr pilots after lock at a gain of 0.976 to 1.012 and
                               8.8 to 11.8 % RMS error per 64 pilots, 19.71/19.67 dB at 20 dB,
                               foe and cpr equal to their models, and
                               ``FrequencySignChangeBlind`` restarts once with
                               cause SLIP after the turn to -0.24 Rs, relocks 1.65 superframes
                               later and reaches 19.40/19.35 dB with zero bit errors
``FrequencyRampThroughZero``   pass (run on its own), no restart, no cpr or timing slip while
                               the offset ramps from +0.05 to -0.05 Rs over four superframes,
                               ``fo_lock`` low during the ramp, zero bit errors in the five
                               superframes of the ramp and after it, 19.68/19.73 dB, foe and
                               cpr bit-exact
``TimingRangeEdgeUp``,         pass (run on their own), ten superframes held after lock with no
``TimingRangeEdgeDown``        slip or restart, tr bit-exact, offset within 0.30 samples from
                               block 800 and within 0.05 samples of the word-path compensation
                               from block 820
``TimingBeyondRange``          pass, restarts EVM and then SLIP from LOCKED at 500 ppm, three
                               timing slips in 259 blocks, a new attempt after each restart,
                               and after the return to +190 ppm a CPR timeout and a relock 5.93
                               superframes later with zero bit errors
``test_top_causes``            pass (run on their own). ``LosDeadInputBetweenGaps``: WAIT 7
                               clocks after the fourth dead beat (beats 13, 6 and 3 clocks
                               apart), cause LOS. ``LosWeakInput``: SLIP from LOCKED, then LOS
                               from FRAME 3 clocks after the first strobe with the power at 29.
                               ``SlipWhileMissCounted``: the slip held with one miss, ``LOL_SLIP``
                               2 clocks after the next check passes, cause SLIP
``CorruptedTraining``,         expected failures. A half-turn reference error from the first
``CorruptedTrainingThrice``    corrupted training pulses ``cp_uncorrectable`` while
                               ``LOL_HOLD`` is low, and both restart SLIP from LOCKED
                               (CAUSE 0x0001_0083, ``SLIP`` interrupt, ``CPR_STATUS.UNCORR``
                               1) before any miss is counted. cpr and mon match their
                               present models over the run
``RandomCommits``              expected failure (``make targets``). The 50 commits hold lock,
                               each applies on its programmed superframe, and every unit,
                               zm_adapt included, matches its model over all 115,952 clocks,
                               but 3 symbol errors fall in 51 output superframes, all in
                               16QAM at 20.6 to 21.0 dB output SNR and 570 symbols or more
                               from any commit, where white noise gives 1.36 over the 19
                               whole 16QAM superframes
``TrackerStepUnder16qam``      expected failure. A commit of ``MU_TRK`` from 6 to 7 alone in
                               16QAM at 22 dB keeps lock and no symbol error falls in the
                               three output superframes from the commit on, but the first
                               whole output superframe, before the commit, has 2 symbol
                               errors at 20.71/20.60 dB
``FrameLossRecovered``         pass with the reset settings. Cause FRAME with ``FRAME_LOSS``
                               and ``irq`` two clocks after the restart at FRAME, relock 3.01
                               superframes after the restart (the search waits out the fourth
                               corrupted training), zero bit errors in the 1,999 beats before
                               the first ``llr_sof`` and after it. The foe word reads
                               +0.04998 Rs at the restart against an offset of 0.05 Rs, and
                               foe and cpr match their models over all 32,178 clocks
``PilotEvmRecovered``          pass, cause EVM with ``LOL`` and ``irq`` two clocks after the
                               restart at FRAME, relock 2.00 superframes after the restart,
                               LLR stream back with ``llr_sof`` on symbol 0, zero bit errors
``SingularRecovered``          pass, one restart, cause SINGULAR from CMA with the re-seed in
                               CMA, relock 1.99 superframes after it, LLR stream on
                               ``llr_sof`` at symbol 0, zero bit errors
``SmokeAcquire`` at P=4        pass, CD 300 ps/nm, every boundary bit-exact, zero bit errors
``SmokeAcquire`` at P=16       pass on the reset settings, CD 1,000 ps/nm, lock after 2.79
                               superframes, every boundary bit-exact, zero bit errors,
                               19.54/19.33 dB against 19.42/19.12 dB
``SmokeAcquire`` at P=64       pass, from ``make test-p64-top``, which CI runs once after lint.
                               LOCKED 3.49 superframes after the sequencer starts and held
                               to the end, every boundary bit-exact, zero bit errors in three
                               output superframes, 18.53/18.44 dB against 17.68/17.72 dB
``AccuracyTarget``             pass at the reset settings: LOCKED at 3.94 superframes with no
                               restart, 16.99/17.15 dB against the float 17.27/17.23 dB, mimo,
                               adapt, foe, cpr and demap equal to their models. The four
                               other seeds (``make targets``) pass as well
acquisition target             pass (``make targets``): 20 of 20 seeds enter LOCKED within
                               four superframes, the last two (8200 and 8211) at 3.94
cycle-slip target              pass (``make targets``): 8301 to 8304 hold their first LOCKED
                               for 62 whole output superframes with no restart and no half
                               turn, one corrected slip (8304)
simulation speed               pass in ``make speed``: 3,177 to 3,228 beats per process second
                               for the whole bench with the ADC player, 3,202 to 3,353 without
                               the boundary probes and 4,149 to 4,350 for the simulator alone.
                               In CI, with coverage counters and seven other workers, the
                               whole bench measured 1,707, so ``SpeedFull`` is an expected
                               failure there only
============================== ==============================================================

Known limits
------------

The float receiver adapts blind: CMA, then radius-directed updates in
16QAM, then decision-directed LMS from the carrier-recovered symbols, with
a rotation stage ahead of the FIR and a tracker after it, and it re-seeds
the Y row of a singular response. Its frame search, coarse estimate and
carrier recovery follow the same algorithms, and every adaptive loop waits
for the zm_adapt loop delay of P = 8. It gives the accuracy
bound on the full accuracy channel. Its rotation stage and tracker follow
the CMA error in every state, as those of zm_adapt do, because the float
loops driven by the radius-directed error lost track on three of four
16QAM channels tried. Both are special unitary, and the rotation stage is
stepped through the tracker and the flat FIR response with the centre-tap
regressor, as in zm_adapt. Its ingress forms the zm_ingress block
estimates per period, and its start tap and step sizes follow the reset
values of zm_adapt, with the start tap at 1/sqrt(2) and the FIR steps
halved because the hardware regressors carry half the unit power. The fixed taps assume that the timing loop
settles with the symbol instant on the even sample of each pair, which is
where a band-edge detector settles for a symmetric pulse.
