zm_tr: timing recovery
======================

zm_tr resamples the CD-compensated T/2 samples with a cubic Farrow
interpolator and closes a timing loop around it. A band-edge detector in
its time-domain form measures the timing error on the interpolated
samples. A PI loop steers the interpolator phase with its proportional
path and the sampling synthesizer with its integral path, and a slow
third path from the interpolator offset into the synthesizer word brings
the offset back to zero. The synthesizer acts on the samples long after
a word leaves the unit, so the unit adds the phase that its words in flight
have yet to produce to the interpolator offset, and the loop sees every
word act almost as early as the offset. When the loop starts, a frequency aid first
measures the clock offset from the rotation of the band-edge phasor and
loads the synthesizer word directly. It then presets the offset from the
phasor angle, and the PI loop takes over close to lock in both frequency
and phase. The word reaches twice the pull range, so the loop works the
same way at the edge of the pull range as inside it. Past the rails of the
word the integrator keeps counting, and the part that the word cannot
carry moves the offset at a steady rate, so the loop holds the phase and
the offset slips cleanly. The integer part of the offset is elastic within
+/-W samples (W = 8). Leaving that range wraps the offset by one symbol,
which drops or repeats one symbol, and the slip is counted and flagged
on the beat where it happens.

The latency is 12 clocks at every P. Output beat n leaves exactly 12
clocks after input beat n, and ``tr_valid`` and ``tr_sb`` are delayed by
the same number of clocks.

Ports
-----

=================== ===== ======== ===============================================
Port                Dir   Width    Meaning
=================== ===== ======== ===============================================
``clk``             in    1        clock
``rst_n``           in    1        active-low asynchronous reset
``cd_valid``        in    1        input beat valid
``cd_xi``           in    2P x 12  X in-phase samples, lane k at ``[k*12 +: 12]``
``cd_xq``           in    2P x 12  X quadrature samples
``cd_yi``           in    2P x 12  Y in-phase samples
``cd_yq``           in    2P x 12  Y quadrature samples
``cd_sb``           in    8        sample-domain sideband
``cm_pend_tr_gain`` in    16       pending loop gains, taken on the token beat
``cfg_tr_ctrl``     in    32       ``TR_CTRL`` register
``cfg_tr_path``     in    32       ``TR_PATH`` register
``seq_state``       in    4        sequencer state
``seq_clear``       in    1        sequencer restart pulse
``tr_valid``        out   1        output beat valid
``tr_xi``           out   2P x 12  X in-phase samples
``tr_xq``           out   2P x 12  X quadrature samples
``tr_yi``           out   2P x 12  Y in-phase samples
``tr_yq``           out   2P x 12  Y quadrature samples
``tr_sb``           out   8        sideband, slip bit set on a slip beat
``synth_freq``      out   17       signed frequency word to the synthesizer
``synth_valid``     out   1        one-clock strobe: ``synth_freq`` was loaded
``tr_lock``         out   1        level: the timing loop is locked
``tr_slip_count``   out   16       slips since reset, saturating
``tr_status``       out   32       ``TR_STATUS`` register
=================== ===== ======== ===============================================

The token and the lane field of ``cd_sb`` pass through unchanged. Bit 1
of ``tr_sb`` is set on the one beat that carries a slip, described below.

Interpolator
------------

Every input beat n brings 2P samples per component, x[2Pn] to
x[2Pn + 2P - 1], counted over valid beats. Each beat is interpolated with
one offset t (in samples, with 16 fraction bits), read once per beat.
Its integer part k = floor(t) lies in [-W, W], and the interpolator uses
the top 8 fraction bits, mu = floor(256 (t - k)).
Output sample j of beat n, for each of the four components separately,
is taken at position

   2Pn + j + t - (W + 2)

that is, a fixed delay of W + 2 samples plus the offset. With
m = 2Pn + j + k - (W + 2) and the four samples a = x[m-1], b = x[m],
c = x[m+1], d = x[m+2], the cubic Lagrange interpolator is computed in
the Farrow form, in this order, with ``>>>`` an arithmetic right shift
(floor):

   h3 = (d - a) + 3 (b - c)

   g2 = 3 (a - 2b + c)

   g1 = 3 (2c - b) - (2a + d)

   h2 = g2 + ((h3 * mu) >>> 8)

   h1 = g1 + ((h2 * mu) >>> 8)

   h0 = 6b + ((h1 * mu) >>> 8)

   y = sat((h0 * 10923 + 32768) >>> 16, 12)

