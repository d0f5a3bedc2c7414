Frequency offset (zm_foe)
=========================

zm_foe removes the carrier frequency offset from both polarizations with
one numerically controlled oscillator (NCO). The frequency word is set
from the training correlation that zm_sync finds at detection, corrected
from every later training that correlates, and tracked between trainings
by a second-order loop on the pilots. The unit sits in the main path
between zm_sync and zm_cpr and passes the tags through unchanged.

Ports
-----

============================== === ============ ============================================================
Port                           Dir Width        Meaning
============================== === ============ ============================================================
``clk``                        in  1            clock
``rst_n``                      in  1            active-low asynchronous reset
``sy_valid``                   in  1            input beat valid
``sy_xi`` .. ``sy_yq``         in  P x 12       input symbols, lane 0 in the low bits
``sy_tag``                     in  ``ZM_TAG_W`` frame-tagged sideband
``sy_corr_valid``              in  1            strobe for the correlation sum
``sy_corr_re``, ``sy_corr_im`` in  32           correlation sum with the matching reference
``cm_pend_foe_gain``           in  16           pending loop gains, taken on the token beat
``cfg_foe_ctrl``               in  32           ``FOE_CTRL`` register
``seq_state``                  in  4            sequencer state
``seq_clear``                  in  1            sequencer clear pulse
``fo_valid``                   out 1            output beat valid
``fo_xi`` .. ``fo_yq``         out P x 12       derotated symbols
``fo_tag``                     out ``ZM_TAG_W`` tags of the output beat, unchanged
``fo_coarse_done``             out 1            a coarse estimate is applied
``fo_lock``                    out 1            the fine loop has settled
``fo_freq``                    out 32           frequency word F, sign extended (``FOE_FREQ``)
``fo_phase``                   out NADAPT x 10  table index ``idx_l`` of lanes 0 to NADAPT - 1 of the output beat
============================== === ============ ============================================================

Registers
---------

``FOE_CTRL`` (reset ``0x0020_4001``):

=========== ====== ===== ==================================================================
Field       Bits   Reset Meaning
=========== ====== ===== ==================================================================
TRN_EN      0      1     correct F from the trainings while the fine loop runs
HOLD        1      0     freeze the fine loop and the training correction
LOCK_ERR    15:8   64    lock threshold on the pilot phase error, in 1/1024 turn
LOCK_PILOTS 23:16  32    consecutive pilots under the threshold for ``fo_lock``
=========== ====== ===== ==================================================================

``FOE_FREQ`` reads ``fo_freq``. The committed field ``FOE_GAIN`` holds the
loop gains as right shifts: KP in bits 4:0 and KI in bits 12:8 (reset KP =
6, KI = 12).

Units
-----

Phases are 24-bit unsigned numbers, with a full turn equal to 2^24. The
frequency word F is 24-bit two's complement in turns per symbol times
2^24, so 2^22 is +0.25 Rs and one step is ``2^-24`` Rs (1.5 kHz at 25.6
GBd). F and the phases wrap modulo 2^24, which is harmless because a
frequency of one turn per symbol is no frequency at all. Every offset in
the open interval ``(-0.5, 0.5)`` Rs is therefore represented, and the
specified range of +/-0.25 Rs lies well inside it. ``fo_freq`` is F sign
extended, so it reads between -0.5 and +0.5 Rs.

Angles from the arctangent are 16-bit two's complement with a full turn
equal to 2^16. An angle ``e`` becomes a phase or frequency step as
``e * 256``.

NCO and derotation
------------------

The NCO holds the beat phase ``base`` and F. A valid input beat takes the
phase of lane l (0 to P - 1) as

::

   phi_l = (base + l*F) mod 2^24
   idx_l = ((phi_l + 2^13) >> 14) mod 1024

and each symbol ``r`` of lane l on both polarizations is rotated as
``zm_cmul(r, cos(idx_l) - j*sin(idx_l))`` with ``B_W = 12`` and
``SHIFT = 11``, where ``cos`` and ``sin`` are the 12-bit ``zm_sincos`` table
values. ``-sin`` is at least -2047, so it never overflows. After the beat,
the NCO advances:

