Monitor (zm_mon)
================

zm_mon watches the link and tells the sequencer when to restart. It
raises loss of signal (LOS) from the ingress power and clip statistics and
from a fast check of the raw ADC beats for a dead input, a separate
watchdog when no ADC beat arrives for a programmed number of clocks, and
loss of lock (LOL) from frame misses, pilot EVM and uncorrectable slips. For the host it measures the SNR and EVM of each
polarization from the pilots, estimates the pre-FEC bit error ratio from
the training symbols, splits the frequency offset of zm_foe into its
coarse and fine parts, and records raw ADC samples or cpr output symbols
in a 4,096-entry capture buffer that you read through the capture window.

Every measurement taps a stream without changing it. The unit adds no
latency to the chain.

Ports
-----

============================= === ============= ================================================
Port                          Dir Width         Meaning
============================= === ============= ================================================
``adc_valid``                 in  1             ADC beat valid, for the watchdog, the dead input check and the capture
``adc_xi`` .. ``adc_yq``      in  2P x 8        raw ADC samples, for the dead input check and the capture
``ig_stat_valid``             in  1             strobe of the ingress statistics
``ig_power_x``, ``_y``        in  32            ingress power per polarization
``ig_clip_x``, ``_y``         in  16            ingress clip count per polarization
``sy_frame_miss``             in  1             training check failed on a superframe
``sy_frame_ok``               in  1             training check passed on a superframe
``sy_corr_valid``             in  1             strobe of the correlation sum that loads the coarse estimate in zm_foe
``cp_valid``                  in  1             cpr output beat valid
``cp_xi`` .. ``cp_yq``        in  P x 12        cpr output symbols
``cp_tag``                    in  ``ZM_TAG_W``  cpr output tags
``cp_uncorrectable``          in  1             uncorrectable slip pulse from cpr
``dm_tok``                    in  1             the commit token left zm_demap (commit done)
``cm_pend_format``            in  1             pending format, taken on the token beat
``fo_freq``                   in  32            frequency word F of zm_foe
``cfg_mon_los``               in  32            ``MON_LOS`` register
``cfg_mon_watchdog``          in  32            ``MON_WATCHDOG`` register
``cfg_mon_lol``               in  32            ``MON_LOL`` register
``cfg_mon_meas``              in  32            ``MON_MEAS`` register
``cfg_mon_cap_ctrl``          in  32            ``MON_CAP_CTRL`` register
``cfg_mon_cap_cmd``           in  3             bits 2:0 of a ``MON_CAP_CMD`` write, high for the one clock of the write
``seq_state``                 in  4             sequencer state
``seq_clear``                 in  1             sequencer clear pulse
``mo_win_*``                  --  --            capture window request and answer
``mo_los``                    out 1             loss of signal
``mo_watchdog``               out 1             no ADC beat for the programmed time
``mo_lol``                    out 1             loss of lock
``mo_status``                 out 32            ``MON_STATUS`` register
``mo_regs``                   out 13 x 32       the read-only measurement and capture registers, word k at ``[32k +: 32]``
============================= === ============= ================================================

``mo_regs`` carries the registers in the order of their word index
``ZM_MON_RO_*`` in ``zm_regs.vh``: SNR_X, SNR_Y, EVM, MSE_X, MSE_Y,
MEAS_STATUS, BER_X, BER_Y, BER_BITS, FREQ_COARSE, FREQ_FINE, CAP_STATUS and
CAP_FRAME. The register file shows each word as it was in the first access
clock of the read.

Loss of signal
--------------

LOS has three causes, and ``mo_los`` is the OR of them. Two come from the
ingress statistics. On every ``ig_stat_valid`` strobe they are evaluated
from the strobed values and held until the next strobe:

* low power, when ``ig_power_x[23:8]`` or ``ig_power_y[23:8]`` (the mean
  complex power in whole ADC LSB^2) is below ``MON_LOS.PWR_MIN``,
* clipping, when ``ig_clip_x`` or ``ig_clip_y`` is above
  ``MON_LOS.CLIP_MAX``.

Each is visible in ``MON_STATUS`` and in ``mo_los`` from the clock after
the strobe. The reset limit of 32 LSB^2 is 4 LSB rms per component, 6 dB
below the lowest input level that zm_ingress is specified for (8 LSB
rms), so the block acquires from reset values at every specified level.

