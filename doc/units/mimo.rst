zm_mimo: alignment and polarization equalizer
=============================================

zm_mimo turns the T/2 sample stream of both polarizations into frame
aligned symbols. Each input sample pair first passes a 2x2 complex
rotation stage. The rotated samples enter a window that spans several
beats, and the alignment shift selects the part of the window that feeds
the current output beat, so that symbol 0 of every superframe leaves in
lane 0. A 2x2 butterfly FIR of NTAPS T/2-spaced taps per filter then
computes P symbols per polarization, and a one-tap 2x2 complex tracker
follows it. The tap set and both matrices come from zm_adapt and are
loaded whole at beat boundaries. The T/2 regressors of the adaptation
lanes are exported to zm_adapt.

Throughout this section C = (NTAPS - 1) / 2 is the centre tap, and three
build constants describe the window:

   D = floor((4P - 4 + C) / 2P), the look-ahead in beats

   B = floor((C + 2P - 1) / 2P), the history behind the oldest symbol

   H = D + 1 + B, the number of beats in the window

======= == ===== == == == == ===============================
Build   P  NTAPS C  D  B  H  Latency, back-to-back (18 + D)
======= == ===== == == == == ===============================
main    8  15    7  2  1  4  20
small   4  25    12 3  2  6  21
mid     16 7     3  1  1  3  19
default 64 15    7  2  1  4  20
======= == ===== == == == == ===============================

Ports
-----

================ === =================== ===================================================================
Port             Dir Width               Meaning
================ === =================== ===================================================================
``clk``          in  1                   clock
``rst_n``        in  1                   active-low asynchronous reset
``tr_valid``     in  1                   input beat valid
``tr_xi``        in  2P x 12             X in-phase samples, lane i at ``[i*12 +: 12]``
``tr_xq``        in  2P x 12             X quadrature samples
``tr_yi``        in  2P x 12             Y in-phase samples
``tr_yq``        in  2P x 12             Y quadrature samples
``tr_sb``        in  8                   sample-domain sideband (token, slip, token lane)
``cm_pend_taps`` in  5                   pending active tap count, taken on the aligned token beat
``sy_shift``     in  log2(P)             alignment shift in symbols, taken with ``sy_shift_req``
``sy_shift_req`` in  1                   one-clock request for a new shift
``ad_taps_re``   in  4 x NTAPS x 16      tap set, real parts, filter f tap n at ``[(f*NTAPS + n)*16 +: 16]``
``ad_taps_im``   in  4 x NTAPS x 16      tap set, imaginary parts
``ad_taps_load`` in  1                   load the tap set at the end of this clock
``ad_taps_mark`` in  1                   with ``ad_taps_load``: mark the first output beat that uses the set
``ad_rot_re``    in  4 x 16              rotation matrix, real parts of r00, r01, r10, r11
``ad_rot_im``    in  4 x 16              rotation matrix, imaginary parts
``ad_rot_load``  in  1                   load the rotation matrix at the end of this clock
``ad_trk_re``    in  4 x 16              tracker matrix, real parts of m00, m01, m10, m11
``ad_trk_im``    in  4 x 16              tracker matrix, imaginary parts
``ad_trk_load``  in  1                   load the tracker matrix at the end of this clock
``mi_valid``     out 1                   output beat valid
``mi_xi``        out P x 12              X in-phase symbols, lane k at ``[k*12 +: 12]``
``mi_xq``        out P x 12              X quadrature symbols
``mi_yi``        out P x 12              Y in-phase symbols
``mi_yq``        out P x 12              Y quadrature symbols
``mi_tag``       out 36 + 4P             symbol-domain tag, token, slip, mark and moved bits, the rest zero
``mi_shift``     out log2(P)             alignment shift of the last output beat
``mi_reg_valid`` out 1                   regressor valid
``mi_reg_xi``    out NADAPT x NTAPS x 12 X in-phase regressors, lane k tap n at ``[(k*NTAPS + n)*12 +: 12]``
``mi_reg_xq``    out NADAPT x NTAPS x 12 X quadrature regressors
``mi_reg_yi``    out NADAPT x NTAPS x 12 Y in-phase regressors
``mi_reg_yq``    out NADAPT x NTAPS x 12 Y quadrature regressors
================ === =================== ===================================================================

