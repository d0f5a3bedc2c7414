Frame synchronization (zm_sync)
===============================

zm_sync finds the superframe in the equalizer output, orders the alignment
shift and the polarization swap that make the stream frame aligned, and
tags every beat with its position in the superframe. It also checks the
training at the phase recovery output once per superframe, which resolves
the initial quadrant and reports lost frames.

The unit has three parts:

* The correlator and search control work on a side copy of the mimo
  output and add nothing to the main path.
* The tag stage sits in the main path between zm_mimo and zm_foe and adds
  one clock. It numbers the beats with the flywheel counter.
* The training check reads the cpr output stream.

Ports
-----

=================================== === ================ ==============================================================
Port                                Dir Width            Meaning
=================================== === ================ ==============================================================
``clk``                             in  1                clock
``rst_n``                           in  1                active-low asynchronous reset
``mi_valid``                        in  1                equalizer output beat valid
``mi_xi`` .. ``mi_yq``              in  P x 12           equalizer output symbols, lane 0 in the low bits
``mi_tag``                          in  ``ZM_TAG_W``     tags from zm_mimo (token, slip, mark, moved)
``mi_shift``                        in  log2(P)          alignment shift of the last valid mimo output beat
``cp_valid``                        in  1                phase recovery output beat valid
``cp_xi`` .. ``cp_yq``              in  P x 12           phase recovery output symbols
``cp_tag``                          in  ``ZM_TAG_W``     tags of the phase recovery output beat
``cfg_sync_ctrl``                   in  32               ``SYNC_CTRL`` register
``cfg_sync_seed_x``                 in  32               ``SYNC_SEED_X`` register, bits 22:0 used
``cfg_sync_seed_y``                 in  32               ``SYNC_SEED_Y`` register, bits 22:0 used
``seq_state``                       in  4                sequencer state
``seq_clear``                       in  1                sequencer clear pulse
``sy_valid``                        out 1                tagged beat valid
``sy_xi`` .. ``sy_yq``              out P x 12           symbols, unchanged
``sy_tag``                          out ``ZM_TAG_W``     tags with the frame fields filled in
``sy_shift``                        out log2(P)          absolute alignment shift, taken by mimo on ``sy_shift_req``
``sy_shift_req``                    out 1                one-clock alignment request
``sy_swap_req``                     out 1                one-clock row exchange request to zm_adapt
``sy_yshift``                       out 3                signed Y row shift in symbols, taken on ``sy_yshift_req``
``sy_yshift_req``                   out 1                one-clock Y row shift request to zm_adapt
``sy_corr_valid``                   out 1                one-clock strobe for ``sy_corr_re`` and ``sy_corr_im``
``sy_corr_re``, ``sy_corr_im``      out 32               correlation sum with the matching reference, sign extended
``sy_quad_x``, ``sy_quad_y``        out 2                initial quadrant of each polarization
``sy_quad_valid``                   out 1                one-clock strobe for ``sy_quad_x`` and ``sy_quad_y``
``sy_found``                        out 1                the frame is acquired and the counter rebased
``sy_frame_ok``                     out 1                one-clock pulse, the training check passed
``sy_frame_miss``                   out 1                one-clock pulse, the training check failed
``sy_rebase``                       out 1                one-clock pulse, the counter was rebased on a marked beat
``sy_status``                       out 32               ``SYNC_STATUS`` register
``sy_misses``                       out 32               ``SYNC_MISSES`` register
=================================== === ================ ==============================================================

``sy_yshift`` and ``sy_yshift_req`` are not in the stream contract of the
architecture. They carry the Y row correction described under Y
alignment, and zm_adapt takes them.

Registers
---------

``SYNC_CTRL`` (reset ``0x3003_0C00``):

========== ======= ===== ========================================================================
Field      Bits    Reset Meaning
========== ======= ===== ========================================================================
THRESH     11:0    3072  correlation threshold as a fraction of 4096
YALIGN     16      1     order a Y row shift when the X and Y outputs are one or two symbols apart
SWAP       17      1     order a row exchange when the frame is found on the crossed references
AGREE      30:24   48    training symbols (of 64) that must agree in the best quadrant
========== ======= ===== ========================================================================

``SYNC_SEED_X`` and ``SYNC_SEED_Y`` hold the 23-bit LFSR seeds of the two
polarizations (reset ``ZM_SEED_X`` and ``ZM_SEED_Y``). Change them only
while the unit is not searching and no frame is found.