The statistics period is 1,024 beats at P = 8, far longer than the chain
takes to turn a dead input into a slip at the cpr output. The third
cause, the dead input check, therefore looks at the raw ADC beats
directly. It takes sample lanes 0 to 3 of every valid beat, that is the
eight components XI and XQ (or YI and YQ) of four samples per
polarization, and calls the beat dead when, for X or for Y:

* the sum of the eight squared components is below ``MON_LOS.PWR_MIN``
  (a mean complex power a quarter of the LOS limit), or
* at least four of the eight components sit on a rail (-128 or 127).

The cause is set once four consecutive valid beats are dead and cleared
by the next valid beat that is not. Clocks without a beat do not break
the run. The beat is classified in the third clock after it is
presented and the run is counted in the fourth, so the cause
(``MON_STATUS.LOS_DEAD``) and ``mo_los`` rise in the fifth clock after
the fourth dead beat is presented and fall in the fifth clock after the
first live one. An all-zero input and a saturated input (every sample on
a rail) are both dead. A signal at the lowest specified level of 8 LSB
rms gives a dead beat with a probability of about 1e-4, so four in a
row come about once in 3e15 beats, roughly once in 100 days of traffic
at that level.

All three causes are zero after reset. They are not affected by
``seq_clear`` or by the sequencer state.

Watchdog
--------

A counter counts the clocks with ``adc_valid`` low and restarts from zero
on every clock with ``adc_valid`` high. It saturates at ``2^24 - 1``.
``mo_watchdog`` is high while the counter is at least
``MON_WATCHDOG.CLOCKS``, so it rises at the end of the ``CLOCKS``-th
consecutive clock without a beat and falls at the end of the first clock
with a beat. A ``CLOCKS`` of zero disables the watchdog.

Loss of lock
------------

The LOL causes are evaluated only while ``seq_state`` is DD or LOCKED. In
every other state and on ``seq_clear`` the causes, the miss count, the
frame check, the held results and the EVM block are cleared.

* Frame misses: ``sy_frame_miss`` increments a miss count and
  ``sy_frame_ok`` clears it. The cause is set while the count is at least
  ``MON_LOL.MISS_MAX``. A ``MISS_MAX`` of zero disables the cause.
* Pilot EVM: every valid pilot beat at the cpr output (``plt`` set)
  adds the error power of its pilot, lane 0 of each polarization, to a
  block sum per polarization, exactly as zm_demap forms it (reference
  levels +/-972 in 16QAM and +/-724 in QPSK, error saturated to 12 bits).
  Training beats do not count, because the training check judges them.
  A pilot counts only if ``seq_state`` was DD or LOCKED in the clock in
  which its beat is at the unit input. Its term reaches the block N clocks
  later (see Timing), so the first block after DD is entered holds no
  pilot from CPR, where zm_cpr can still be resolving the quadrant.
  A block is ``2^K`` pilots, where K is ``MON_LOL.EVM_SHIFT`` limited to
  10 in LOCKED and to 3 in DD. At the end of a block the mean
  ``M = sum >> K`` of each polarization is compared with
  ``16 * EVM_MAX^2``, and the result is over when either mean is greater.
  ``EVM_MAX`` is therefore the RMS error limit in units of 4 (0.39 % of
  the unit amplitude 1024). An ``EVM_MAX`` of zero makes every result
  clear. Blocks are short in DD because the sequencer leaves DD for
  LOCKED only after a result, which then comes at most eight pilots after
  the DD entry unless the frame is in doubt.
  When a pilot term arrives while the open block already holds ``2^K``
  pilots or more, because K was lowered, that block is dropped without a
  result and the pilot starts a new one. A block whose count is still
  below the new length ends when it reaches it, and a higher K lets the
  open block run on to the new length. Blocks of the new length therefore
  follow from the first pilot term after the change.
* Uncorrectable slips: a ``cp_uncorrectable`` pulse sets the cause, which
  stays set until it is cleared by a state change or ``seq_clear``.