where mu is the unsigned fraction 0 to 255 and 10923 / 65536
approximates 1/6. These are six times the usual Farrow coefficients, so
every step is an integer. With mu = 0 the output equals b exactly. Samples
before the first valid beat after reset are zero. The unit keeps the last
2W + 3 samples of every component in a history register that moves only
on valid beats, so the interpolator reaches across beat boundaries at
every P.

Timing detector
---------------

The detector works on the interpolated output. For each polarization and
each symbol lane i = 0 to NT - 1 of a beat, with y0 = y[2i],
y1 = y[2i + 1] and y2 = y[2i + 2] (complex, 12-bit parts):

   e_i = Re{ y1 * conj(y0 - y2) } = y1r (y0r - y2r) + y1i (y0i - y2i)

   r_i = \|y0\|^2 - \|y1\|^2

NT = min(P/2, 16) lanes are used, a subset that keeps the detector small
at large P. e is the band-edge timing error in its time-domain (Gardner)
form, and r is the in-phase band-edge component, which is large and
positive when the even samples sit on the symbol centres. Together they
form the band-edge phasor r + j e whose angle is the timing phase.

Blocks
~~~~~~

The loop updates once per block of B = 256 / P valid beats, that is 512
samples at every P, so the loop behaves the same in symbol time at every
P. Over block b the unit sums e and r over both polarizations, the NT
lanes and the B beats, a total of C = 2 * NT * B terms, and scales

   eps = E >>> (log2(C) - 2)

   rho = R >>> (log2(C) - 2)

=== ==== ==== ====== ==========================
P   B    NT   C      Delay D (blocks)
=== ==== ==== ====== ==========================
4   64   2    256    2
8   32   4    256    2
16  16   8    256    3
64  4    16   128    7
=== ==== ==== ====== ==========================

Loop update
-----------

The loop state is the offset t (signed, 16 fraction bits), the
word-path compensation C (signed, in the units of t), the
integrator g (signed 35 bits), the frequency accumulator f (signed 33
bits, the synthesizer word with 16 fraction bits), the offset rate v, the
filtered band-edge level rf, the lock flag and a gear count A. f is always
g clamped to the word range, and ``v = (g - f) >>> 18`` is the part of the
integrator beyond a rail, in offset units per block. At the end of block b,
using the state before the update:

#. ``kp = max(KP - A, 0)`` and ``ki = max(KI - 2A, 0)``, with KP and KI
   the committed shifts in effect for the last beat of the block.
#. ``step = clamp(eps >>> kp, -32768, 32768) - v + d``, where d is the
   change of the compensation (see Word path compensation).
#. ``s = g - ((eps * 2^18) >>> ki) - rec``, where the recentering term
   ``rec = ((t - C) * 2^23) >>> (ki + RC)`` while g = f and rec = 0 while g
   lies beyond a rail.
#. ``g' = clamp(s, -2^33, 2^33 - 1)`` and ``f' = clamp(s, -2^32, 2^32 - 1)``.
#. ``t' = t + step`` and ``C' = C + d``.

#. If ``t' >= (W + 1) * 65536``, t' is reduced by 2 * 65536 and the update
   is a slip. If ``t' < -W * 65536``, t' is increased by 2 * 65536 and the
   update is a slip.
#. ``rf' = rf + ((rho - rf) >>> 4)``.
#. ``synth_freq = f' >>> 16`` is loaded and ``synth_valid`` is high for
   one clock.

``synth_valid`` for block b is high 20, 21, 21 or 22 clocks (at P = 4, 8,
16 and 64) after the clock in which the last beat of block b is on
``cd_*``, because the detector's adder tree grows with P. An update that
is still in this pipeline when the loop stops is dropped, with its word,
lock and slip results (see Sequencer states and control).

While the aid entry of the update is active (see Frequency aid below),
steps 2 and 3 are replaced by ``step = p - v + d`` and ``s = g - c``, where c
is the correction and p the phase preset carried by the entry (both zero
on most blocks). The loop offset t - C therefore moves only by the rate and
the one preset, and the recentering term is not applied.