``ad_rot_re``, ``ad_rot_im`` and ``ad_rot_load`` are driven by zm_adapt
and are not yet connected in ``zm_top``. NADAPT is ``ZM_NADAPT``, the
first min(P, 16) lanes.

Number formats
--------------

All arithmetic is two's complement. ``sat(v)`` clips v to the 12-bit
signed range -2048 to 2047, and ``rnd(v)`` is ``floor((v + 8192) / 16384)``,
a right shift by 14 with round half up. Samples and symbols are 12-bit I
and Q. Taps and matrix elements are 16-bit I and Q with 1.0 = 16384. Every
complex product below is exact, and each output is rounded and saturated
once, after the sum:

   out = sat(rnd(sum of the exact complex products)), on I and Q separately

Sample stream
-------------

Number the valid input beats from reset as b = 0, 1, 2, and so on.
Lane i of beat b is sample ``2P*b + i`` of the stream, and samples 2j and
2j + 1 belong to symbol j. Samples before the first beat after reset are
zero.

Rotation stage
--------------

Each sample pair x(i), y(i) is rotated by the matrix r in use when its
beat enters the unit:

   x'(i) = sat(rnd(r00 x(i) + r01 y(i)))

   y'(i) = sat(rnd(r10 x(i) + r11 y(i)))

The rotation runs on every lane of every beat, whatever the shift.

Alignment
---------

When beat N enters, the unit forms one output beat from the rotated
stream. With the shift s in use (0 to P - 1), lane 0 of the output beat is
the symbol that starts at sample

   c0 = 2P (N - D) + 2s

and lane k is the symbol at sample ``c0 + 2k``. Output beats are formed
one for one with input beats, so the output beat formed at beat N is the
one whose lane 0 lies in input beat N - D. The first D output beats after
reset are formed partly from the zero history.