``mo_lol`` is the registered OR of the three causes.
``MON_STATUS.EVM_VALID`` is set in the clock after the first EVM result
since DD was entered sets or clears the EVM cause, the clock in which that
result reaches ``mo_lol``, so the sequencer never sees it ahead of the
cause. It is cleared with the causes and, like ``mo_lol``, falls one
clock after them.

Held results
~~~~~~~~~~~~

A corrupted training ends the lock by frame misses. zm_cpr takes no
reference from a training while locked, and zm_foe drops the
update of a training that does not correlate, but a training that is only
partly corrupted can still move its frequency word, and the phase error
that follows can show as an uncorrectable slip or a bad EVM block within
a few clocks of the training. The sequencer must then see a frame loss,
so zm_mon holds the slip and EVM results while the frame is in doubt.
``MON_STATUS.LOL_HOLD`` shows the doubt one clock late. The frame is in
doubt while either of these holds:

* the training check of the superframe at the cpr output is open. It
  opens on a valid beat with ``sof`` and ``trn`` set, and it closes on
  ``sy_frame_ok`` or ``sy_frame_miss``, or at the end of the 16th clock
  after the last valid ``trn`` beat if neither came. zm_sync gives its
  result 7 clocks after the last training beat, so the 16 clocks only end
  a check that zm_sync dropped.
* ``MISS_MAX`` is not zero and the miss count is not zero.

While in doubt, an uncorrectable slip sets a held slip flag instead of
the slip cause, and the result of a block that ends is kept as the held
EVM result instead of setting the EVM cause. In the first clock without
doubt, a held slip sets the slip cause and a held EVM result becomes the
EVM cause, unless a block ends in that clock, whose own result is taken.
If the misses reach ``MISS_MAX`` first, the frame-miss cause ends the lock
and the state change discards the held results. A slip or a bad block
found during the training check of a healthy frame is therefore
reported when that check passes, 64/P + 8 clocks after the ``sof`` beat
for back-to-back beats.

Timing
~~~~~~

================================================ ==========================================================
Event at the unit input in clock c               Seen in
================================================ ==========================================================
``sy_frame_miss``, ``sy_frame_ok``                miss count in c + 1, ``LOL_MISS`` and ``LOL_HOLD`` in c + 2
``cp_uncorrectable`` without doubt                ``LOL_SLIP`` in c + 1
valid ``sof`` and ``trn`` beat                    ``LOL_HOLD`` in c + 2
pilot beat that ends an EVM block                 the block result is taken in c + N, ``LOL_EVM`` in c + N + 1, ``EVM_VALID`` in c + N + 2
a cause seen in clock c                           ``mo_lol`` and ``MON_STATUS.LOL`` in c + 1
================================================ ==========================================================

N is the latency of the pilot error power, ``5 + ceil(log2(P) / 2)``
clocks (6, 7, 7 and 8 at P = 4, 8, 16 and 64), and doubt is judged in the
clock in which a result is taken. The block length (from ``MON_LOL`` and
``seq_state``) and the limit are taken as they were one clock before the
clock in which a pilot term arrives, which for the term that ends a block
is the clock of the result. The test of ``EVM_MAX`` for zero is taken
from the clock of the result.

The reset ``EVM_MAX`` of 18.75 % stands for a pilot SNR of about 14.5 dB.
Below that the EVM cause is set by nearly every block, and the sequencer
stays in DD (the interface specification gives the margin that the short
DD blocks need), so you must raise ``EVM_MAX`` to run a link at a lower SNR (for
example ``0x80``, 50 %, for a QPSK link at 10 dB). This fast EVM check
is separate from the SNR and EVM measurement below, which the host reads.

The format used for the reference levels of the LOL check, the SNR and
EVM measurement and the BER estimate is taken from ``cm_pend_format`` on
the valid cpr output beat with the ``token`` tag. After reset it is QPSK.
Each beat is measured in its own format, so a commit changes the
references on exactly the token beat.

Frames and blocks
-----------------

The SNR and EVM measurement and the BER estimate both run on the valid
beats at the cpr output and average over whole superframes, as told by
the ``sof`` tag. They run in every sequencer state, because the tags come
from the flywheel counter of zm_sync. You should read them only while the
sequencer is LOCKED (``STATUS.LOCKED``).