The offset used by the interpolator for every beat of block b + D is the
t' of the update at the end of block b, where D is given in the table
above. For the first D blocks after the loop starts the offset is zero.
D covers the 22 clocks from the interpolator select to the updated state,
so the interpolator phase is exact in beats, whatever the gaps between
beats.

A slip takes effect on the first beat of block b + D. That beat carries
the slip bit in ``tr_sb``, and ``tr_slip_count`` increments as it enters.
When t grows past the range, the output jumps back by two samples, so one
symbol is repeated. When t falls below it, the output jumps forward by
two samples, so one symbol is dropped. The number of beats never changes.

Lock and gear
~~~~~~~~~~~~~

An update with an active aid entry clears the lock count and changes
nothing else in this section. With the threshold ``TH = LOCK_THR *
2048``, every other update first checks whether it is bad, that is
``rf' < TH / 2`` or a slip. A bad update clears ``tr_lock`` and the lock
count, sets A to ``ACQ`` and clears the gear count. Otherwise two steps follow, in this order:

#. If ``tr_lock`` was high before the update and A is not zero, the gear
   count increments. When it would reach 16, A decreases by one and the
   count returns to zero.
#. If ``rf' >= TH``, the lock count increments, and the update that finds
   it at 15 sets ``tr_lock`` (16 good updates in a row). If ``rf' < TH``,
   the lock count returns to zero and ``tr_lock`` keeps its value.

A is set to ``ACQ`` when the loop starts. The loop therefore acquires
with a bandwidth 2^ACQ times the tracking bandwidth at the same damping,
and narrows in steps of one every 16 updates once it is locked.

Frequency aid
~~~~~~~~~~~~~

The phasor r + j e turns once for every symbol (two samples) that the
sampling phase moves, so its angle changes from block to block at a rate
set by the clock offset alone. A relative clock offset x moves the angle
by 2^24 x in units of 2^-16 turn per block, at any loop delay, detector
gain or roll-off. The aid measures this rate with the offset and the
synthesizer word held, and loads the synthesizer integrator with the
result. Because nothing moves while it measures, the loop delay only
adds settling time.

The angle of every block is taken from the scaled sums by a vectoring
CORDIC of 14 steps. With x = rho >>> 4, y = eps >>> 4 and z = 0, the
vector is first turned into the right half-plane (if x < 0, then x = -x,
y = -y and z = 0x8000). Step i = 0 to 13 then computes, with
``a_i = round(65536 atan(2^-i) / (2 pi))`` (8192, 4836, 2555, 1297, 651,
326, 163, 81, 41, 20, 10, 5, 3, 1):

   if y >= 0: x' = x + (y >>> i), y' = y - (x >>> i), z' = z + a_i

   else: x' = x - (y >>> i), y' = y + (x >>> i), z' = z - a_i

and the angle is z modulo 2^16.

A measurement covers N = 32 consecutive blocks k = 0 to 31. With u_0 = 0
and u_k = u_(k-1) + d_k, where d_k is the angle difference of blocks k
and k - 1 wrapped into [-2^15, 2^15), the aid forms

   S = (u_16 + ... + u_31) - (u_0 + ... + u_15)

   c = 2500 S

S is 256 times the angle slope per block, and c is the matching change
of f (2^16 per word step of 200 / 32768 ppm). The update that carries the
entry of the last block of the measurement subtracts c from g. The aid
then skips the next G = A + D + 3 blocks, which covers the entry delay A,
the loop delay D and the 4 blocks the synthesizer may take to act, and
measures again.

The word path (see Synthesizer) is longer than these 4 blocks at P = 16
and 64. The aid still finds the correction acted on time, because the
compensation moves the offset as the word would have moved the phase (see
Word path compensation). If ``TR_PATH`` is shorter than the real path, a
measurement that follows a correction starts before the correction has
fully acted. The aid then tends to use more of its ``AID_ROUNDS`` and hands
over with a larger residual, which the PI loop pulls in.