``SYNC_STATUS`` (read only):

========== ======= ========================================================================
Field      Bits    Meaning
========== ======= ========================================================================
FOUND      0       ``sy_found``
SEARCH     1       the search ran in the clock before (SEARCH or HOLD state)
SWAPPED    2       the last detection was on the crossed references
QUAD_OK    3       the quadrants have been reported since the last rebase
QUAD_X     5:4     last ``sy_quad_x``
QUAD_Y     7:6     last ``sy_quad_y``
STATE      11:8    search state (table below)
SHIFT      21:16   last ``sy_shift``
YSHIFT     26:24   last ``sy_yshift``
========== ======= ========================================================================

``SYNC_MISSES`` counts ``sy_frame_miss`` pulses since reset. It saturates
at ``2^32 - 1`` and is not cleared by ``seq_clear``.

Differentials
-------------

The correlator sees the mimo output as one running stream of symbols per
polarization, numbered in order across valid beats. For output S (X or Y)
and stream position n, the symbol ``s[n] = (I, Q)`` is cut to 8 bits and
the differential is formed:

::

   q[n]  = (I >>> 4, Q >>> 4)
   dr[n] = (qI[n] qI[n-1] + qQ[n] qQ[n-1]) >>> 6
   di[n] = (qQ[n] qI[n-1] - qI[n] qQ[n-1]) >>> 6

``>>>`` is an arithmetic shift right (floor). Both parts lie in -508 to 512.
The symbol before the first valid beat of a search is zero. The magnitude
of a complex value z is approximated as

::

   mag(z) = max(|zr|, |zi|) + (min(|zr|, |zi|) >> 1)

References
----------

Training symbol k (0 to 63) of reference R (X or Y) takes the LFSR bits
b(2k) and b(2k+1) of the seed of R. Its quadrant is ``a[k] = 0, 1, 2, 3``
for the sign pairs (I, Q) = (+,+), (-,+), (-,-), (+,-). The reference
differential of index k (1 to 63) is the quadrant step

::

   u_R[k] = (a[k] - a[k-1]) mod 4

The references are recomputed from the seed registers every clock and
registered, so a seed write takes effect two clocks later. The register
also loads while reset is asserted, so the first beat after reset already
carries the references of the seed registers' reset values.

Correlation
-----------

The search runs on a coarse copy of the differentials, and the full
precision sum is formed only for the candidates that the search picks.

Each differential is cut to one of eight codes by its angle. With
``hi = max(|dr|, |di|)`` and ``lo = min(|dr|, |di|)``:

::

   2 lo <  hi, |dr| > |di|   c = (3 sgn(dr), 0)
   2 lo <  hi, |dr| < |di|   c = (0, 3 sgn(di))
   2 lo >= hi                c = (2 sgn(dr), 2 sgn(di))

where ``sgn`` is -1 for a negative part and +1 otherwise, zero included.
The codes lie on the axes and the diagonals, all with ``mag(c) = 3``, and
a quarter turn maps the set onto itself. A quarter-turn rotation of a
differential therefore rotates its code the same way, except on the
decision edges.

For output S, reference R and candidate position n0 (the stream position
of training symbol 0), the unit forms

::

   Q_SR(n0) = sum over k = 1..63 of rot(c_S[n0+k], u_R[k])
   C_SR(n0) = sum over k = 1..63 of rot(d_S[n0+k], u_R[k])
   A_S(n0)  = sum over k = 1..63 of mag(d_S[n0+k])

where ``rot(z, u)`` multiplies by ``(-j)^u``: u = 1 maps (r, i) to (i, -r),
u = 2 to (-r, -i) and u = 3 to (-i, r). The sums are exact. Each part of
Q lies in -189 to 189, C fits 17 bits signed and A 16 bits unsigned.
Every candidate position is evaluated, P per beat, for the four pairs
XX, YY, XY and YX (output first, reference second). A candidate is
complete when symbol ``n0 + 63`` has arrived, so the P candidates of a
beat are those whose last symbol lies in that beat.

A candidate passes the threshold when

::

   mag(Q_SR(n0)) * 4096 > THRESH * 189

and ``A_S(n0) >= 256``. The ratio ``mag(Q)/189`` is 1 when all 63 codes
agree after the reference steps are taken out. On the training every
differential carries the same carrier turn ``2*pi*f*T``, so the codes
agree at any frequency offset, and only noise that moves a code to a
neighbour lowers the ratio. On a turn near a decision edge the codes
split between two neighbours, and ``mag()`` of their sum still comes to
about 189. The comparison is strict, so an all-zero input never passes.