A new shift is requested with ``sy_shift`` and a one-clock
``sy_shift_req``. The shift is applied at the alignment stage, five clocks
after the input (see Timing): the first valid beat that is at the
alignment stage in the clock of the request or later uses the new shift,
and that output beat carries the mark bit, even when the new shift equals
the old one. A second request before the first is applied replaces it. A
change of shift from s to s' repeats the symbols between them (s' < s) or
skips them (s' > s), once, at the marked beat. To bring the symbol now in
output lane o to lane 0, request the shift (s + o) mod P.

``mi_shift`` is the shift of the last valid output beat, and zero after
reset.

Butterfly FIR
-------------

Tap n of every filter multiplies the sample ``C - n`` positions after the
symbol sample, so tap C is the centre and tap 0 the latest sample. For
output lane k, with c = c0 + 2k:

   X(k) = sat(rnd(sum over n of hxx[n] x'(c + C - n) + hxy[n] y'(c + C - n)))

   Y(k) = sat(rnd(sum over n of hyx[n] x'(c + C - n) + hyy[n] y'(c + C - n)))

where n runs from 0 to NTAPS - 1. The window therefore reaches C samples
behind the symbol sample and C samples ahead of it.

Active tap count
~~~~~~~~~~~~~~~~

The active tap count A is a committed field. A tap n is active when
``abs(n - C) <= floor(A / 2)``, and an inactive tap is taken as zero in the
sum above, whatever zm_adapt sends. An even A therefore acts as A + 1,
and A above NTAPS acts as NTAPS. After reset A is NTAPS, so every tap is
active.

The unit holds A in a ``zm_commit_stage`` whose token is the aligned
output token (see Token below), not the input token. The output beat
that carries the token and every later beat use the new count, and
every earlier beat uses the old one.

Tracker
-------

Each FIR output pair is multiplied by the tracker matrix m:

   X_out(k) = sat(rnd(m00 X(k) + m01 Y(k)))

   Y_out(k) = sat(rnd(m10 X(k) + m11 Y(k)))

These are the symbols on ``mi_xi``, ``mi_xq``, ``mi_yi`` and ``mi_yq``.

Tap and matrix loads
--------------------

Each of the three sets (rotation matrix, tap set, tracker matrix) is
loaded whole at the end of the clock in which its load input is high. A
set loaded in clock t is used by every beat that reaches the set's stage
in clock t + 1 or later, and by no earlier beat. No beat ever sees part
of a set. The tap set and the tracker matrix are registered once per
group of eight lanes (four at P = 4). The rotation matrix is registered
once per rotation matrix instance (2P copies), because one register per
group drove all 16 matrices of the group and held the worst path of the
unit. Every copy of a set is loaded in the same clock.

A tap set loaded with ``ad_taps_mark`` high sets the mark bit of the first
valid output beat that uses it. If a second marked set is loaded before
any beat has used the first, that beat carries one mark.

After reset hxy and hyx are zero, and both matrices are the identity
(``m00 = m11 = 16384``, ``m01 = m10 = 0``). Up to P = 8, hxx and hyy are
a centred unit tap (``hxx[C] = hyy[C] = 16384``, every other tap zero),
and the unit passes each polarization through unchanged. Above P = 8 they
hold the low-pass start taps of NTAPS of the zm_adapt specification
(Coefficients). They sum to 16384, so the unit has unit gain at zero
frequency. From 9 taps on the response is flat within 0.3 dB up to
0.4 Rs and falls by 1.2 to 1.6 dB at 0.5 Rs and by 6 dB at 0.6 Rs, and
the 7-tap row rises by up to 1.3 dB near 0.3 Rs.

Timing
------

Let u be the clock in which beat N is on the input with ``tr_valid`` high.
Every stage of the unit is a fixed number of clocks after u, with no
stall:

================= ======= ===================================================
Stage             Clock   What is taken
================= ======= ===================================================
rotation          u       rotation matrix in use
alignment         u + 5   shift, token placement, shift mark
FIR               u + 6   tap set in use, tap mark, active tap count
regressor export  u + 6   ``mi_reg_valid`` with the regressors of this beat
tracker           u + 13  tracker matrix in use
output            u + 18  ``mi_valid`` and the output beat formed at beat N
================= ======= ===================================================

``mi_valid`` is ``tr_valid`` delayed by 18 clocks, except for the first D
valid input beats after reset, which give no output beat. The output beat whose
lane 0 lies in input beat b leaves 18 clocks after beat b + D has entered,
which is 18 + D clocks after beat b for back-to-back beats. Because the
unit needs D beats of look-ahead, an output beat is held in the window
until those beats have arrived. After reset the first D input beats give
no output beat, because their lane 0 would lie in the empty history. The
first output beat therefore has lane 0 in input beat 0, and output beat b
always has lane 0 in input beat b. The commit engine relies on this when
it counts beats in flight, so that a token lands on the output beat that
holds its symbol 0. A sequencer restart
(``seq_clear``) does not reach the unit, whose history then holds received
beats, so no beat is dropped after it.

The tracker matrix is used seven clocks after the taps for the same beat,
and the taps six clocks after the rotation matrix. zm_adapt delays its loads by the same amounts, so a push of all
three sets applies to whole beats.

Datapath
--------

Every output part of a matrix or of one FIR tap is a sum of four real
products. For the X in-phase part of tap n, for example, it is
``hxx[n].re x'.re - hxx[n].im x'.im + hxy[n].re y'.re - hxy[n].im y'.im``.
The unit forms each such sum in one stage (``zm_mimo_dot``). Each sample
is recoded once into four radix-8 Booth digits (``zm_mimo_recode``). A
digit selects 0, 1, 2, 3 or 4 times the coefficient, with its sign, and
the 16 rows of the four products are added in one compressor tree with a
single carry-propagate adder. The result is exact at 30 bits, so no
product is rounded or saturated on its own, as the number formats above
require. Three times every tap and matrix element is formed when the set
is loaded and is held beside it, so that no adder sits ahead of the
products.

Each FIR lane (``zm_mimo_lane``) takes seven clocks, counted from the FIR
stage at u + 6:

===== ===================================================================
Clock Lane stage
===== ===================================================================
0     four-product sums of every tap and output part
1     inactive taps forced to zero, first two adds of the tree, with the
      rounding constant as one more term
2     next two adds of the tree
3     last two adds of the tree
4     shift by 14 and saturation to 12 bits
5, 6  12-bit result delayed
7     result at the tracker (u + 13)
===== ===================================================================

The rotation and tracker matrices use the same four-product sum with the
rounding constant included, saturate in the next clock and then delay the
12-bit results, so that each keeps its five clocks. The delays sit on the
12-bit results because they cost the fewest flops there.

Token
-----

A token on input beat b carries in its lane field L the lane of symbol 0,
so symbol 0 starts at sample ``2P*b + 2L``. The token is evaluated when
the output beat with lane 0 in beat b is formed, with the shift s that
beat uses:

- s = L: the token is placed on this output beat, with moved clear. This
  is the normal case, in which lane 0 is symbol 0.
- s > L: symbol 0 has already left in an earlier beat. The token is
  placed on this output beat, with moved set.
- s < L: symbol 0 is in lane L - s of this beat. The token is placed on
  the next valid output beat, with moved set.

So the token lands on the first output beat whose lane 0 is at or after
symbol 0, and moved is set whenever that lane 0 is not symbol 0. In
operation this happens only when a rebase changes the shift while the
token is inside the chain. A token is never dropped.

Tag bits
--------

====== ===============================================================
Bit    Value on an output beat
====== ===============================================================
token  as above
slip   the slip bit of the input beat that holds lane 0 (beat N - D)
mark   first beat with a new shift, or first beat with a marked tap set
moved  as above, only together with token
====== ===============================================================

Every other tag bit is zero. The tag is meaningful only with ``mi_valid``.

Regressors
----------

For adaptation lane k (0 to NADAPT - 1) and tap n, the regressors are the
rotated samples that tap n multiplied for output lane k:

   mi_reg_x(k, n) = x'(c0 + 2k + C - n), and likewise for y'

``mi_reg_valid`` is high in clock u + 6 for the output beat formed at beat
N, which reaches the output 12 clocks later. The
regressors are not held between valid strobes.

Loop budget
-----------

Both polarization loops are closed through zm_adapt. At P = 64 one clock
is 64 symbols, and a rotation of 1 Mrad/s turns 0.0025 rad in one clock.

The tracker loop runs from an output beat to the tracker matrix that
includes its error. In mimo a loaded matrix is in use one clock after its
load, and its effect reaches the output five clocks later. For the 10-clock
budget the tracker update in zm_adapt must load the new matrix at most
nine clocks after the output beat. The lag is then at most 0.025 rad. The
tracker acts on rotation ahead of the DGD, which a flat matrix undoes
completely, so this lag costs about 0.17 dB at 18 dB.

The rotation stage undoes rotation on the receiver side of the DGD. From
the load of its matrix to the output, mimo takes 1 + 18 + D = 21 clocks
(P = 64), and with the same nine clocks for the update the loop delay is
30 clocks, or 0.075 rad at 1 Mrad/s. The residual crosstalk after a
0.25-symbol DGD is about 0.19 sin^2(0.075) = 1.1e-3, which costs about
0.28 dB at 18 dB. The remaining lag of the FIR itself then only follows
the DGD, which changes slowly. A loop with an integral path has no steady
lag at a constant rotation rate, so these figures are upper bounds for the
update algorithm. At P = 8 both lags are eight times smaller.

Reset
-----

The chip has a single clock domain, and ``rst_n`` resets the whole unit.
It clears the valid and tag pipelines, so beats in flight are lost, and
``mi_valid`` and ``mi_reg_valid`` stay low until a beat entered after
reset and past the first D beats reaches them. It sets the sample history to zero, the shift to zero
with no request pending, the taps and both matrices to their reset values,
the active tap count to NTAPS, and clears any held token and mark. While
``rst_n`` is low the unit takes no beat, no shift request and no load. In
the first clock after reset a valid beat, a shift request and a load are
taken. The arithmetic pipeline has no reset, and its contents are never
used without a valid bit.