The aid hands over after a measurement whose correction is small,
``|c| < AID_THR * 2^22`` (AID_THR is in units of 64 word steps, 0.39 ppm),
or after ``AID_ROUNDS`` measurements (at least one). That last correction
is still applied, G blocks are skipped once more, and the PI loop runs
from the next update with the gear at ``ACQ``. ``TR_STATUS.AID`` is high
while the updates are made by the aid and clears at the first PI update.
The aid runs once each time the loop starts and takes ``AID``,
``AID_ROUNDS`` and ``AID_THR`` at that moment. With ``AID`` clear, the PI
loop runs from the first update, the aid makes no measurement and
``TR_STATUS.ROUNDS`` stays at zero.

Phase preset
~~~~~~~~~~~~

After the last measurement the aid also presets the offset, so that the
PI loop does not have to pull in a phase error of up to half a symbol.
Near half a symbol the detector error is close to zero on both sides, and
the loop lingers there and then pulls in with a large swing of the word
(to +178 ppm at the top level with a fixed equalizer). The entry of the
skip block whose count is D, with a being that block's angle read as a
signed number in [-2^15, 2^15), carries the preset ``p = 2a``, the offset
in units of 2^-16 sample that turns the phasor to zero. That block is
the first whose samples were taken after the last correction acted, and
its entry is applied D blocks before the first PI update, so the first PI
update already sees the preset offset. Every other entry carries
``p = 0``. The preset is at most one sample, and the recentering term
later moves it into the synthesizer word.

The aid works in the shadow of the block pipeline. The entry of block b
(active or not, and its correction) is used by the update at the end of
block b + A, with A = ceil(24 / B) as in the table below, because the
CORDIC and the measurement take up to 24 clocks after the block sums.
The first A updates after the loop starts use an active entry without a
correction when ``AID`` is set.

With two measurements, the first PI update is the update at the end of
block 2 (32 + G) + A.

=== ===== ===== ===== ===================================
P   A     D     G     First PI update, two measurements
=== ===== ===== ===== ===================================
4   1     2     6     77
8   1     2     6     77
16  2     3     8     82
64  6     7     16    102
=== ===== ===== ===== ===================================

Recentering
~~~~~~~~~~~

Both the offset path and the synthesizer integrator are driven by the
same error, so with a plain PI loop the offset settles at
(kp/ki) times the frequency step and never returns. With the default
gains that ratio is 77 blocks, so a frequency step of 200 ppm (0.102
samples per block) would leave an offset of 7.9 samples, at the edge of
W = 8 at every P, and with the acquisition gears it would be several
times larger. The term rec in step 3 feeds the offset itself into the
synthesizer word, so the only equilibrium is t = 0 and the synthesizer
carries the whole frequency offset. With the reset RC = 6 the term has
about one sixteenth of the weight of the integral term per sample of
error, well below the stability limit of one. The offset then decays
about four times more slowly than with RC = 4, with a time constant of
several hundred blocks. Because the gains and the block are defined per
512 samples, these figures do not depend on P.
With the aid the PI loop starts within a few ppm of the clock offset
and with an offset of at most one sample (the preset). The largest
offset was 0.81 samples over all the ``pull_in``, ``recentering`` and
``model_with_aid`` cases. Because the preset
is moved into the word at the recentering rate of the acquisition gear,
the word can swing by a few tens of ppm for some 40 blocks after the
handover while the phase is held. The recentering still applies after the handover and
returns the offset to within 0.2 samples by block 820 (``recentering``).
It is not applied while the integrator lies beyond a rail, because the
word cannot take the offset over there and the term would only drive the
integrator further out.

The recentering term stays below the stability limit while
``2^(RC - 2) * Kd > 1``, where Kd is the detector gain in eps per sample
of timing error divided by 2^19 (about 1.0 at roll-off 0.2, and lower
for a smaller roll-off). RC must therefore be at least 4, and 5 for
roll-offs below 0.1. The damping stays the same when KI moves by two for
every step of KP, and the default pair (KP 8, KI 14) gives a damping of
about 0.8.

The stability limit leaves out the word path (see Synthesizer). Without
the compensation, ``test_loop_with_the_word_path`` at P = 16 with RC = 4
swings the phase by 0.35 samples and settles the word only at block 406,
and at P = 64 it never settles the word within 5 ppm, whether the gear is
1 or 2. RC = 6 brought the swing at P = 16 to 0.14 samples. RC = 6 is
the reset at every P.