::

   base <= base + P*F + J
   F    <= F + dF

where J and dF are the loop updates that fall due on that beat (zero
otherwise). Both are applied modulo 2^24. After reset ``base`` and F are
zero, so the unit passes the symbols through with the table gain of
2047/2048.

Coarse estimate
---------------

On ``sy_corr_valid`` the sum ``C = sy_corr_re + j*sy_corr_im`` (bits 17:0
of each port, signed) is given to the arctangent. Its angle ``a`` is
``2*pi*f*T`` in 16-bit turns. With the strobe in clock t, F holds

::

   F = a * 256   (sign extended to 24 bits)

from clock t + 9 on, replacing the old word, and ``fo_coarse_done`` rises
in the same clock. A beat that enters in clock t + 9 or later uses the new
F. Loading the coarse estimate also clears the loop updates in flight,
the training in progress, the lock count and the lock flag. ``base`` is kept, and a beat
that enters in clock t + 8 advances it with the old F.

At the range edge the lag-1 differential angle is +/-pi/2 and the
arctangent is exact over the full turn, so an estimate above 0.25 Rs
simply reads as such. No edge is special, and the sign of F follows the
sign of the angle.

Fine loop
---------

The fine loop runs while ``fo_coarse_done`` is high, ``seq_state`` is FOE,
CPR, RDE, DD or LOCKED (it has passed frame search, so every alignment and
row exchange has landed) and HOLD is clear. Whether it runs is decided
when a beat leaves the unit.

Loop updates are placed in beats, not clocks. The input beats are
numbered in order of arrival, and an update formed from the beat numbered
n falls due on beat ``n + 31``, so beat ``n + 32`` is the first one that
sees it. The loop latency is therefore 32 beats at every P and with any
gaps.

Pilot update
~~~~~~~~~~~~

On an output beat with ``plt`` set, lane 0 of each polarization is turned
by its reference (``rotq`` below, with the quadrant taken from ``ref_x``
and ``ref_y`` bits 1:0), Y is turned further by the alignment count kA,
and the two are added:

::

   zx = rotq(xlane0, aX)
   zy = rotq(ylane0, (aY + kA) mod 4)
   z  = zx + zy   (13 bits)
   e  = atan(z)

``rotq(y, a)`` multiplies by ``(-j)^a``: a = 1 maps (I, Q) to (Q, -I), a = 2
to (-I, -Q) and a = 3 to (-Q, I), and a negated -2048 becomes 2047. The
quadrant of a reference is 0, 1, 2, 3 for the sign bits (I, Q) = (0, 0),
(1, 0), (1, 1), (0, 1). With the gains KP and KI of that beat:

::

   J  = floor(e * 256 / 2^KP)
   dF = floor(e * 256 / 2^(KI + 6))

The proportional path corrects the phase by ``2^-KP`` of the error at
each pilot, and the integral path moves the phase advance of a 64-symbol
block by ``2^-KI`` of the error. The reset gains give a damping of 0.5 at
about 1/64 rad per pilot.

Frequency aid
~~~~~~~~~~~~~

The phase loop pulls in only a residual of a few 1e-5 Rs, because its
error wraps every turn, while a training leaves a residual of a few 1e-4
Rs (the Wiener phase noise over the 32-symbol lag). Until the lock count
is full (255), each pilot update therefore also adds the change of the
error since the previous pilot update, which measures the residual
without wrapping as long as it is under 1/128 Rs:

::

   c  = (e - e_prev) mod 2^16   (signed)
   dF = floor(e * 256 / 2^(KI + 6)) + floor(c * 256 / 2^(log2(P) + 6))

