Architecture
============

Zermatt-DSP is one synchronous block on one clock (``clk``, 400 MHz on
ASAP7) with one active-low asynchronous reset (``rst_n``). The reset is
released through the reset synchronizer ``zm_rst_sync``, and every unit
sees the synchronized reset. The block takes four 8-bit ADC lanes at two
samples per symbol and delivers max-log LLRs for DP-QPSK or DP-16QAM. P
symbols per polarization are processed on every clock, so the symbol rate
is 400 MHz x P.

Chain
-----

The chain is a straight pipeline with no backpressure::

   ADC -> ingress -> cdeq -> tr -> mimo -> sync (tag stage) -> foe -> cpr -> demap -> LLR
                             |      |  ^  ^                                 |
                     synth word     |  |  +-- alignment shift (sync)         +-> sync training check
                                    |  +----- taps, tracker matrix (adapt)   +-> adapt (decision error)
                                    +-------> sync correlator, adapt regressors and errors

   mon reads ingress statistics, sync, foe and cpr status
   ctl owns APB, the register file, the commit engine, the sequencer and irq

Build parameters
----------------

=========== ======= ===================================================
Parameter   Default Meaning
=========== ======= ===================================================
``P``       64      symbols per clock per polarization (4, 8, 16 or 64)
``NTAPS``   15      MIMO taps per filter, odd, the hardware maximum
``NPHASES`` 32      blind phase search test phases, the hardware maximum
=========== ======= ===================================================

Run-time counts (active taps and test phases) range up to the build
maximum. The tested builds are listed below, and each has a file list in
``rtl/``.

======= == ===== ======= ===========================================
Build   P  NTAPS NPHASES Use
======= == ===== ======= ===========================================
main    8  15    32      random tests and the stated targets
small   4  25    16      parameter range
mid     16 7     64      parameter range
default 64 15    32      smoke test
======= == ===== ======= ===========================================

Streams between units
---------------------

Every unit boundary is a valid-only beat stream: a ``valid`` bit, four
packed buses (``xi``, ``xq``, ``yi``, ``yq``) and a sideband. There is no
backpressure. Each unit has a fixed latency in clocks, stated in its own
section of the unit specification. A clock with ``valid`` low is a bubble.
It travels down the pipeline, and a unit never invents, drops or reorders a
beat. State that spans beats (overlap buffers, FIR history, phase search
window, loop integrators) advances only on valid beats. A unit that needs
the next beat (look-ahead) holds its last beat until the next valid beat
arrives, so its output for beat n can leave only after beat n+1 has
arrived.

Lane order is oldest first. Lane k of a bus occupies bits
``[k*W +: W]``, where W is the element width.

Sample-domain beats, from the ADC to the mimo input, carry 2P complex T/2
samples per polarization. Samples 2k and 2k+1 belong to symbol k of the
beat. Symbol-domain beats, from the mimo output onward, carry P complex
symbols per polarization. From the mimo output on, every beat is frame
aligned: lane 0 of beat b of a superframe holds symbol ``b*P`` of that
superframe.

All internal sample and symbol components are 12-bit two's complement
(``ZM_SW``) and saturate rather than wrap. In the symbol domain the value
``ZM_SYM_ONE`` (1024) is the amplitude 1.0 of a constellation with unit
average power, so the 16QAM levels are +/-324 and +/-972 and the QPSK
levels +/-724. CD coefficients are 12-bit I and Q with 1.0 at 1024, and
MIMO taps 16-bit I and Q with 1.0 at 16384.

Sample-domain sideband
~~~~~~~~~~~~~~~~~~~~~~

The sample-domain sideband ``*_sb`` is ``ZM_SB_W`` (8) bits wide.

========== ===== ==============================================================
Field      Bits  Meaning
========== ===== ==============================================================
token      0     commit token: this beat contains symbol 0 of the target superframe
slip       1     a timing slip happened in this beat (set by tr, zero before it)
lane       7:2   the symbol lane of symbol 0 in the token beat, before alignment
========== ===== ==============================================================

The token is injected by ctl (``cm_tok``, ``cm_tok_lane``) one clock after
the ADC beat that it marks, and it is only meaningful after a valid beat.
ingress, cdeq and tr switch their committed fields on the token beat.

Symbol-domain tags
~~~~~~~~~~~~~~~~~~