Synthesizer
-----------

``synth_freq`` is a signed 17-bit word, and the word w raises the
sampling frequency by w x 200 / 32768 ppm. Its rails, -65536 and 65535,
sit at -400 ppm and 0.006 ppm below +400 ppm, twice the pull range of
+/-200 ppm. A sender at the edge of the pull range therefore leaves the
word 200 ppm inside its rail, and the recentering term works there as it
does anywhere else in the pull range. The synthesizer must follow the word
over its whole range. The word is loaded once per block while the loop
runs, so the update rate is one word per 512 samples.

A word leaves zm_tr 20 to 22 clocks after the last beat of its block (see
Loop update). At the top level the synthesizer must act on the ADC
samples within 512 / P clocks (two blocks) of ``synth_valid``, and a
sample reaches ``cd_*`` 8L + 12
clocks after it enters ``adc_*`` (7 clocks in zm_ingress and 8L + 5 in
zm_cdeq, with L = log2(4P)). A word therefore acts on the detector sums
within the following delays after the last beat of its block. The middle
term of the sum is the reset of ``TR_PATH.CLOCKS``.

=== ========================== ================== ====
P   Word path (clocks)         Word path (blocks) M
=== ========================== ================== ====
4   20 + 172 = 192             3.0                2
8   21 + 116 = 137             4.3                3
16  21 + 92 = 113              7.1                5
64  22 + 84 = 106              26.5               20
=== ========================== ================== ====

At P = 64 the path holds 26 updates against the 7 of the interpolator
offset. Without compensation the integral and recentering paths through
the synthesizer act much later than the proportional path, and the timing
phase swings by up to 0.37 samples after lock. That is more than a fixed
equalizer follows.

Word path compensation
~~~~~~~~~~~~~~~~~~~~~~

Every word that has left the unit but not yet reached the detector will
still move the sampling phase, and the unit knows each of these words. It
therefore moves the offset by the phase that a word would have added had
it acted as early as the offset, and takes that phase out again as the
word reaches the detector. The loop then sees a word act one block after
the step of the same update, at every P, and the aid, the gains and the
recentering keep the settings that suit the short path.

One word step moves the sampling phase by 512 x 200e-6 / 32768 samples per
block, which is 0.2048 units of t. For every update j the unit keeps

   q_j = (w_j * 13422) >>> 16

where w_j is the signed word ``synth_freq`` of update j. The window holds
the words of the M updates before the current one, and the update at the
end of block u uses

   d = q_(u-1-M) - q_(u-1)

with q_j = 0 for every update before the loop started and d = 0 when
M = 0. C is therefore always -(q_(u-M) + ... + q_(u-1)), and t - C is the
offset that the PI loop itself has built up. M is the number of blocks by
which the path exceeds the interpolator delay D, rounded, and limited to
the 32 words that the window holds:

   M = min(max(floor((CLOCKS + 20 + B / 2) / B) + 1 - D, 0), 32)

where CLOCKS is ``TR_PATH.CLOCKS``, the number of clocks from
``synth_valid`` to the first beat on ``cd_*`` sampled with the new word.
With CLOCKS = 0, M is zero at every P and the loop runs without
compensation. At P = 64 the limit of 32 words is reached at 130 clocks.
``TR_PATH`` is taken when the loop starts, because the window refers to
the words of the run.

The compensation is exact only when CLOCKS matches the path. The path is
counted in clocks, and gaps in ``cd_valid`` make the blocks longer than B
clocks, so the compensation then covers more words than are still in
flight. An error of k blocks in the path acts like k blocks of loop delay
on the synthesizer path, so a channel that answers each word on the next
beat must be run with CLOCKS at 0.

While the word carries a clock offset, C holds -M q(w), so the offset in
use sits away from zero by 2.05 samples at P = 64 and 200 ppm (M = 20),
and by up to 4.10 samples with the word at a rail. This is inside the
elastic range (see Elastic range).

Beyond the range
~~~~~~~~~~~~~~~~