The energy rule keeps out signals of a few LSB. The DC that the chain
leaves on an all-zero ADC input gives differentials of 0 and -1 from the
floor of the shift, whose codes repeat, and A stays far below 256 for
them. On the training A is several thousand. A constant input that is
large enough to pass the energy rule (a saturated one) gives one code
throughout, and its ratio is set by the balance of the reference steps.
It is 0.14 for the reset X seed and 0.19 for the reset Y seed, on every
code.

The threshold margins are measured on the model by
``test_model_sync`` (``test_threshold_margins``), on ten superframes per
offset, at offsets of 0, 1/16, 1/8, +0.24 and -0.24 Rs for QPSK. The
training column gives the smallest ratio at the true position, and the
data column the largest ratio of any other window, over all four pairs.

=========================================== ============= ============
Signal                                      Training      Data windows
=========================================== ============= ============
QPSK at 20 dB                               1.00          0.51
QPSK at 10 dB                               0.89          0.50
QPSK at 8 dB                                0.84          0.50
16QAM at 20 dB, 0.05 and +/-0.24 Rs         1.00          0.48
=========================================== ============= ============

The probe records of the top-level cases (``ZM_PROBE_DUMP``) were replayed
with ``python3 -m zmdv.sync_margins``. With the 16QAM equalizer output of
``test_top_acquire[Acquire16qam1602]`` (20 dB), the best data window of
each pair scores 0.52 (XX), 0.44 (YY), 0.45 (XY) and 0.48 (YX) over seven
superframes, against 1.00 on every training after the equalizer has
converged. Over the equalizer output of all six ``test_top_acquire``
cases, ``test_top_blind[Blind16qam]``,
``test_top_directed[SwappedPolarization]`` and
``test_top_directed[FrequencySignChange]``, no data window exceeds 0.53
(``AcquireQpsk1101``, XX). In ``FrequencySignChange`` the first training
after the offset turns from +0.24 to -0.24 Rs scores 0.95. Every code
counts alike, so a few outer 16QAM symbols cannot dominate a window as
they do in the full precision sum. The reset threshold of 0.75 keeps a
margin of about 0.14 below the training at 10 dB and 0.22 above the data.
A threshold of 0.5 would pass the best data windows.

The codes are formed once per symbol. The coarse sums are formed in
direct form: for every candidate lane, each of the eight parts (four
pairs, real and imaginary) has its own pipelined tree of 63 three-bit
terms, with levels of 5, 7 and 9 bits. The rotations are swaps and sign
changes of the codes. The energies are not summed per lane. The unit
keeps a running sum ``R[n]`` of ``mag(d[n])`` per output, modulo 2^16,
formed per beat by a parallel prefix (two levels per clock) and the sum
of the earlier beats, and

::

   A_S(n0) = (R[n0 + 63] - R[n0]) mod 2^16

which is exact because no energy reaches 2^16.

For each pair and beat, the passing candidate with the largest
``mag(Q)`` is its peak, the lowest lane on a tie. Of the four peaks of a
beat, the one with the largest ``mag(Q)`` gets its ``C``, the earlier pair
in the order XX, YY, XY, YX on a tie. The sum is formed from a delayed
copy of the differentials by one full precision tree per part. A pair
whose peak scored below another pair in the same beat cannot win the hold
window (see below), so the winner always has its ``C``. The references
are taken from the seed registers at run time, so the trees cannot share
terms between lanes or pairs.

Search and peak choice
----------------------

The search runs while ``seq_state`` is FRAME and no frame is found. It
starts when ``seq_state`` enters FRAME, which also clears ``sy_found``.
The correlator runs only in the SEARCH and HOLD states and is held in
every other state to save power. Each time it starts it refills its
history, so candidates are tested from valid beat ``ceil(62 / P) + 2`` of
the search on (beat 18, 10, 6 and 3 at P = 4, 8, 16 and 64). A training
whose window reaches back before that beat is not detected, and the search
finds the next one a superframe later. The first beat of a search is the
first valid beat after the clock that starts it: the clock in which
``seq_state`` enters FRAME, the clock of the last SETTLE beat, or the clock
of the beat that ends ALIGN or SWAP without its mark. SETTLE counts its 64
valid beats from the clock after ORDER, and ALIGN looks for its mark from
the clock after the ``sy_shift_req`` pulse.