The symbol-domain tag bus ``*_tag`` is ``ZM_TAG_W`` = 36 + 4P bits wide.
mimo drives the token, slip, mark and moved bits and leaves the rest zero.
The sync tag stage fills in the frame fields from its superframe counter.

======= ============================= ==================================================================
Field   Bits                          Meaning
======= ============================= ==================================================================
token   0                             commit token, on the aligned beat whose lane 0 is symbol 0
slip    1                             a timing slip entered the equalizer with this beat
mark    2                             first beat with a new alignment shift or a new tap set from a row exchange or re-seed
trn     3                             training beat (superframe symbols 0 to 63)
plt     4                             pilot beat: lane 0 holds a pilot (the first beat of each 64-symbol block after the training)
sof     5                             first beat of a superframe
moved   6                             this token was moved to the next aligned beat after a rebase
sf      23:8                          superframe index from the sync counter
beat    35:24                         beat index within the superframe
ref_x   36+2P-1:36                    X reference symbol signs for the flagged lanes, two bits a lane
ref_y   36+4P-1:36+2P                 Y reference symbol signs, two bits a lane
======= ============================= ==================================================================

A reference symbol takes two bits, bit ``2k`` for the sign of I and bit
``2k+1`` for the sign of Q of lane k, where 1 is negative. On a training
beat every lane carries a reference. On a pilot beat only lane 0 does, and
the other reference bits are zero. On any other beat all reference bits are
zero.

Internal control signals
------------------------

======================= ========== =============================================================================
Signal                  From       Meaning
======================= ========== =============================================================================
``cfg_*``               ctl        the 32-bit contents of the static configuration register of the same name
``cm_pend_*``           ctl        the pending bank, stable from commit acceptance until the commit is done
``cm_tok``              ctl        token of the ADC beat of the clock before; ``cm_tok_lane`` gives the symbol lane
``cm_bank_lock``        ctl        high from commit acceptance until the commit is done; cdeq refuses bank writes
``seq_state``           ctl        the acquisition sequencer state (``ZM_SEQ_*``)
``seq_clear``           ctl        one-clock pulse on a restart from the wait state; loops and acquisition state return to their reset values, configuration and active committed fields are kept
``seq_reseed``          ctl        one-clock pulse: adapt re-seeds the Y row from the X row
``sy_shift``            sync       alignment shift in symbols (0 to P-1), taken by mimo on ``sy_shift_req``
``sy_shift_req``        sync       one-clock pulse; mimo applies the shift at the next beat and marks its first output beat
``sy_swap_req``         sync       one-clock pulse; adapt exchanges the X and Y rows and pushes the set with ``ad_taps_mark``
``mi_shift``            mimo       the alignment shift in use at the mimo output
``ad_taps_*``           adapt      the full tap set, taken by mimo at a beat boundary on ``ad_taps_load``
``ad_trk_*``            adapt      the tracker matrix, taken by mimo at a beat boundary on ``ad_trk_load``
``sy_found``            sync       level: the frame is acquired and the counter rebased; cleared on a new search
``sy_frame_ok``         sync       one-clock pulse: the training check passed on a superframe
``sy_frame_miss``       sync       one-clock pulse: the training check failed on a superframe
``sy_rebase``           sync       one-clock pulse: the superframe counter was rebased on a marked beat
``sy_corr_*``           sync       complex correlation sum with the matching reference, strobed on detection
``sy_quad_*``           sync       initial quadrant of each polarization (k x 90 degrees), strobed by ``sy_quad_valid``
``fo_coarse_done``      foe        level: a coarse estimate is applied
``fo_lock``             foe        level: the fine loop has settled
``cp_lock``             cpr        level: the quadrant is resolved and references agree
``cp_uncorrectable``    cpr        one-clock pulse: a quarter-turn error could not be corrected
``dm_tok``              demap      one-clock pulse: the token beat leaves the last unit
``tr_lock``             tr         level: the timing loop has settled
``ad_converged``        adapt      level: the current equalizer stage has converged (always high while the host owns the taps)
``ad_singular``         adapt      one-clock pulse: a singular 2x2 response was detected
``ad_reseed_done``      adapt      one-clock pulse: the re-seeded set has been pushed
``mo_los``              mon        level: loss of signal (low power or clipping)
``mo_watchdog``         mon        level: no valid beat for the programmed number of clocks
``mo_lol``              mon        level: loss of lock (frame misses, pilot EVM, uncorrectable slips)
======================= ========== =============================================================================

Unit memory windows
-------------------