The bounds under Pull-in are required for clock offsets within the pull
range of +/-200 ppm. Between the pull range and the rails of the word the
loop runs as it does inside the pull range: the word carries the offset,
the integrator stays inside the word range, and every PI update applies
the recentering term. A sender at 300 ppm locks and holds its word within
the pull-in bounds, with no slip (``beyond_pull_range``).

Past the rails the word saturates, and the integrator g runs on to twice
the word range (+/-800 ppm). Its part beyond the rail moves the offset
by v per block, so the loop keeps its integral action and holds the phase
without a static error while the offset walks to the edge of its elastic
range and slips. One word step beyond the rail moves the offset by 2^-2
units per block, 1.22 times the drift that the same step of the
synthesizer would remove, which the integrator absorbs. A sender past the
rails therefore slips once for every symbol of drift beyond the rail.
Every slip is counted and flagged, and it clears ``tr_lock`` (see Lock
and gear). The integrator at its own limit and the word at its rail
together take up about 890 ppm of drift. Past that the loop is left with
its proportional path alone, and no behaviour is specified there.

Pull-in
~~~~~~~

The bounds below hold with the default gains and registers, for a QPSK
or 16QAM signal at the AGC level with a raised-cosine spectrum of
roll-off 0.2 or more, an SNR of 15 dB or more and a sampling-clock offset
of up to +/-200 ppm, at P = 4, 8, 16 and 64. Most of the lock time is the
aid: one or two measurements with their settling time (see the table
under Frequency aid), then the 16 good updates that the lock count
needs.

============================================== ===================
Quantity                                       Bound
============================================== ===================
``tr_lock`` set                                within 200 blocks
``synth_freq`` within 5 ppm of the offset       within 400 blocks
slips during the pull-in                       none
offset t after 800 blocks                      within +/-1 sample
============================================== ===================

At P = 8 a block is 32 beats, so the lock bound is 6,400 beats.

At P = 64 the delay D is 7 blocks (28 beats, 3,584 samples), because the
22 clocks of loop latency hold 64 symbols each. The PI loop alone then
pulls in from about +/-20 ppm only, and a wide acquisition gear makes it
oscillate. The aid does not depend on the delay and hands over within
its threshold (12.5 ppm by default), and the unit limits A to at most 2
at P = 64, whatever ``ACQ`` holds. The reset ``ACQ`` of the P = 64 build
is 1.

Elastic range
~~~~~~~~~~~~~

W = 8 at every P. Inside the synthesizer range the offset moves only
by the preset (at most one sample) until the aid has handed over, so its
excursion is set by the preset, by the residual that the PI loop still
pulls in (at most the handover threshold plus the spread of one
measurement, a few ppm) and by later drift, not by the initial clock
offset. The word path compensation adds up to M times 0.1024 samples
while the word carries 200 ppm (2.05 samples at P = 64), and twice that at
the rails. Without the aid,
the PI loop in its wide gear would hold about 26 samples while it carries
200 ppm at P = 64 (kp/ki times the step), far outside any practical
range. W = 8 therefore keeps a margin of more than 5 samples at P = 64
for frequency steps and drift after lock. The range is not reduced below 8 because W + 2 is the fixed delay
of the interpolator and 2W + 3 samples the size of its history, both
part of the unit latency that the other units rely on.

Sequencer states and control
----------------------------

The loop runs while ``TR_EN`` is set and ``seq_state`` is CMA or any
later state. In IDLE and WAIT, while ``TR_EN`` is clear, and in the clock
of ``seq_clear``, the loop state is held at its reset values: t = 0,
C = 0 with every word of the window zero, f = 0, rf = 0, the lock flag and count clear, A = ACQ, the block counter
at the start of a block and no update pending. ``synth_freq`` is then
zero. When the loop stops with a word other than zero, ``synth_valid``
is high for one clock as the word returns to zero.
The interpolator keeps running with t = 0, so the unit is then a delay,
and the aid starts again with its first measurement when the loop
restarts.
When the loop starts, the next valid beat is the first beat of block 0.

``tr_slip_count`` is cleared only by reset.

Committed gains
~~~~~~~~~~~~~~~

The loop gains ``cm_pend_tr_gain`` are a committed field, held in a
``zm_commit_stage`` that takes the pending value on the valid beat whose
sideband carries the token at the unit input. The update at the end of
a block uses the gains in effect for the last beat of that block.