=========== ==========================================================================================
State       Activity
=========== ==========================================================================================
IDLE (0)    no search
SEARCH (1)  wait for a candidate that passes
HOLD (2)    collect peaks over the hold window
SETTLE (3)  wait 64 valid beats after a Y row shift, then search again
ALIGN (4)   alignment ordered, wait for the marked beat with the new shift
SWAP (5)    row exchange ordered, wait for the marked beat of the new tap set
FOUND (6)   frame acquired
DECIDE (7)  one clock, choose the winner
ORDER (8)   one clock, order a Y row shift or the alignment
=========== ==========================================================================================

The first beat with any passing candidate opens the hold window, which is
that beat and the next ``H = ceil(68 / P)`` valid beats (17, 9, 5 and 2
beats at P = 4, 8, 16 and 64). For each of the four pairs the unit keeps
the passing candidate with the largest ``mag(Q)`` in the window, and its
``C`` if it was the best pair of its beat. A tie goes to the earlier
position. At the end of the window the winner is the pair with the largest
kept ``mag(Q)``, ties going to the order XX, YY, XY, YX. On a clean
training both outputs score the same, so XX or XY wins.

The winner gives:

* ``swap``: the winner is XY or YX.
* ``n0``: the position of training symbol 0.
* ``sy_corr_re`` and ``sy_corr_im``: the winner's full precision ``C``.
  This is the sum with the matching reference, so its angle is
  ``2*pi*f*T`` whatever the swap.

Y alignment
~~~~~~~~~~~

The partner of the winner is the pair of the other output with the other
reference (XX with YY, XY with YX). When the partner also kept a candidate,
the Y output of the pair has its training at ``nY`` and the X output at
``nX``, and

::

   yshift = nY - nX   (positions taken modulo 16,384 as signed numbers)

If YALIGN is set and ``1 <= |yshift| <= 2``, the unit drives ``sy_yshift``
with ``yshift`` and pulses ``sy_yshift_req``, then goes to SETTLE and searches
again. zm_adapt must move the Y row so that the Y output comes ``yshift``
symbols earlier (a positive value means the Y training arrived late). The
search repeats until both outputs agree. Otherwise (no partner, yshift
zero or larger than two symbols, or YALIGN clear) the unit aligns on the
winner. No ``sy_corr_valid`` is given for a detection that ends in a Y row
shift.

The row shift corrects offsets of one or two symbols only. The offset it
is meant for comes from a re-seed of the Y taps, which leaves the Y main
tap a few T/2 samples from the X main tap, so one symbol is the usual
case. zm_adapt carries out a shift of k symbols by moving both Y filters
by 2k taps and dropping the taps moved out, so a larger shift would cut
the main part of the impulse response from a short row (7 taps span three
symbols). An offset of three symbols or more is treated as no partner.
The unit aligns on the winner, the training checks of the other output
then fail, and the search starts again from the sequencer's frame-loss
recovery.

Alignment and rebase
~~~~~~~~~~~~~~~~~~~~

With the winner's training symbol 0 at lane j of the beat that carries
counter beat index b, and the shift ``s`` of that beat (``mi_shift``):

::

   sy_shift = (s + j) mod P
   wrap     = 1 if s + j >= P, else 0
   base     = b + wrap

The unit pulses ``sy_corr_valid`` with the sum, then ``sy_shift_req`` with
``sy_shift`` on the next clock, and enters ALIGN. zm_mimo marks the first
output beat that uses the new shift. The first valid beat in ALIGN with
the mark bit set and ``mi_shift`` equal to ``sy_shift`` is the rebase
beat. The counter gives it the beat index

::

   beat = (c - base) mod (16384 / P)

where c is the index the old count would have given it, and ``sy_rebase``
pulses. The rule holds because mimo forms output beats one for one with
input beats, so training symbol 0 lies in lane 0 of the beat that was
counted as ``b + wrap``.

If the winner was crossed and SWAP is set, ``sy_swap_req`` pulses together
with ``sy_rebase`` and the unit enters SWAP. The first valid beat with
the mark bit in SWAP ends it. The frame is then found: ``sy_found`` rises
and the unit enters FOUND. The alignment and the row exchange are ordered
one after the other, so each mark is known. zm_foe starts its fine loop
after ``sy_found``, that is after both marks.