The aid term alone would correct ``1/P`` of the residual per pilot. The
loop delay is ``P/2`` pilots (32 beats), so the gain times the delay is
one half at every P, and the residual falls by about ``1/e`` every P
pilots without overshoot. The first pilot update after a coarse load or a
clear has no previous error and adds no aid term. The lock count that a
pilot update sees is the one left by the pilots that left the unit at
least 2 clocks before it. The aid stops only when the count is full,
which is at least 255 pilots after the residual came under the lock
threshold, because the lock flag comes after 32 pilots, which at P=64 is
half a time constant of the aid. A pilot outside the threshold lowers the
count and turns the aid on again, so at low SNR it may run all the time,
which adds a frequency jitter of roughly ``4e-4 / sqrt(2P)`` Rs at 20 dB.

Polarization alignment
~~~~~~~~~~~~~~~~~~~~~~

The two equalizer outputs share the carrier but can have any constant
phase between them. A row exchange on a swapped channel, for example,
leaves Y half a turn from X, and the plain sum of two opposite pilots is
noise. The count kA (0 to 3) therefore keeps Y within a quarter turn of
X. Every pilot update also forms

::

   w = zx * conj(zy)   (exact)

and when ``Re(w) < 0`` it sets kA to ``(k - q) mod 4``, where k is the
count that pilot used and q is the nearest quarter turn of w: q = 2 when
``|Re(w)| >= |Im(w)|``, otherwise q = 1 for ``Im(w) >= 0`` and q = 3 for
``Im(w) < 0``. A pilot that leaves the unit in clock t sets the count
used by pilots that leave in clock t + 4 or later. Because the count
changes only when the outputs are more than a quarter turn apart, noise
near the decision does not toggle it. A coarse load and ``seq_clear`` set
kA to 0 and drop the changes in flight. The change of kA turns z by up
to 45 degrees, which the loop takes as one phase step.

Training update
~~~~~~~~~~~~~~~

On the training beats that leave the unit, each symbol k (0 to 63) is
turned by its reference and cut to 8 bits as in the sync correlator:

::

   z_k = rotq(y_k, a_k)
   q_k = (zI_k >>> 4, zQ_k >>> 4)
   dL_k = ((qI_k qI_(k-L) + qQ_k qQ_(k-L)) >>> 6, (qQ_k qI_(k-L) - qI_k qQ_(k-L)) >>> 6)

Two sums are formed over both polarizations: D1 of the lag-1
differentials for k = 1 to 63 and D32 of the lag-32 differentials for
k = 32 to 63 (18 bits each). The training must be complete: it opens on a
beat with sof and trn set, the next beats carry indices 1 to B - 1
(``B = 64 / P``) with no other valid beat in between, and it closes on
beat ``B - 1``. Otherwise it is dropped.

A training is used only when it correlates as the training does at
zm_sync. With the magnitude approximation of zm_sync,
``mag(z) = max(|zr|, |zi|) + (min(|zr|, |zi|) >> 1)``, the sum of the
magnitudes of the lag-1 differentials of both polarizations is

::

   A1 = sum over both polarizations and k = 1 to 63 of mag(dL_k)   (L = 1)

A1 is below 2^17 and is formed without loss. With ``mag(D1)`` taken on D1
as an 18-bit signed sum, the training gives an update only when

::

   mag(D1) * 4096 > 3072 * A1

which is the reset frame threshold of zm_sync. The comparison is strict,
so a training with both sums zero gives no update. On an intact training
the ratio ``mag(D1) / A1`` is close to 1 at any frequency offset and
falls only slowly with noise (about 0.93 at a symbol SNR of 8 dB). A
training with random symbols in 7 of 8 lanes scores about 0.12. Its
angles are noise, and taken as a residual they would move F by up to
0.5 Rs while the pilots are still intact and the sequencer waits for
``MON_LOL.MISS_MAX`` frame misses. The locked loop therefore keeps its
word through corrupted trainings.

The lag-1 angle ``r1 = atan(D1)`` covers the whole range. The lag-32 angle
``r32 = atan(D32)`` is 32 times more precise but wraps every 1/32 Rs, so
``r1`` selects its turn count:

::

   m     = floor((32*r1 - r32 + 2^15) / 2^16)
   dF    = ((r32 + m*2^16) * 8) mod 2^24,   J = 0