====== ====== ==========================================================
Bits   Field  Meaning
====== ====== ==========================================================
4:0    KP     proportional right shift (reset 8)
12:8   KI     integral right shift (reset 14)
====== ====== ==========================================================

Registers
---------

``TR_CTRL`` (``0x0140``, reset ``0x2010_3633``, or ``0x2010_3613`` in the P = 64 build)

====== ============== ====================================================
Bits   Field          Meaning
====== ============== ====================================================
0      ``TR_EN``      loop enabled
1      ``AID``        frequency aid at loop start (reset 1)
6:4    ``ACQ``        acquisition gear, gain shift while not locked (reset 3, or 1 at P = 64, and at most 2 is used at P = 64)
11:8   ``RC``         recentering shift above KI (reset 6)
15:12  ``AID_ROUNDS`` most aid measurements before the handover (reset 3, 0 acts as 1)
23:16  ``LOCK_THR``   lock threshold on rf, in units of 2048
31:24  ``AID_THR``    handover threshold of the aid correction, in units of 64 word steps (reset 32, 12.5 ppm)
====== ============== ====================================================

A change of ``ACQ``, ``RC`` or ``LOCK_THR`` applies at the next loop
update. The aid fields are taken when the loop starts.

``TR_PATH`` (``0x0150``, reset by P)

====== ============== ====================================================
Bits   Field          Meaning
====== ============== ====================================================
9:0    ``CLOCKS``     clocks from ``synth_valid`` to the first beat on ``cd_*`` taken with the new word (reset 172, 116, 92 and 84 at P = 4, 8, 16 and 64)
====== ============== ====================================================

``CLOCKS`` is taken when the loop starts. Bits 31:10 are stored and not
used.

``TR_STATUS`` (``0x0144``, read only)

====== =========== =====================================================
Bits   Field       Meaning
====== =========== =====================================================
7:0    ``MU``      fraction of the offset in use
12:8   ``INT``     integer part of the offset in use, signed
16     ``LOCK``    ``tr_lock``
17     ``RUN``     the loop ran in the clock before
18     ``SLIP``    a slip has occurred since the loop started
19     ``AID``     the last loop update was made by the aid
22:20  ``GEAR``    gear count A
27:24  ``ROUNDS``  aid measurements made since the loop started
====== =========== =====================================================

``SLIP`` is set by the update that wraps the offset, D blocks before the
slip beat leaves the unit, and is cleared when the loop stops.

Reset
-----

The unit has one clock domain and ``rst_n`` resets all of it. Reset
clears the valid and sideband pipelines, so beats in flight are lost and
``tr_valid`` is low until the first beat after reset has passed through.
It clears the history to zero, holds the loop in its reset state as
described above, sets ``synth_freq`` to zero, clears ``synth_valid``,
``tr_lock`` and ``tr_slip_count``, and sets the committed gains to
``ZM_RST_TR_GAIN``. While ``rst_n`` is low the unit takes no beat. A
valid beat in the first clock after reset is taken. The sample datapath
has no reset, and its contents are never used without a valid bit.
During reset ``tr_sb`` is zero and ``tr_status`` shows no lock, no slip,
the aid off, the loop stopped and a zero interpolator offset and phase.

Verification
------------

The bound checker ``zm_tr_chk`` asserts the fixed latency of the beat
stream, that the token and lane pass unchanged and the slip bit comes
only from a slip, that the slip count steps by one per slip, that the
offset stays inside the elastic range, that every ring slot is written
before the block that reads it, that ``synth_freq`` changes only
with ``synth_valid``, and that the integrator leaves the word range only
past the rail at which f is held. For the word path it asserts that after every
update C equals the negated sum of the M newest words of the window, and
that M stays within 32 and does not change during a run. For the aid it
asserts that an aid update holds the loop offset t - C while the rate is
zero, apart from the preset, that the preset is
made at most once per run, that the loop is never locked while the aid runs, that the
handover is final until the loop restarts, that the number of
measurements stays within ``AID_ROUNDS``, and that every aid entry is
written before the update that reads it.