Each of the two measurements has its own window of ``2^S`` superframes,
where S is ``MON_MEAS.SNR_SHIFT`` for the SNR and EVM and
``MON_MEAS.BER_SHIFT`` for the BER. The beats are taken in order, and each
measurement keeps an open flag, a superframe count ``n`` and its own copy
``s`` of S:

* A valid beat with ``sof`` set first closes the open window if
  ``n = 2^s``, or else increments ``n`` when a window is open. If no window
  is open (after reset, after ``seq_clear`` or because the beat closed
  one), the beat opens a window with ``n = 1``, empty sums and ``s``
  taken from the register in the clock of the beat.
* Every valid beat of an open window then adds its contribution,
  including the beat that opened it.

So a window spans exactly ``2^s`` superframes from one ``sof`` beat to
the next ``sof`` beat that starts a window, and a change of the shift
applies from the next window. ``seq_clear`` discards the open window of
both measurements without publishing it, and a beat presented in the
clock of ``seq_clear`` is taken after the clear. A window is published
only if it contains exactly the expected number of reference symbols
(below). If it does not, which happens when zm_sync rebases its counter
inside the window, the window is dropped and a drop count is incremented
instead.
Reset clears the windows, the published registers and the counts.

SNR and EVM
-----------

Every valid beat with ``plt`` set contributes its pilot, lane 0 of each
polarization. With the pilot components ``I`` and ``Q`` (12-bit two's
complement, ``cp_xi[11:0]`` and ``cp_xq[11:0]`` for X), the reference sign
bits ``ref_x[1:0]`` (bit 0 for I, bit 1 for Q, 1 for negative) and the
corner level ``L`` (972 in 16QAM, 724 in QPSK, in the format of the beat),
the error power is exact::

   eI = I - (ref bit 0 ? -L : L)         (13-bit signed)
   eQ = Q - (ref bit 1 ? -L : L)
   p  = eI^2 + eQ^2                     (25-bit unsigned)

Y is formed in the same way from ``cp_yi``, ``cp_yq`` and ``ref_y``. A
window adds ``p`` into a 48-bit sum ``E`` per polarization and counts the
pilots in ``NP`` (24 bits, the same for both polarizations). A window of
``2^s`` superframes expects ``NP = 255 * 2^s`` pilots. When it closes with
that count, the mean error power of each polarization is::

   M = floor(E * 257 / 2^(16 + s))      (25 bits)

because 257 / 2^16 stands for 1/255 (0.002 % low). From M, with the unit
symbol power ``ZM_SYM_ONE^2 = 2^20`` taken as the signal power:

====== ========================================== ================ ====================================
Result Arithmetic                                 Format           Meaning
====== ========================================== ================ ====================================
MSE    ``M``                                      unsigned integer mean pilot error power, 2^20 is 0 dB
SNR    ``min(floor(2^28 / M), 2^24 - 1)``         unsigned 16.8    linear SNR, ``2^20 / M``
EVM    ``min(floor(sqrt(M * 2^12)), 2^16 - 1)``   unsigned 0.16    RMS EVM, ``sqrt(M / 2^20)``
====== ========================================== ================ ====================================

``floor(sqrt(x))`` is the exact integer square root. An M of zero gives
the largest SNR, ``2^24 - 1``, and an EVM of zero. The SNR in dB is
``10 * log10(SNR / 256)`` and the EVM in percent is ``100 * EVM / 65536``.
SNR is computed by ``zm_recip`` (``IN_W = 25``, ``OUT_W = 24``,
``FRAC = 28``) and EVM by a multicycle square root. Because the pilots sit
on the outer corners, noise and phase error are measured on the corner
amplitude, and M is the error power per symbol relative to the average
symbol power of both formats.

The registers ``MON_SNR_X``, ``MON_SNR_Y``, ``MON_EVM``, ``MON_MSE_X`` and
``MON_MSE_Y`` and the count ``MON_MEAS_STATUS.BLOCKS`` all change in the
same clock, at most 64 clocks after the closing ``sof`` beat is at the
unit input. A dropped window increments ``MON_MEAS_STATUS.SNR_DROPS``
instead and leaves the five registers unchanged.

BER estimate
------------