with r1 and r32 taken as signed 16-bit values. The update is numbered as
the last training beat and is made only while the loop runs with TRN_EN
set and the training passes the test above. It corrects F by the whole
residual. When the lock flag is set as the
last training beat leaves the unit, the update is dropped unless the
residual dF (signed) is outside ``[-2^16, 2^16)``, that is at least 1/256
Rs. A locked loop is more precise than one training, so it keeps its own
word, and a larger residual is a step of the offset or a pilot alias
(offsets 1/64 Rs apart give the same pilots), which the training
corrects. An offset that changes sign between superframes (+0.24 to
-0.24 Rs, a residual of -0.48 Rs) is therefore followed from the next
training on, and the lag-1 error (about 1e-3 Rs at 25 dB) only has to
stay below 1/64 Rs for the turn count to be right.

Lock
~~~~

Each pilot update compares its error with that of the previous pilot
update. A change ``|e_n - e_(n-1)|`` (modulo 2^16) below ``LOCK_ERR * 64``
increments a lock count (saturating at 255), and any other pilot update
lowers it by 8 (not below 0). The first pilot update after a coarse load
or a clear has no previous error, and the count is then zero. The count
changes 10 clocks after the pilot leaves the unit. A lock flag
is set in the clock after the count is at least LOCK_PILOTS and cleared
in the clock after the count is zero. ``fo_lock`` is high in clock c when
the flag is set in clock c and the loop ran in clock c - 1, because the
unit registers it and the run condition follows the inputs ``seq_state``
and HOLD. The rule measures the frequency error (a change of 1/16 turn
per 64-symbol block is 1e-3 Rs) and ignores the
carrier phase, which zm_cpr removes. Because one noisy pilot only lowers
the count, ``fo_lock`` does not drop on single outliers at low SNR, and a
loop that has really lost the frequency empties the count within a few
dozen pilots.

Arctangent
----------

The arctangent is a pipelined CORDIC in vectoring mode on 18-bit signed
inputs (x, y), computed with 21-bit signed internal values and a 16-bit
angle that wraps:

::

   if x < 0: x, y, a = -x, -y, 32768   else: a = 0
   for i = 0 .. 13:
       if y >= 0: x, y, a = x + (y >>> i), y - (x >>> i), a + T[i]
       else:      x, y, a = x - (y >>> i), y + (x >>> i), a - T[i]
   result = a mod 2^16

with ``T = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1``
(``round(2^16 * atan(2^-i) / (2*pi))``). Its latency is 8 clocks.

Committed gains
---------------

``FOE_GAIN`` is held in a ``zm_commit_stage`` on the input stream. The
gains used for a pilot update are those of the pilot's own beat, so a
commit takes effect on the first pilot at or after the token.

Latency
-------

=============================================== ======
Path                                            Clocks
=============================================== ======
``sy_*`` to ``fo_*``                            7
``sy_corr_valid`` to the new F                  9
pilot beat at ``fo_*`` to its update written    11
last training beat at ``fo_*`` to its update    17
=============================================== ======

The beat-numbered loop latency above holds as long as the clock latency
from an input beat to its update is under 31 clocks, which it is.

Reset
-----

Reset and ``seq_clear`` zero ``base``, F, the updates in flight, the
lock count, the lock flag and kA, and clear ``fo_coarse_done`` and ``fo_lock``. Reset also
returns the gains to their reset values and clears the valid pipeline, so
beats inside the unit are lost. ``seq_clear`` leaves the data path alone,
so beats already inside leave normally.

While ``rst_n`` is low no beat is taken, ``fo_valid``, ``fo_coarse_done``
and ``fo_lock`` are low and ``fo_freq`` is zero, and they keep these
values until a beat or a correlation strobe after reset changes them. A
beat or an ``sy_corr_valid`` strobe presented in the first clock after
reset is taken. ``fo_xi`` to ``fo_yq``, ``fo_tag`` and ``fo_phase`` have
no reset and are defined only while ``fo_valid`` is high.