ctl forwards an APB access that falls in a unit window as a request to
that unit: ``*_win_req`` is held high with ``*_win_we``, ``*_win_addr``
(the 32-bit word index within the window) and ``*_win_wdata`` stable until
the unit answers with a one-clock ``*_win_ack``, never in the same clock as
the rising edge of the request. ``*_win_rdata`` and ``*_win_err`` are valid
with the acknowledge. An error refuses the access, leaves the memory
unchanged, and ctl returns it as PSLVERR.

Framing
-------

A superframe is 16,384 symbols: a 64-symbol QPSK training sequence,
followed by 255 blocks of one pilot and 63 data symbols. Superframe symbol
n is a training symbol for n < 64. For n >= 64, with m = n - 64, it is the
pilot of block ``m / 64`` when ``m % 64`` is zero, and a data symbol
otherwise.

Each polarization has its own 23-bit LFSR with the polynomial
x^23 + x^18 + 1, seeded from ``SYNC_SEED_X`` or ``SYNC_SEED_Y`` at symbol 0
of every superframe. The state s[22:0] holds the seed. Each step outputs
s[22] and then shifts s left by one, with the new s[0] equal to
s[22] XOR s[17]. Output bits b0, b1, ... are used in order. Training
symbol k takes b(2k) for the sign of I and b(2k+1) for the sign of Q. Pilot
j takes b(128+2j) and b(129+2j). A bit of 0 gives a positive component and
a bit of 1 a negative one. Training and pilot symbols sit on the outer
corners of the current format: (+/-3 +/-3j)/sqrt(10) in 16QAM and
(+/-1 +/-j)/sqrt(2) in QPSK, so a format change keeps the average power.

Gray maps
~~~~~~~~~

A 16QAM symbol carries four bits, b0 and b1 on I and b2 and b3 on Q. On
each dimension the first bit is the sign (0 for positive) and the second
selects the magnitude (0 for the outer level 3, 1 for the inner level 1),
so the levels +3, +1, -1, -3 carry 00, 01, 11, 10. A QPSK symbol carries
b0 on the sign of I and b1 on the sign of Q.

LLR output
~~~~~~~~~~

Each LLR is 6-bit two's complement, saturated to -31 to +31, and positive
when the bit is more likely 0. ``llr_data`` packs bit j (0 to 3) of symbol
lane k of polarization p (0 for X, 1 for Y) at bits
``[((p*P + k)*4 + j)*6 +: 6]``. QPSK fills bits 0 and 1 and drives bits 2
and 3 to zero.

Hitless reconfiguration
-----------------------

The committed fields are the modulation format (cpr, adapt, demap, mon),
the CD bank select (cdeq), the active tap count (mimo, adapt), the step
sizes (adapt), the TR and FOE loop gains (tr, foe) and the test-phase count
(cpr). Each unit that uses a committed field holds its own active copy in a
``zm_commit_stage``, loaded from the pending bank on the valid beat that
carries the token at the unit input. The loaded value follows the token
through the unit's pipeline, so the beat with the token and every later
beat see the new value at every stage and every earlier beat sees the old
one. After reset every unit starts from the reset values of the active
bank.

The token is injected at the ingress input on the beat that reaches the
mimo output as beat 0 of the target superframe. ctl finds that beat by
counting the valid beats in flight between the ADC input and the sync tag
output against the sync superframe counter. From the mimo output on, the
token sits on the aligned beat whose lane 0 is symbol 0, so every
symbol-domain unit switches on exactly that symbol. The commit is done when
``dm_tok`` reports that the token has left demap.

Acquisition
-----------

The sequencer in ctl steps through the states below. ``seq_state`` is
broadcast to every unit, and each unit's section says what it does in each
state.

========== ====================================================================
State      Activity
========== ====================================================================
IDLE       sequencer disabled (``CTRL.SEQ_EN`` low)
WAIT       wait for signal (no LOS and no watchdog)
CMA        timing loop and blind equalizer adaptation run together
FRAME      frame search, alignment shift and polarization swap
FOE        coarse frequency estimate from the correlation sum, then the fine loop
CPR        phase search with quadrant resolution from the first references, and
           above P = 8 decision-directed FIR adaptation
RDE        radius-directed adaptation (16QAM only) up to P = 8, above it a wait
           for 128 beats of decisions
DD         decision-directed tracking until the lock criteria hold
LOCKED     ``llr_valid`` is high on every valid beat
========== ====================================================================