Every valid beat with ``trn`` set contributes all P lanes of each
polarization, and every component ``y`` (I or Q, 12-bit) is decided as
zm_demap would decide it. With the reference sign bit ``r`` of that
component:

* the sign bit is in error when ``(y < 0) != r`` (zero counts as
  positive),
* in 16QAM the level bit is in error when ``-648 < y < 648``, because the
  reference is always an outer level.

A QPSK training symbol carries 2 bits and a 16QAM training symbol 4 bits,
in the format of its beat. A window adds the bit errors of each
polarization into a 24-bit count per polarization, and the bits of one
polarization into a 24-bit bit count (the same for X and Y). It also
counts the training symbols of one polarization and expects
``64 * 2^s``. When it closes with that count, ``MON_BER_X``,
``MON_BER_Y``, ``MON_BER_BITS`` and ``MON_MEAS_STATUS.WINDOWS`` change in
the same clock, at most 64 clocks after the closing ``sof`` beat is at the
unit input. Otherwise ``MON_MEAS_STATUS.BER_DROPS`` is incremented.

The estimate is ``MON_BER_X / MON_BER_BITS``. In QPSK it estimates the
BER of the data directly: the training symbols see the same noise as the
data, so ``MON_BER_X + MON_BER_Y`` is a Poisson count whose mean is the
data BER times ``2 * MON_BER_BITS``. The testbench holds the count of a
window to the two-sided 99.9 % Poisson interval around the data BER that
the decoder model counts over the superframes at the same SNR. In 16QAM
the estimate is taken on corner symbols only, which have two nearest
neighbours instead of the average of three, so at a given SNR it reads
about two thirds of the BER of random data. A window of ``2^15``
superframes holds up to ``2^23`` bits, so no count overflows.

Frequency readout
-----------------

zm_foe holds one frequency word F, 24-bit two's complement in turns per
symbol times 2^24, so one step is ``2^-24`` Rs (1.526 kHz at 25.6 GBd) and
``2^22`` is +0.25 Rs. ``MON_FREQ`` reads F directly. zm_mon splits it into
the coarse estimate and the part that the fine loop and the training
corrections have added since:

* The coarse word C is loaded with ``fo_freq[23:0]`` in the ninth clock
  after an ``sy_corr_valid`` strobe, the clock in which zm_foe first
  shows the new estimate. ``seq_clear`` and reset set C to zero, and
  ``seq_clear`` wins over a load in the same clock.
* The fine word is ``(F - C) mod 2^24``.

``MON_FREQ_COARSE`` and ``MON_FREQ_FINE`` read C and the fine word, each
sign extended to 32 bits. Both are registered from the same clock, so in
every clock their sum modulo 2^24 is F of the previous clock. To convert,
multiply by ``Rs / 2^24``.

While the sequencer is LOCKED on a link at 18 dB with a
linewidth-symbol-period product of 2e-5, a single read of ``MON_FREQ`` or
``FOE_FREQ`` lies within 2.4e-4 Rs of the carrier offset.

Capture buffer
--------------

The capture buffer holds 4,096 entries of 32 bits. It is written a whole
beat at a time, 2P entries in one row, so it holds ``R = 2048 / P``
consecutive beats (512, 256, 128 and 32 beats at P = 4, 8, 16 and 64).
The source is chosen by ``MON_CAP_CTRL.SOURCE``:

======== ============================ =================== ====================================================
SOURCE   Beats written                Entry k of a beat   Entry format
======== ============================ =================== ====================================================
0 raw    every ``adc_valid`` beat     T/2 sample k        bits 7:0 XI, 15:8 XQ, 23:16 YI, 31:24 YQ, as at the ADC port
1 symbol every valid cpr output beat  X lane k (k < P),   bits 15:0 I and 31:16 Q, each sign extended from 12 bits
                                      Y lane k - P
======== ============================ =================== ====================================================

Beats with ``valid`` low are not written, so the record holds
consecutive valid beats however the beats are spaced.

Capture sequence
~~~~~~~~~~~~~~~~

The capture has four states, shown in ``MON_CAP_STATUS.STATE``:

====== ===== ==============================================================
State  Code  Behaviour
====== ===== ==============================================================
IDLE   0     no record, window reads are refused
ARMED  1     every source beat is written, waiting for the trigger
POST   2     triggered, writing the beats after the trigger
DONE   3     the record is complete and can be read
====== ===== ==============================================================