ALIGN and SWAP each end after 256 valid beats without their mark, and the
search restarts.

Flywheel counter and tags
-------------------------

The counter holds the superframe index ``sf`` (16 bits) and the beat index
``beat`` (0 to ``16384 / P - 1``) of the last valid beat. The first valid
beat after reset has ``sf = 0`` and ``beat = 0``. Every valid beat takes the
next beat index (modulo ``16384 / P``), or the rebase index on the rebase
beat, and ``sf`` increments on every beat whose index is 0. The counter
runs through loss of lock and ``seq_clear``, and only a rebase changes its
course.

The tag stage registers the mimo beat once, so ``sy_*`` follow ``mi_*`` by
one clock. It keeps the token, slip, mark and moved bits and writes the
frame fields, with ``B = 64 / P`` beats per 64-symbol block:

====== ================================================================
Field  Value
====== ================================================================
sf     ``sf``
beat   ``beat``
sof    ``beat == 0``
trn    ``beat < B``
plt    ``beat >= B`` and ``beat mod B == 0``
ref_x  training beat: lane k gets b(2m), b(2m+1) with m = beat*P + k.
       Pilot beat: lane 0 gets b(128+2p), b(129+2p) with
       p = beat/B - 1. Zero elsewhere.
ref_y  the same from the Y seed
====== ================================================================

The tags are written on every beat, found or not, so the fields before a
rebase follow the old count.

Training check
--------------

The check reads the cpr output. A symbol's quadrant is taken from its sign
bits (a zero counts as positive) with the numbering used for the
references, and so is the reference quadrant from ``ref_x`` or ``ref_y``.
For each training symbol the difference ``(a_sym - a_ref) mod 4`` adds one
to the count of that rotation, separately for X and Y.

A check opens on a valid beat with sof and trn set and collects the
counts over the training beats of that superframe, which must follow with
beat indices 1 to B - 1 and no other valid beat in between. Otherwise the
check is dropped without a result. It closes on the beat with index
``B - 1``. For each polarization the best rotation k is the one with the
largest count, the lower k on a tie. The check passes when both best
counts are at least AGREE.

A closed check pulses ``sy_frame_ok`` or ``sy_frame_miss`` when
``sy_found`` is high in the clock in which its last training beat is at the
cpr output. The result follows with the latency given below, whatever
``sy_found`` and ``sy_rebase`` do in between, so a check that closes just
before the frame is found gives no pulse. Every passing check also gives ``sy_quad_x`` and
``sy_quad_y`` (the best k of each polarization) with ``sy_quad_valid``.
zm_cpr takes them only in its reference states and while unlocked, so a
check that passes while the sequencer is still in FOE does not use up the
report, and the next training gives it again. k is the number of quarter
turns by which the training at the cpr output lies counterclockwise of its
reference.

Latency
-------

============================================================= ======
Path                                                          Clocks
============================================================= ======
``mi_*`` to ``sy_*`` (tag stage)                              1
beat at ``mi_*`` to the threshold test of its lanes           10
last beat of the hold window at ``mi_*`` to ``sy_corr_valid`` 21
rebase beat at ``mi_*`` to ``sy_rebase``                      1
last training beat at ``cp_*`` to the check result            7
============================================================= ======

Reset
-----

Reset and ``seq_clear`` return the search to IDLE and clear ``sy_found``,
the quadrant report and the correlator history. Reset also clears the
counter (the next valid beat is ``sf = 0``, ``beat = 0``) and
``SYNC_MISSES``. ``seq_clear`` keeps the counter running.

While ``rst_n`` is low no beat is taken. ``sy_valid``, ``sy_found`` and
every one-clock request and strobe (``sy_shift_req``, ``sy_swap_req``,
``sy_yshift_req``, ``sy_corr_valid``, ``sy_quad_valid``, ``sy_frame_ok``,
``sy_frame_miss`` and ``sy_rebase``) are low, ``sy_shift``,
``sy_yshift``, ``sy_corr_re``, ``sy_corr_im``, ``sy_quad_x``,
``sy_quad_y`` and ``sy_misses`` are zero,
and ``sy_status`` shows the IDLE search with every flag clear. A beat on
either input in the first clock after reset is taken, and its tag is
built from the cleared counter and from the seed registers, whose
references are loaded in every clock, reset included. ``sy_xi`` to
``sy_yq`` and ``sy_tag`` are defined only while ``sy_valid`` is high.