The unit tests (``dv/tests/test_tr_unit.py``) drive a NumPy channel of
QPSK on both polarizations at 20 dB whose sampling clock answers
``synth_freq`` on the next beat with ``TR_PATH`` at 0, or after a word
path in ``word_path`` with ``TR_PATH`` set to it, with the reset
``TR_CTRL`` of the build's P unless a case says otherwise. Each test prints its lock block,
the aid handover block and the largest offset.

============================ ===========================================================
Test                         Check
============================ ===========================================================
``delay_and_reset``          with the loop stopped every output equals the input delayed by W + 2 samples, with bubbles, a reset in mid-traffic and a beat in the first clock after reset, at P = 4, 8, 16 and 64
``pull_in``                  -200, -100, 0, +100 and +200 ppm at P = 4, 8, 16 and 64, for 240 blocks at P = 4, 8 and 16 and 300 blocks at P = 64 (lock by block 200): no slip, and the word within 5 ppm of the offset to the end
``recentering``              +150 ppm at P = 16 and -150 ppm at P = 64 for 820 blocks: all pull-in bounds, including the offset after 800 blocks
``edge_of_range``            exactly +200 ppm at P = 8 and -200 ppm at P = 64 for 820 blocks: all pull-in bounds, including the offset after 800 blocks, no word at a rail, and the integrator inside the word range on every PI update, so every PI update recentres
``beyond_pull_range``        +300 ppm at P = 16 for 240 blocks: the pull-in checks, no word at a rail, the integrator inside the word range on every PI update, and every output beat, word, lock and slip count equal to the model
``ramp``                     P = 8 and 16, locked at -200 ppm by block 200, then a ramp to +200 ppm over 400 blocks (1 ppm per block) and 400 blocks at +200 ppm, the settling time of a pull-in: no slip, word within 5 ppm at the end
``forced_slip``              P = 16 at 500 ppm, 100 ppm past the rail of the word, for 420 blocks: at least four slips, each on the first beat of a block and on the beat where ``TR_STATUS`` shows the offset wrap, the count equals the flagged beats, ``TR_STATUS.SLIP`` rises with the first slip, the median interval between slips is within 10 % of one symbol of drift at the 100 ppm past the rail (39 blocks), so the phase is held, and the model matches the RTL
``model_with_aid``           -200 ppm at P = 8 for 260 blocks and +150 ppm at P = 64 for 320 blocks, the aid active for the first 77 to 102 blocks, with the pull-in checks: every output beat, word, lock and slip count equal to the model
``word_path``                the channel, clock offset (+100 ppm) and start phase (0.9 sample) of the model cases over the word path, with every word delayed by the word path of the top level at P = 16 and 64 (``TR_PATH`` at its reset) and by 400 clocks at P = 8, for 440 blocks, with the pull-in checks: the timing phase after lock (8-block mean) within 0.1 sample of its final value, and every output beat, word, lock and slip count equal to the model
``pull_in_without_aid``      +40 ppm at P = 8 with ``AID`` clear for 200 blocks, with the pull-in checks: the first update is a PI update, ``TR_STATUS.ROUNDS`` and ``TR_STATUS.AID`` stay at zero, and every output beat, word, lock and slip count equals the model
============================ ===========================================================

The model tests (``dv/tests/test_model_tr.py``) check the Farrow
interpolator against Lagrange interpolation, the CORDIC angle against
``arctan2`` (within 8 units of 2^-16 turn), that the aid alone loads
a word within 6 ppm of a clock offset of +120 or -170 ppm at P = 16, and
that with a start phase of 0.9 to 1 sample (close to half a symbol) the
phasor at the first PI update lies within 45 degrees of lock at P = 8.
``test_loop_with_the_word_path`` closes the model loop over the same
channel with every word delayed by the word path of its P (see
Synthesizer), with the reset ``TR_CTRL`` and ``TR_PATH``, a clock offset
of +100 ppm and a start phase of 0.9 sample, for 440 blocks. It requires no
slip, lock by block 200, the word within 5 ppm by block 400 and a timing
phase, averaged over 8 blocks, within 0.15 samples of its final value
from the lock on. ``test_loop_with_a_long_word_path`` does the same at
P = 8 with a path of 400 clocks, and requires 0.1 sample.