1. Write ``MON_CAP_CTRL`` with the source, the trigger enables and the
   pre-trigger depth PRE in beats. These are sampled by the ARM command,
   and a write while a capture runs applies to the next one.
2. Write ``MON_CAP_CMD`` with ARM set. The state becomes ARMED in the
   clock of ``pready``, and the first beat written is the first source
   beat presented at the unit input in that clock or later.
3. The capture triggers on a host TRIGGER command or on an enabled event.
   The trigger beat is the first source beat presented in the clock after
   the event or later. It is written like every other beat, and the state
   moves to POST with it.
4. After ``R - K`` beats from the trigger beat on, the trigger beat
   included, the state becomes DONE, where K is the number of beats kept
   before the trigger beat: ``K = min(PRE', B)``, with ``PRE' = min(PRE,
   R - 1)`` and B the number of beats written since ARM before the trigger
   beat. The record is therefore always R beats long, and the trigger beat
   is beat K of it.
5. ``MON_STATUS.CAPTURE`` (bit 24) is high in DONE, and its rise raises
   the ``CAPTURE`` interrupt. DONE is entered at most three clocks after
   the last beat of the record is presented.

The trigger events are:

======= ======== ==================================================================================
Cause   Code     Event in a clock (the enable bit of ``MON_CAP_CTRL`` must be set)
======= ======== ==================================================================================
HOST    1        a ``MON_CAP_CMD`` write with TRIGGER set, in its first access clock (always enabled)
LOL     2        ``mo_lol`` rises
SLIP    3        a valid cpr output beat with the ``slip`` tag, or a ``cp_uncorrectable`` pulse
LOS     4        the OR of ``mo_los`` and ``mo_watchdog`` rises
COMMIT  5        ``dm_tok`` (a commit is done)
======= ======== ==================================================================================

"Rises" means high in this clock and low in the clock before, and after
reset the clock before counts as low. Events count only in ARMED. When
events of several causes come in one clock, the lowest code is recorded.
In POST, and in ARMED once a trigger is pending, any further host trigger
or enabled event is ignored and sets ``MON_CAP_STATUS.MISSED``. In IDLE
and DONE every trigger is ignored without a flag, and so is every event in
the clock of an ARM command (a TRIGGER in the same write is the
exception given below).

``MON_CAP_STATUS`` records the state, the source and cause of the record,
MISSED and K. For a symbol record ``MON_CAP_FRAME`` holds the superframe
index and beat index tags of the trigger beat, and for a raw record it
reads zero.

Commands
~~~~~~~~

``MON_CAP_CMD`` is write-only and reads zero. Its bits act in the clock
of the write, and several can be set at once.

================================= ============================================================
Command                           Outcome
================================= ============================================================
ARM                               from any state: start a new capture in ARMED, clear MISSED, CAUSE, K and CAP_FRAME
ARM and TRIGGER                   start a capture with the trigger pending, so the first beat written is the trigger beat (K = 0)
TRIGGER in ARMED                  trigger with cause HOST
TRIGGER in IDLE or DONE           ignored
TRIGGER in POST                   ignored, MISSED set
ABORT                             from any state: go to IDLE, the record is lost
ABORT with ARM or TRIGGER         ABORT wins
================================= ============================================================

Reading the record
~~~~~~~~~~~~~~~~~~

Word w of the capture window (byte address ``0x4000 + 4w``, w from 0 to
4,095) is entry ``w mod 2P`` of beat ``floor(w / 2P)`` of the record,
counted from the oldest beat, so you read the record in time order
starting at the window base. The unit rotates the address; the RAM row
that holds the oldest beat is not visible.

=============================================== =====================================================
Window access                                   Outcome
=============================================== =====================================================
read in DONE                                    the entry, no error
read in IDLE, ARMED or POST                     refused, PSLVERR, ``prdata`` zero, the capture goes on
any write                                       refused, PSLVERR, the buffer is unchanged
=============================================== =====================================================

Every request is answered with a one-clock ``mo_win_ack`` in the third
clock after the first clock in which ``mo_win_req`` is high (a request
first seen in clock c is answered in clock c + 3), with ``mo_win_rdata``
and ``mo_win_err`` valid in that clock. The request must be dropped in
the clock after the acknowledge. Because APB transfers do not overlap, a
window read never meets a command, and the buffer has one port: it is
written only in ARMED and POST and read only in DONE.

Buffer organization
~~~~~~~~~~~~~~~~~~~

The buffer is one ``zm_ram`` of R rows by 64P bits, entry k of a row in
bits ``[32k +: 32]``. The wrapper maps it onto the one-port ASAP7 macros,
tiled side by side and, where R exceeds the macro depth, stacked:

== === ============ ===================== ======
P  R   Row          Macro                 Count
== === ============ ===================== ======
4  512 256 bits     ``fakeram7_256x256``  2
8  256 512 bits     ``fakeram7_256x256``  2
16 128 1,024 bits   ``fakeram7_128x64``   16
64 32  4,096 bits   ``fakeram7_64x256``   16
== === ============ ===================== ======

At P = 64 only half of each macro's rows are used, because the platform
has no macro shallower than 64 rows. A row is written on every beat, so
a macro needs no write mask.

``zm_ram`` is the shared one-port RAM wrapper (read before write, no
reset, read data in the clock after the enable and held until the next
one). An array of at most 4,096 bits stays in flops. A larger one is tiled
from one macro shape, chosen in this order:

==================================== =====================
Shape                                Macro
==================================== =====================
depth up to 64                       ``fakeram7_64x256``
depth up to 128                      ``fakeram7_128x64``
width up to 39 and depth above 256   ``fakeram7_2048x39``
width of 256 or more                 ``fakeram7_256x256``
any other                            ``fakeram7_256x32``
==================================== =====================

The tiles are placed side by side for the width and stacked for the
depth, and the wrapper selects the stacked tile by the upper address
bits. The simulation models of the macros are in ``rtl/common/macros``.
They are listed with the sources for simulation, lint and elaboration,
and a synthesis run must leave them out and read the macros from the
platform's libraries instead.

Reset
-----

While ``rst_n`` is low every cause, count, window, published register and
output is zero, the capture is IDLE and no window request is answered.
The buffer contents are not reset, and no record exists after reset. The
watchdog counter starts from zero when reset ends, so ``mo_watchdog`` can
rise at the earliest ``CLOCKS`` clocks later.

Registers
---------

``MON_LOS`` (read and write, reset ``0x0040_0020``):

======== ===== ====== ====================================================
Field    Bits  Reset  Meaning
======== ===== ====== ====================================================
PWR_MIN  15:0  0x20   low-power limit on bits 23:8 of the power readout
CLIP_MAX 31:16 0x40   clip count limit per statistics period
======== ===== ====== ====================================================

``MON_WATCHDOG`` (read and write, reset ``0x0000_1000``):

====== ===== ====== ==================================================
Field  Bits  Reset  Meaning
====== ===== ====== ==================================================
CLOCKS 23:0  4096   clocks without ``adc_valid`` before the watchdog fires
====== ===== ====== ==================================================

``MON_LOL`` (read and write, reset ``0x0006_3003``):

========== ===== ===== ==================================================
Field      Bits  Reset Meaning
========== ===== ===== ==================================================
MISS_MAX   3:0   3     consecutive frame misses for loss of lock
EVM_MAX    15:8  0x30  RMS pilot error limit, units of 4 (18.75 %)
EVM_SHIFT  19:16 6     EVM block of ``2^EVM_SHIFT`` pilots, values above 10 act as 10, above 3 as 3 in DD
========== ===== ===== ==================================================

``MON_STATUS`` (read only):

========= ===== ======================================================
Field     Bits  Meaning
========= ===== ======================================================
LOS       0     ``mo_los``
LOS_LOW   1     low-power cause
LOS_CLIP  2     clipping cause
WATCHDOG  3     ``mo_watchdog``
LOL       4     ``mo_lol``
LOL_MISS  5     frame-miss cause
LOL_EVM   6     pilot EVM cause
LOL_SLIP  7     uncorrectable-slip cause
MISSES    11:8  consecutive frame misses, saturating at 15
LOS_DEAD  12    dead input cause
LOL_HOLD  13    the frame was in doubt in the clock before
EVM_VALID 14    an EVM result has been taken since DD was entered
UNCORR    23:16 ``cp_uncorrectable`` pulses since reset, saturating at 255
CAPTURE   24    the capture is DONE
========= ===== ======================================================

``MON_MEAS`` (read and write, reset ``0x0000_0402``):

========== ===== ===== ==================================================
Field      Bits  Reset Meaning
========== ===== ===== ==================================================
SNR_SHIFT  3:0   2     SNR and EVM window of ``2^SNR_SHIFT`` superframes
BER_SHIFT  11:8  4     BER window of ``2^BER_SHIFT`` superframes
========== ===== ===== ==================================================

The shifts take every value from 0 to 15. The other bits are held but
not used.

Read-only measurement registers (all zero after reset):

=================== ======= ========== ===== ====================================================
Register            Address Field      Bits  Meaning
=================== ======= ========== ===== ====================================================
``MON_SNR_X``       0x0218  SNR        23:0  X SNR, unsigned 16.8
``MON_SNR_Y``       0x021C  SNR        23:0  Y SNR, unsigned 16.8
``MON_EVM``         0x0220  X          15:0  X RMS EVM, unsigned 0.16
\                           Y          31:16 Y RMS EVM, unsigned 0.16
``MON_MSE_X``       0x0224  MSE        24:0  X mean pilot error power M
``MON_MSE_Y``       0x0228  MSE        24:0  Y mean pilot error power M
``MON_MEAS_STATUS`` 0x022C  BLOCKS     7:0   SNR windows published, wrapping
\                           SNR_DROPS  15:8  SNR windows dropped, wrapping
\                           WINDOWS    23:16 BER windows published, wrapping
\                           BER_DROPS  31:24 BER windows dropped, wrapping
``MON_BER_X``       0x0230  ERRORS     23:0  X bit errors of the last BER window
``MON_BER_Y``       0x0234  ERRORS     23:0  Y bit errors of the last BER window
``MON_BER_BITS``    0x0238  BITS       23:0  bits of one polarization in the last BER window
``MON_FREQ_COARSE`` 0x023C  FREQ       31:0  coarse frequency C, sign extended
``MON_FREQ_FINE``   0x0260  FREQ       31:0  fine frequency ``F - C``, sign extended
=================== ======= ========== ===== ====================================================

``MON_CAP_CTRL`` (read and write, reset ``0x0000_0000``):

========== ===== ===== ==================================================
Field      Bits  Reset Meaning
========== ===== ===== ==================================================
SOURCE     0     0     0 raw ADC samples, 1 cpr output symbols
EN_LOL     4     0     trigger on the rise of ``mo_lol``
EN_SLIP    5     0     trigger on a slip tag or an uncorrectable slip
EN_LOS     6     0     trigger on the rise of the OR of ``mo_los`` and ``mo_watchdog``
EN_COMMIT  7     0     trigger when a commit is done
PRE        24:16 0     pre-trigger depth in beats, values from R up act as R - 1
========== ===== ===== ==================================================

``MON_CAP_CMD`` (write only, reads zero):

======= ==== ==========================================
Field   Bits Meaning
======= ==== ==========================================
ARM     0    start a capture
TRIGGER 1    host trigger
ABORT   2    stop and discard the capture
======= ==== ==========================================

``MON_CAP_STATUS`` (read only, zero after reset):

======== ===== ==========================================================
Field    Bits  Meaning
======== ===== ==========================================================
STATE    1:0   0 IDLE, 1 ARMED, 2 POST, 3 DONE
SOURCE   2     source of the current or last capture
MISSED   3     a trigger was ignored since ARM
CAUSE    6:4   cause code of the trigger, set with the event, 0 until then
PRE      24:16 K, beats of the record before the trigger beat
======== ===== ==========================================================

``MON_CAP_FRAME`` (read only, zero after reset and on ARM):

===== ===== ==============================================================
Field Bits  Meaning
===== ===== ==============================================================
SF    15:0  ``sf`` tag of the trigger beat (symbol records)
BEAT  27:16 ``beat`` tag of the trigger beat (symbol records)
===== ===== ==============================================================
