zm_adapt: tap owner
===================

zm_adapt owns the equalizer coefficients: the tap set of the 2x2
butterfly FIR, the tracker matrix after it and the rotation matrix ahead
of it. It keeps one working copy of each in flops, serves host reads and
writes of them through the tap window, and pushes them whole to zm_mimo.
It also carries out the row operations that acquisition needs (the row
exchange for a polarization swap, the re-seed of the Y row, the
whole-symbol shift of the Y row and the restart to reset values) and
detects a singular 2x2 response.

The adaptation runs while ``CTRL.ADAPT_EN`` is high. Three loops share
one error front end:

- the FIR loop updates the four filters once per block of beats, from a
  blind error (CMA or radius-directed) at the mimo output during
  acquisition and from a decision-directed error at the cpr output from
  DD on, or from CPR on above P = 8;
- the tracker loop updates the tracker matrix on every beat from the CMA
  error, within 10 clocks of the output beat;
- the rotation loop updates the rotation matrix ahead of the FIR on every
  beat from the same error, so that rotation of the polarization on
  either side of the DGD is followed. Above P = 8 it also integrates its
  steps, so that it follows a constant rotation rate without lag.

All three write the working set, and each new set is pushed to zm_mimo
whole in the clock after it is written.

The tracker and the rotation matrix are special unitary, of the form
[a b; -conj(b) conj(a)] with a unit norm. Their steps stay in that form
and carry no gain and no common phase, because the FIR owns the gain and
zm_foe and zm_cpr own the phase. Two loops on one degree of freedom would
drift apart.

Ports
-----

========================== === =================== ===============================================================================
Port                       Dir Width               Meaning
========================== === =================== ===============================================================================
``clk``                    in  1                   clock
``rst_n``                  in  1                   active-low asynchronous reset
``mi_valid``               in  1                   mimo output beat valid
``mi_x*``, ``mi_y*``       in  P x 12 each         mimo output symbols
``mi_tag``                 in  ``ZM_TAG_W``        mimo output tag, the token bit is used
``mi_reg_valid``           in  1                   regressor valid
``mi_reg_*``               in  NADAPT x NTAPS x 12 regressors of the adaptation lanes, lane k tap n at ``[(k*NTAPS + n)*12 +: 12]``
``fo_valid``               in  1                   foe output beat valid
``fo_phase``               in  NADAPT x 10         NCO table phase of lanes 0 to NADAPT - 1 of the foe output beat
``cp_pre_valid``           in  1                   cpr beat valid before the hold
``cp_pre_x*``, ``_y*``     in  P x 12 each         cpr symbols before the hold (no slip correction)
``cp_pre_phase_x``, ``_y`` in  P x 10 each         total phase removed by cpr from each symbol
``cp_pre_tag``             in  ``ZM_TAG_W``        tags of the cpr beat before the hold
``cm_pend_taps``           in  5                   pending active tap count, taken on the mimo output token
``cm_pend_mu``             in  16                  pending step sizes
``cm_pend_format``         in  1                   pending format
``cfg_ctrl``               in  32                  ``CTRL``, bit ``ZM_CTRL_ADAPT_EN`` gives the taps to the adaptation
``cfg_adapt_ctrl``         in  32                  ``ADAPT_CTRL``
``cfg_adapt_thr``          in  32                  ``ADAPT_THR``
``seq_state``              in  4                   sequencer state
``seq_clear``              in  1                   restart pulse
``seq_reseed``             in  1                   re-seed request pulse
``sy_swap_req``            in  1                   row exchange request pulse
``sy_yshift_req``          in  1                   Y row shift request pulse
``sy_yshift``              in  3                   with ``sy_yshift_req``: signed Y row shift in symbols, positive moves the Y output earlier
``ad_win_req``             in  1                   window request
``ad_win_we``              in  1                   window write
``ad_win_addr``            in  12                  window word index
``ad_win_wdata``           in  32                  write data
``ad_win_ack``             out 1                   one-clock acknowledge
``ad_win_rdata``           out 32                  read data, valid with the acknowledge
``ad_win_err``             out 1                   access refused, valid with the acknowledge
``ad_taps_re``             out 4 x NTAPS x 16      working tap set, real parts, filter f tap n at ``[(f*NTAPS + n)*16 +: 16]``
``ad_taps_im``             out 4 x NTAPS x 16      working tap set, imaginary parts
``ad_taps_load``           out 1                   mimo loads the tap set
``ad_taps_mark``           out 1                   with ``ad_taps_load``: the set comes from a row operation
``ad_rot_re``              out 4 x 16              working rotation matrix r00, r01, r10, r11, real parts
``ad_rot_im``              out 4 x 16              working rotation matrix, imaginary parts
``ad_rot_load``            out 1                   mimo loads the rotation matrix
``ad_trk_re``              out 4 x 16              working tracker matrix m00, m01, m10, m11, real parts
``ad_trk_im``              out 4 x 16              working tracker matrix, imaginary parts
``ad_trk_load``            out 1                   mimo loads the tracker matrix
``ad_converged``           out 1                   level, see Convergence
``ad_singular``            out 1                   one-clock pulse: the 2x2 response became singular
``ad_reseed_done``         out 1                   one-clock pulse: the re-seeded set is being loaded
``ad_status``              out 32                  contents of ``ADAPT_STATUS``
``ad_err``                 out 32                  contents of ``ADAPT_ERR``
``ad_centroid``            out 32                  contents of ``ADAPT_CENTROID``
========================== === =================== ===============================================================================

NADAPT is ``ZM_NADAPT``, min(P, 16), and the adaptation lanes are lanes 0
to NADAPT - 1 of every aligned beat, so lane 0, which carries the pilots,
is always one of them. ``a = log2(NADAPT)`` below, and the step shifts
use ``a8 = max(a, 3)``, so that below eight lanes every loop takes the
step per symbol of P = 8. With the shifts of P = 8, the loops at P = 4
would take twice that step, and in 16QAM their gradient noise would
leave the output SNR about 0.5 dB lower and could hold acquisition in
CPR. Above eight lanes the shifts stay those of the lane mean, so at
P = 64 every loop steps once per 64-symbol beat by what it steps per
8-symbol beat at P = 8. The loop delays are about the same number of
clocks at every P and limit the step per beat. In the float receiver at
P = 64, twice the CMA step of the FIR lost the signal and twice its
decision step cost 2 dB. Above P = 8 the rotation loop therefore adds a
rate path, the FIR starts from low-pass taps and its RDE step is
doubled, which make up for the slower adaptation per symbol. ``fo_phase`` is an
added output of zm_foe: the table index ``idx_l`` of lane l that rotated
the symbols of the same output beat.

Coefficients
------------

Filter f is hxx (0), hxy (1), hyx (2) or hyy (3), with X_out = hxx X +
hxy Y and Y_out = hyx X + hyy Y. Taps and matrix elements are 16-bit I and
Q with 1.0 = 16384, and the tap order and the formulas that use them are
those of the zm_mimo specification. After reset hxy and hyx are zero,
both matrices are the identity, and hxx and hyy hold the start taps of
NTAPS. The start taps of a count N are:

- up to P = 8, a centred unit tap (tap C = (NTAPS - 1) / 2 is 16384,
  every other tap zero), whatever N;
- above P = 8, the low-pass taps of N below.

This equals the reset contents of zm_mimo, so no push is needed after
reset. The low-pass taps of N are ``hxx[C + k] = hyy[C + k] = L(k)`` for
``abs(k) <= (N - 1) / 2`` and zero on every other tap, with these values
(the row of N = 15 holds for every larger N, with zero beyond
``abs(k) = 7``):

====== ============================================================
N      L(k) for k = 0, +/-1, +/-2, ... (the same for -k)
====== ============================================================
1      16384
3      8300, 4042
5      9614, 4682, -1297
7      10534, 5130, -1421, -784
9, 11  9688, 4716, -1307, -721, 660, 0
13     9900, 4819, -1335, -737, 674, 0, -179
15     9838, 4790, -1327, -732, 670, 0, -178, 50
====== ============================================================

For ``k != 0`` they are the nearest integers to ``16384 v(k) / S``, with
``v(k) = sinc(0.6 k) (0.54 + 0.46 cos(pi k / 8))`` for ``abs(k) <= 7``,
zero beyond, ``sinc(x) = sin(pi x) / (pi x)`` and S the sum of v(k) over
``abs(k) <= (N - 1) / 2``. ``L(0)`` makes each row sum to 16384, so that
the flat response ``g_f`` and the singularity detector read as for the
unit tap. The taps are spaced half a symbol apart, and the gain of each
row relative to its gain at zero frequency is:

====== ======== ======== ======== ======== ========
N      0.3 Rs   0.4 Rs   0.5 Rs   0.6 Rs   0.8 Rs
====== ======== ======== ======== ======== ========
7      +1.26 dB +0.46 dB -1.76 dB -5.8 dB  -25 dB
9, 11  0.0 dB   -0.05 dB -1.60 dB -6.1 dB  -36 dB
13     0.0 dB   +0.08 dB -1.20 dB -6.0 dB  -58 dB
15     0.0 dB   -0.02 dB -1.25 dB -6.0 dB  -50 dB
====== ======== ======== ======== ======== ========

From 9 taps on, the rows are flat within 0.3 dB up to 0.4 Rs, fall by
1.2 to 1.6 dB at 0.5 Rs and by 6 dB at 0.6 Rs, and stop the noise beyond.
The 7-tap row rises by up to 1.3 dB near 0.3 Rs. The rows of 1, 3 and 5
taps serve only a restart under a small active count. From a unit tap the
FIR learns to stop the out-of-band noise only slowly, because the
gradient there is as weak as the noise, and at P = 64 the float receiver
on the accuracy channel then reads about 1 dB less two superframes after
lock.

Each tap of the working set is held as a 24-bit accumulator with
1.0 = 2^22, and the 16-bit value that zm_mimo, the window and the
detector see is ``floor(acc / 256)``. The reset values are the start
taps of NTAPS times 256. A restart (``seq_clear``) loads the start taps of
N times 256, where N is ``min(2 floor(A / 2) + 1, NTAPS)`` for the active
tap count A of the clock in which the restart is carried out (see
Singularity detector). Under an active count below NTAPS the active taps
then again sum to 16384, and the inactive ones are zero. Up to P = 8 a
restart loads the unit tap under every count. A window write
of value v sets the accumulator to ``v * 256``. Row operations act on the
accumulators, with negation saturating at 2^23 - 1.

Each matrix is held as two complex values, a and b for the tracker and c
and d for the rotation, each part a 24-bit accumulator with 1.0 = 2^22.
Their 16-bit views ``a16 = floor(a / 256)`` (on each part) and so on are
what every other rule reads. The four elements seen by zm_mimo, the window
and the loops are built from the views:

========= ========================================= =========================================
Element   Tracker (``ad_trk_*``)                    Rotation (``ad_rot_*``)
========= ========================================= =========================================
00        ``a16``                                   ``c16``
01        ``b16``                                   ``d16``
10        ``-conj(b16)``: ``sat16(-re)``, ``im``    ``-conj(d16)``
11        ``conj(a16)``: ``re``, ``sat16(-im)``     ``conj(c16)``
========= ========================================= =========================================

The form, and so a determinant of ``|a|^2 + |b|^2``, holds for every
value of the state, whatever the host writes. The loops keep the norm
near 1.0 (see Renormalization).

The taps are owned by the host while ``CTRL.ADAPT_EN`` is low and by the
adaptation while it is high. Ownership decides only whether window writes
are accepted. Row operations are carried out under either owner.

Adaptation
----------

Notation
~~~~~~~~

All arithmetic is two's complement and exact unless a step names a
rounding. ``floor(v / 2^s)`` is an arithmetic right shift. ``rnd_s(v)`` is
``floor(v / 2^s) + bit (s - 1) of v``, that is round half up, and
``rnd_0(v) = v``. ``rne_s(v)`` rounds ``v / 2^s`` to the nearest integer
and a tie to the even one: with ``f = floor(v / 2^s)`` and
``r = v - f * 2^s``, it is f + 1 when ``r > 2^(s-1)``, or when
``r = 2^(s-1)`` and f is odd, and f otherwise. ``rne`` is odd symmetric
(``rne_s(-v) = -rne_s(v)``), so it adds no bias to a sum of steps. ``satN(v)`` clips v to the N-bit signed range. Symbols
and errors are 12-bit I and Q with 1.0 = 1024, ``conj`` negates the
imaginary part (saturating), and a complex product is
``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)`` with exact parts. A clock
offset such as "clock t + 6" counts from the clock t in which the beat is
on the unit inputs with its valid high.

Modes
~~~~~

The unit registers ``seq_state`` once, and S below is that registered
state. The blind error kind of the FIR (CMA or RDE) and whether the beat
drives the tracker and rotation loops are decided with the S of the clock
in which the beat is on ``mi_*``. The FIR error source is decided with the S of
the clock in which the error enters the back-rotation (t + 5 for a blind
error, t + 6 for a decision error, see Timing), so in a clock where S
names the decision error only decision errors enter. With the format F
of the beat (16QAM or QPSK, see Step sizes and format):

========================= ============== ===================== =======================
S                         FIR error      Blind error of FIR    Tracker and rotation
========================= ============== ===================== =======================
IDLE, WAIT                none           --                    no update
CMA, FRAME                blind          CMA                   CMA error
FOE                       blind          RDE if F is 16QAM,    CMA error
                                         otherwise CMA
CPR, RDE                  blind up to    RDE if F is 16QAM,    CMA error
                          P = 8,         otherwise CMA
                          decision above
DD, LOCKED                decision       RDE if F is 16QAM,    CMA error
                                         otherwise CMA
========================= ============== ===================== =======================

Above P = 8 the FIR takes the decision error from CPR on. The
decision-directed FIR steps once per beat and takes about 128 beats to
settle from the blind taps, which is a sixteenth of a superframe at P = 8
but an eighth at P = 16 and half a superframe at P = 64. There the first
64-pilot EVM block of LOCKED ends less than 100 beats after DD is
entered, so a FIR that took its first decisions in DD could still be
settling when that block ended. In CPR the phase search of zm_cpr runs
unlocked and can sit a quarter turn off, but a decision is turned with
the symbol, so its error is the same. Above P = 8 the pilot references
are read only from DD on (see Decision-directed error), and the
convergence count holds RDE and DD until the FIR has taken decisions for
128 beats (see Convergence).

Every beat forms a blind error, and it enters the FIR if S names a blind
error five clocks later. A beat seen while S is IDLE or WAIT forms a CMA
error, which enters at the start of acquisition when the sequencer moves
from WAIT to CMA, and it does not drive the tracker and rotation loops. A
beat seen in DD or LOCKED forms the error of the FOE to RDE states, which
enters when a restart (for example from LOCKED to FRAME) has made S name a
blind error again.

The tracker and rotation loops take the CMA error in every mode. For the
rotation loop it is formed with the radius of the beat's format. The
tracker step does not depend on the radius (see Tracker update), so it is
the same in every mode and format. The RDE error decides each symbol's ring
from the output that it corrects, so under a rotating polarization the
crosstalk moves symbols across the ring boundaries and the decided rings
follow the rotated state instead of pulling it back. On the accuracy
channel of the test plan (16QAM, 18 dB, 1 Mrad/s SOP rotation) the float
receiver loses the polarization with the RDE error in these two loops
and tracks it with the CMA error.

Nothing is updated while ``CTRL.ADAPT_EN`` is low or while the unit is
suspended (see Suspension). A loop write is made only when, in the clock of
the write, ``CTRL.ADAPT_EN`` and the loop's enable bit are high and the unit
is not suspended. ``ADAPT_CTRL.LEAK`` and the active tap count are also
those of the clock of the write. ``ADAPT_CTRL.FIR_EN``, ``TRK_EN`` and
``ROT_EN`` disable the write of each loop separately, and the FIR loop
still measures its error power when ``FIR_EN`` is low.

Blind error
~~~~~~~~~~~

For each adaptation lane k of a valid mimo output beat and each
polarization, with the output symbol ``y = yi + j yq``:

::

   pw  = yi^2 + yq^2                         (1.0 = 2^20)
   R   = 1048576 for CMA in QPSK, 1384120 for CMA in 16QAM
   R   = 209715 if pw < 629146, 1048576 if pw < 1468006, else 1887437   (RDE)
   dq  = sat16(floor((R - pw) / 64))         (1.0 = 16384)
   e   = sat12(rnd_14(y * dq)), on I and Q

The blind error e is the descent direction: a tap moves by a positive
multiple of ``e * conj(regressor)``.

Decision-directed error
~~~~~~~~~~~~~~~~~~~~~~~

For each adaptation lane k of a valid ``cp_pre`` beat and each
polarization, with the symbol z before the hold:

- the target d is the reference symbol on lane 0 of a ``plt`` beat,
  taken from ``ref_x`` or ``ref_y`` as +/-972 (16QAM) or +/-724 (QPSK)
  per dimension, with bit value 1 negative; above P = 8 this holds only
  while S is DD or LOCKED in the clock in which the beat is on
  ``cp_pre_*``;
- on every other lane, on lane 0 of a ``plt`` beat that takes no
  reference, and on every lane of a ``trn`` beat, d is the
  decision per dimension: in QPSK +724 for a value at or above zero and
  -724 below it, and in 16QAM 972 for ``v >= 648``, 324 for
  ``0 <= v < 648``, -324 for ``-648 <= v < 0`` and -972 below;
- ``ec = sat12(d - z)`` on I and Q;
- the phase ``theta = (fo_phase[k] + cp_pre_phase_p[k]) mod 1024`` adds
  the NCO phase of lane k of the same beat to the cpr phase of that
  polarization;
- ``em = zm_cmul(ec, cos(theta) + j sin(theta))`` with ``B_W = 12``,
  ``SHIFT = 11`` and the ``zm_sincos`` table values, which rotates the
  error back into the mimo output domain.

The format F used by the decision is that of the ``cp_pre`` beat (a
``zm_commit_stage`` on the ``cp_pre_tag`` token), and the NCO phase is
matched to the beat by counting valid beats, because zm_cpr neither drops
nor adds one.

Above P = 8 a pilot in CPR or RDE is decided like data. In CPR zm_cpr
has not resolved its quadrants yet, and in RDE a half-turn reference error
can end its lock without a restart, so a reference there could be a turn
away from the symbol and pull the gain of every filter down. Up to P = 8
the decision error enters only in DD and LOCKED, and the reference is
taken in every state.

Training symbols are decided like data, and their references are not
read. zm_sync judges a training at the cpr output, after its beats have
left this stage, and the references of a training that fails that check
(one of random corners, for example) are uncorrelated with the received
symbols. Their error would step every filter towards a smaller output on
all lanes of the training, with no feedback within the loop delay, and
the data after the training would leave with too little gain. A decision
also follows a training that a quarter-turn slip has turned before
zm_cpr corrects it at the next pilot, where the references would turn
the taps.

Error at the FIR output
~~~~~~~~~~~~~~~~~~~~~~~

The FIR taps see the error before the tracker. With the working tracker
matrix M (16-bit values) of the clock named in the timing table, the
error of either kind becomes, per lane,

::

   ex' = sat12(rnd_14(conj(m00) ex + conj(m10) ey))
   ey' = sat12(rnd_14(conj(m01) ex + conj(m11) ey))

where each line sums its two complex products exactly before the one
rounding.

FIR update
~~~~~~~~~~

Every beat whose error reaches the gradient stage in a FIR mode adds,
for filter f, tap n and lane k,

::

   g[f][n] += e'[f](k) * conj(r[f](k, n))

summed exactly over the NADAPT lanes, where e'[f] is ex' for hxx and hxy
and ey' for hyx and hyy, and r[f](k, n) is the regressor ``mi_reg_x`` (for
hxx and hyx) or ``mi_reg_y`` (for hxy and hyy) of lane k, tap n of the
same beat. A beat's history entry is found by counting beats: the n-th
``mi_reg_valid`` strobe after reset belongs to the n-th valid mimo output
beat and to the n-th valid ``cp_pre`` beat, since zm_sync, zm_foe and zm_cpr
neither drop nor add a beat. The regressors of every mimo output beat are kept in a
64-entry history, written on ``mi_reg_valid`` and read for the beat that
the error belongs to, so the pairing holds at every P and with any gaps.

The unit relies on the regressor lanes overlapping as zm_mimo exports
them, ``r(k, n) = r(k - 1, n - 2)`` for ``k >= 1`` and ``n >= 2``. The
history stores each sample once, ``2 (NADAPT - 1) + NTAPS`` samples per
beat and part, taken from lane 0 for taps 0 to 2C and from tap 0 or 1 of
the higher lanes, and rebuilds lane k tap n from sample ``2k + 2C - n``.
The other inputs of ``mi_reg_*`` are not read by the FIR update. Storing
every lane whole would take NADAPT x NTAPS samples per entry, five times
the flops at P = 64. A regressor bus that breaks the overlap gives
gradients that differ from the rule above.

A block is ``2^b`` gradient beats, ``b = min(ADAPT_CTRL.BLOCK, 4)``, and
it ends with the beat that brings its count to at least 2^b (b is read
in the clock of that beat). The block sum ``A[f][n]`` starts at zero
after a block end, a mode change (the FIR error of the entering beat
differs from that of the previous entering beat), and in any clock in
which the unit is suspended, ``seq_clear`` is high or ``CTRL.ADAPT_EN``
is low; a beat that reaches the block sum in such a clock is dropped. A
mode change discards the partial block, and the beat whose mode differs
starts the new block sum. At the last beat of a block every
accumulator is written, real and imaginary parts separately, as

::

   s    = m + a8 + b - 2 - r
   leak = floor(acc / 2^L) if L > 0, else 0
   acc  = sat24(acc - leak + rnd_s(A[f][n]))     for an active tap
   acc  = 0                                       for an inactive tap

where m is the step-size shift of the mode (``MU_CMA``, ``MU_RDE`` or
``MU_DD``) of the last beat of the block, r is 1 for the RDE mode above
P = 8 and 0 otherwise, and L is ``ADAPT_CTRL.LEAK``. A
tap is active under the same rule and the same committed count as in
zm_mimo. This is an LMS step of ``2^-m`` on the gradient averaged over
the lanes and beats of the block, halved at P = 4 and doubled for RDE
above P = 8.

Above P = 8 the RDE step is doubled (r = 1), because there the blind
phases leave the FIR far from its decision-directed taps, and the larger
step brings it closer before decisions take over. The runs that chose
this rule, made while the FIR still took the RDE error in CPR and RDE,
are in the verification document (Accuracy at P = 64).

Tracker update
~~~~~~~~~~~~~~

The tracker step is the CMA gradient ``A M`` of the full matrix, with
``A = e u^H`` for the CMA error e of the tracker output u, taken onto the
form. Taking a step X onto the form moves a by ``(X00 + conj X11) / 2``
and b by ``(X01 - conj X10) / 2``, and for ``X = A M`` this is the first
row of ``[p q; -conj q conj p] M`` with ``p = (A00 + conj A11) / 2`` and
``q = (A01 - conj A10) / 2``. With the CMA error p is real, a pure gain
change, and it is left out. q does not depend on the radius:

::

   q = ((R - |x|^2) x conj(y) - (R - |y|^2) x conj(y)) / 2
     = (|y|^2 - |x|^2) x conj(y) / 2

On every valid mimo output beat in a tracker mode (S is CMA to LOCKED in
the clock of the beat), per adaptation lane k, with the output symbols x
and y:

::

   px   = xi^2 + xq^2,  py = yi^2 + yq^2                        (1.0 = 2^20)
   dp   = floor(py / 2^9) - floor(px / 2^9)                      (16 bit, 1.0 = 2^11)
   w    = rne_9(xi yi + xq yq) + j rne_9(xq yi - xi yq)          (x conj(y), 16 bit, 1.0 = 2^11)
   z(k) = dp * w                                                 (exact, 1.0 = 2^22)

then, over the lanes and with the 16-bit views a16 and b16 of the working
tracker in clock t + 6:

::

   q    = sat16(rne_(9 + a)(sum over k of z(k)))                 (each part, 1.0 = 2^14)
   Da   = -(q * conj(b16))                                       (exact, 1.0 = 2^28)
   Db   = q * conj(a16)
   a    = sat24(a + rne_s(Da) + Ca),  b = sat24(b + rne_s(Db) + Cb),  s = MU_TRK + 6 + a8 - log2(NADAPT)

on each part, where Ca and Cb are the corrections of the Renormalization
section. The two floors of dp err by the same distribution in px and py,
so dp is unbiased without a rounding stage, and neither dp nor w can
overflow 16 bits. The step is tangent to the norm: it changes
``|a|^2 + |b|^2`` only by its square, which the renormalization removes.

Rotation update
~~~~~~~~~~~~~~~

On the same beats, with the CMA errors e (before the tracker, formed as
in Blind error with the CMA radius of the beat's format) and the
centre-tap regressors ``u(k) = mi_reg(k, C)`` of both polarizations of
the same beat:

::

   S[i][j] = sat16(rne_(6 + a)(sum over k of e_i(k) conj(u_j(k))))     (1.0 = 2^14)
   N       = M G                                                        (exact)
   Re Q[i][j] = sat16(rne_12(Re N[j][i]))
   Im Q[i][j] = sat16(-rne_12(Im N[j][i]))
   K       = Q S                                                        (exact, 1.0 = 2^28)
   gp      = sat16(rne_14(Im K00 - Im K11))                             (1.0 = 2^14)
   gq      = sat16(rne_14(Re K01 - Re K10)) + j sat16(rne_14(Im K01 + Im K10))
   p2      = sat16(rne_14(Im K00 - Im K11 + 2^14 rp))
   q2      = sat16(rne_14(Re K01 - Re K10 + 2^14 Re rq)) + j sat16(rne_14(Im K01 + Im K10 + 2^14 Im rq))
   Dc      = j p2 c16 - q2 conj(d16)                                    (exact)
   Dd      = j p2 d16 + q2 conj(c16)
   c       = sat24(c + rne_s(Dc) + Cc),  d = sat24(d + rne_s(Dd) + Cd),  s = MU_TRK + 7 + a8 - log2(NADAPT)

on each part. G is the 2x2 response ``g_f`` of the singularity detector
(1.0 = 4096), and Q approximates ``(M G)^H`` (the imaginary part is
negated, so Q is the conjugate transpose of N), which carries the error
back through the tracker and the flat part of the FIR. The step ``K Rm``
is taken onto the form as for the tracker, with ``p = (K00 + conj K11) /
2`` and ``q = (K01 - conj K10) / 2``, and p2 and q2 are ``2 Im p`` and
``2 q``. The real part of p is a gain change and is left out, and the
halving is taken into the shift, so s is one larger than for the
tracker. Q is formed from the M and G of clock t + 6 and c16 and d16 are
those of clock t + 12. gp and gq are the gradient of the beat, and rp and
rq are the rate terms of the next section, zero up to P = 8, where p2 and
q2 equal gp and gq.

Rate path
~~~~~~~~~

Above P = 8 the unit holds two rate sums, Vp and Vq (real and imaginary
parts), with 1.0 = 2^14 as for gp and gq. Each part lies within
``+/-VMAX``, ``VMAX = 2^6 * 32767 = 2097088``, where its rate term reaches
the 16-bit range of gp. The rate terms of a beat on ``mi_*`` in clock t
are

::

   rp = rne_6(Vp),  rq = rne_6(Re Vq) + j rne_6(Im Vq)

from the sums as they are in clock t + 10. In the clock of each rotation
loop write that is made, the sums add the gradient of the beat written,
weighted by n:

::

   Vp = clampV(Vp + n gp),  Vq = clampV(Re Vq + n Re gq) + j clampV(Im Vq + n Im gq)

where ``clampV(v)`` is v clipped to ``-VMAX`` to ``VMAX``. n is 2 when, in
the clock of the write, ``ADAPT_CTRL.TRK_EN`` is high and S is neither DD
nor LOCKED, and 1 otherwise. S can be IDLE or WAIT in the clock of a
write when ``CTRL.SEQ_EN`` is cleared while beats are in the pipeline,
and those writes also take n = 2 with the tracker on.

Both sums are set to zero by reset, by a carried-out ``seq_clear``, and
at the end of every clock in which ``CTRL.ADAPT_EN`` or
``ADAPT_CTRL.ROT_EN`` is low. Clearing takes precedence over a write in
the same clock. The sums are unchanged at the end of any other clock
without a rotation write made, that is with no beat at the write stage
or with the unit suspended (which includes a clock in which a row
operation cancels the write). Up to P = 8 the sums do not exist and the
rate terms are zero.

The clamp keeps the loop closed after a reversal of the rotation. A
term at its limit of 32767 still lets an opposite gradient move p2 and
q2 below their saturation, whereas a sum that grew on to the 24-bit range would
hold p2 at its limit for as many beats as the sum takes to fall back to
that level, up to about 190 beats of full opposite gradient at n = 1.

At P = 64 a first-order rotation loop follows a constant rotation with
a lag of the rotation per beat (2.5e-3 rad at 1 Mrad/s) over its gain
per beat, and its delay of about 35 beats from the mimo input to the
output limits that gain. The rate sum makes it a second-order loop,
which follows a constant rate without lag once the sum has reached it.
The scale of 2^-6 keeps the rate noise small. A scale of 2^-5 read up to
0.5 dB less in the float receiver, and on a channel without SOP rotation
the rate path costs up to 0.12 dB.

The weight of 2 before DD lets the sums reach the rotation rate sooner
during acquisition, which at P = 64 reaches DD about three and a half
superframes after the first beat. The weight stays 2 in CPR and RDE, where
the FIR already takes decisions above P = 8, and falls back to 1 in DD
and LOCKED, so the steady rate noise is that of the 2^-6 sum. The float
runs behind these choices, among them a weight of 4 that lost the
polarization on one seed, are in the verification document (Accuracy at
P = 64).

The weight of 2 also needs the tracker. With ``ADAPT_CTRL.TRK_EN`` low
the rotation loop alone follows the polarization, and with its delay of
about 35 beats from the mimo input to the output at P = 64 the doubled
rate gain leaves it a negative phase margin at every step size, so n is
1 then.

Renormalization
~~~~~~~~~~~~~~~

In every clock c, for each matrix with views a16 and b16 (c16 and d16 for
the rotation):

::

   n   = a16re^2 + a16im^2 + b16re^2 + b16im^2                  (1.0 = 2^28)
   eps = sat16(rne_12(2^28 - n))                               (1.0 = 2^16)
   Ca  = rne_13(eps * a16),  Cb = rne_13(eps * b16)            (each part, 1.0 = 2^22)

A loop write at the end of clock c + 5 adds the Ca and Cb of clock c
(all from the views of clock c). The correction is ``1/16`` of the
first-order renormalization ``a (3 - n) / 2``. The full correction would
be applied five times before its effect is measured and would oscillate,
and with ``1/16`` the error of the norm decays without overshoot and
falls by a factor of eight or more in 25 writes. No correction is made
without a loop write, so a matrix written by the host keeps its values
until the loop writes it. A matrix of all zeros stays zero.

Tap centering
~~~~~~~~~~~~~

The unit computes, on every clock, from the working tap set,

::

   E[n] = sum over the four filters of (re >> 8)^2 + (im >> 8)^2
   T    = sum over n of E[n]
   D    = sum over n of (n - C) E[n]

where re and im are the 16-bit tap values. The centroid is D / T taps
from the centre tap, and ``ADAPT_CENTROID`` reports D and T.

While S is CMA, ``ADAPT_CTRL.CENTER_EN`` and ``CTRL.ADAPT_EN`` are high,
and no window request is pending, the unit requests a centering shift
when T is above zero and ``D >= 2T`` (k = +1) or ``D <= -2T`` (k = -1),
using the D and T of the working set as it was in clock c - 8 for a
request in clock c, and only
when no row operation is pending or in flight and none has been carried
out in the last 16 clocks. The request is carried out as the lowest
priority row operation. A centering
shift is a row operation that moves all four filters by one symbol,
``h'[n] = h[n + 2k]``, zero filled, with an unmarked push of the taps.
The net count of centering shifts is kept in ``ADAPT_ERR.CSHIFT``. In
every other state the centroid is only reported.

Convergence
~~~~~~~~~~~

Each beat that enters the FIR gradient also adds
``sum over k and both polarizations of eI'^2 + eQ'^2`` to a block power
sum W. At the block end

::

   POWER = min(65535, floor(W / 2^(1 + a + b + 8)))

which is the mean error power per symbol with 1.0 = 4096. POWER, COUNT and
MODE are written at the end of the clock in which the last beat of the
block reaches the block sum (end of t + 12 for a blind error), so
``ad_err`` shows them from the next clock on. A block is
below threshold when POWER is below ``ADAPT_THR.THR`` for a blind error,
or below ``ADAPT_THR.DD_THR`` for a decision error. For a CMA error of a
16QAM beat the threshold is ``THR + 891``, where 891 is the CMA error
power of noiseless 16QAM at its radius. That floor alone is close to the
reset THR, and at 18 dB the mean POWER of an ideally equalized 16QAM
signal is about 995, so without the offset 16 blocks in a row below THR
would take several thousand beats at P = 8. The format is that of the
beat that ends the block. ``ADAPT_ERR.COUNT``
counts consecutive blocks below threshold (saturating at 255) and is
set to 0 by a block at or above it, to 1 by a block below threshold
whose mode differs from that of the previous block, and to 0 in the
clocks that clear the block sum. ``ad_converged`` is registered: in
clock t + 1 it is high when, in clock t, ``CTRL.ADAPT_EN`` was low, or
COUNT was at least ``ADAPT_CTRL.CONV_BLOCKS``, S was CMA to LOCKED and,
if MODE was the decision error, COUNT was also at least ``128 / 2^b``
above P = 8 (b as under FIR update, read in clock t). The last term
holds RDE and DD until the decision blocks have stayed below threshold for
128 beats in a row, however short CPR was, and it is zero up to P = 8.

Step sizes and format
~~~~~~~~~~~~~~~~~~~~~

The step-size shifts m (4 bits each, ``ZM_MU_CMA``, ``ZM_MU_RDE``,
``ZM_MU_DD`` and ``ZM_MU_TRK`` fields of ``cm_pend_mu``) and the format
are held in two ``zm_commit_stage`` instances: one whose token is the
token bit of a valid mimo output beat, which serves the blind error,
the tracker and the rotation, and one on the ``cp_pre`` token, which
serves the decision error. Each beat carries its own values through the
pipeline, so a commit switches every loop on the token beat. After reset
the values are ``ZM_RST_MU`` and ``ZM_RST_FORMAT``.

The reset DD shift is 6. In tracking, the FIR follows a rotation of the
polarization on the receiver side of the DGD mainly through the decision
error, because the CMA error of 16QAM gives the tracker and rotation loops
a weak and noisy gradient. The regressors arrive at half the unit power
(the ingress AGC target), and the decision loop is closed over 46 clocks at
P = 8. A larger shift leaves too much crosstalk at 1 Mrad/s, and a smaller
one loses more to the delay of the loop than it gains in speed. The SOP
cases of ``test_top_blind`` run with this reset value.

The reset tracker shift is 6. From FOE entry the FIR error of 16QAM
changes from CMA to RDE, and until the decision error takes over only the
tracker follows the polarization rotation. With a shift of 8 it follows a
1 Mrad/s rotation too slowly, the X phase estimate of zm_cpr slips by half
a turn, and the sequencer restarts from DD. A smaller shift makes the
tracker follow the noise of its CMA gradient. In 16QAM at 22 dB a shift of
5 costs about 1.5 dB of output SNR, and a shift of 4, like a DD shift of 4
or 5, loses lock, although the register accepts these values. The
accuracy cases of the test plan run with the reset value.

Suspension
~~~~~~~~~~

The unit is suspended while a row operation is pending or its push is in
flight. No loop writes the working set then, and the FIR block and the
convergence count restart. A row operation carried out in a clock also
cancels any loop write of that clock, and the gradients of beats already
in the pipelines are discarded when they reach a write in a suspended
clock.

Timing
~~~~~~

For a beat on ``mi_*`` in clock t (blind) or on ``cp_pre_*`` in clock t
(decision):

======================================== ================ ================
Step                                     Blind            Decision
======================================== ================ ================
error e (or em) registered               end of t + 4     end of t + 5
tracker M read for the error at the FIR  clock t + 5      clock t + 6
regressor history read                   clock t + 7      clock t + 8
block sum updated                        end of t + 12    end of t + 13
accumulators written at a block end      end of t + 13    end of t + 14
``ad_taps_load``                         clock t + 14     clock t + 15
taps in use at the mimo FIR stage        clock t + 15     clock t + 16
======================================== ================ ================

The tracker and rotation pipelines have the same length at every P. A
lane sum that needs fewer adder levels is delayed to the same clock.

========================================== ================
Tracker step                               Clock (beat on ``mi_*`` in t)
========================================== ================
dp and w of every lane registered          end of t + 1
z registered                               end of t + 2
lane sum registered                        end of t + 4
q registered                               end of t + 5
a16 and b16 read for Da and Db             t + 6
Da and Db registered                       end of t + 7
a and b written, with Ca and Cb of t + 3   end of t + 8
``ad_trk_load``                            t + 9
tracker matrix in use in zm_mimo           t + 10
========================================== ================

========================================== ================
Rotation step                              Clock (beat on ``mi_*`` in t)
========================================== ================
CMA error e registered                     end of t + 4
S registered                               end of t + 8
Q read, formed from M and G of t + 6       t + 9
K registered                               end of t + 10
rp and rq registered (above P = 8)         end of t + 10
gp, gq, p2 and q2 registered               end of t + 11
c16 and d16 read for Dc and Dd             t + 12
c and d written, with Cc and Cd of t + 10  end of t + 15
Vp and Vq written with n gp and n gq       end of t + 15
``ad_rot_load``                            t + 16
rotation matrix in use in zm_mimo          t + 17
========================================== ================

Q is registered in every clock from the M and G of three clocks before,
and G in clock c is formed from the working taps of clock c - 4. The
rate sums written at the end of t + 15 are first read for the beat on
``mi_*`` in clock t + 6, so the rate terms of a beat leave out the
gradients of the five beats before it. ``2^14 rp`` has no bits below
2^14, so the rate terms enter p2 and q2 as a third operand of the
rounding adder.

A loop write in a suspended clock is dropped, and so is its load strobe.

Loop latencies
~~~~~~~~~~~~~~

A loop's latency runs from the clock of the beat on ``mi_*`` to the first
clock in which zm_mimo uses the set that includes that beat's error. A
set loaded in clock t is in use from clock t + 1.

=================================================== ====== ================================================
Loop                                                Clocks Source
=================================================== ====== ================================================
tracker, every P                                    10     load at 9, ``test_adapt_bringup`` (loop_latencies)
rotation, every P                                   17     load at 16, ``test_adapt_bringup`` (loop_latencies)
FIR with the blind error, every P                   15     load at 14, ``test_adapt_bringup`` (loop_latencies)
FIR with the decision error, P = 8, no gaps         46     16 from ``cp_pre`` (load at 15, same test) plus 30
=================================================== ====== ================================================

The 30 clocks from the mimo output to ``cp_pre`` at P = 8 with 32 phases
are 1 in zm_sync, 7 in zm_foe and 22 in zm_cpr, taken from their
specifications. The figures hold for a block of one beat. With a longer
block, the first beat of a block waits one more clock for each further
beat. The bound checker ``zm_adapt_sva`` asserts the tracker and
rotation latencies on every loop load (``a_trk_loop``, ``a_rot_loop``),
the form of both matrices in every clock (``a_trk_form``, ``a_rot_form``)
and the decision-directed latency at P = 8 against 64 clocks on every tap
load whose beat saw no gap (``a_dd_loop``).

Tap window
----------

The tap window is at APB ``0x2000`` (``ZM_WIN_TAP_BASE``). Each word holds
one complex value, the real part in bits 15:0 and the imaginary part in
bits 31:16, both signed.

=============== ============================================================
Word index      Contents
=============== ============================================================
f * 32 + n      tap n of filter f, for f = 0 to 3 and n below NTAPS
256 + m         tracker matrix element m (m00, m01, m10, m11)
260 + m         rotation matrix element m (r00, r01, r10, r11)
264             ``PUSH``, write only, reads zero
=============== ============================================================

A write to ``PUSH`` pushes the sets selected by its bits to zm_mimo:

===== ============= ==============================
Bit   Name          Set pushed
===== ============= ==============================
0     ``TAPS``      tap set
1     ``TRK``       tracker matrix
2     ``ROT``       rotation matrix
===== ============= ==============================

A matrix word reads the element built from the views (see Coefficients).
A write to a matrix word sets the value that the element is built from,
so you can write a full matrix, and the matrix takes the form:

=============== ============================================================
Word written    Change, for a written value v (16-bit parts)
=============== ============================================================
256 (m00)       a = v * 256
257 (m01)       b = v * 256
258 (m10)       b = -conj(v) * 256: ``b.re = sat24(-v.re * 256)``, ``b.im = v.im * 256``
259 (m11)       a = conj(v) * 256: ``a.re = v.re * 256``, ``a.im = sat24(-v.im * 256)``
260 to 263      the same for c and d of the rotation
=============== ============================================================

Written in any order, a matrix of the form (m10 = -conj(m01) and m11 =
conj(m00)) reads back as written. For any other matrix the later of the
two words that set a (or b) decides it. The written matrix is not
renormalized until a loop writes it.

A write to a coefficient changes only the working set, and zm_mimo keeps
the set it last loaded. To load a new set, write all its words in any
order and then write ``PUSH``. zm_mimo never sees part of a set, because
it loads only on a push and a push is never mixed with window writes
(see Order of operations).

An access is refused (``ad_win_err`` high, ``ad_win_rdata`` zero, nothing
changed, nothing pushed) when:

- the index is not listed above, or n is NTAPS or more;
- it is a write and ``CTRL.ADAPT_EN`` is high.

Reads are allowed under either owner. A write that is not refused returns
``ad_win_rdata`` zero. A read while the adaptation runs returns the
16-bit value of the working set in the clock in which the request is
seen, which includes every loop write up to the end of the clock before.
The loops keep running during the access, so two reads of one set can
come from different updates. To read one consistent set, clear
``ADAPT_CTRL.FIR_EN``, ``TRK_EN`` and ``ROT_EN`` first.

Window timing
~~~~~~~~~~~~~

The unit sees a request in the first clock in which ``ad_win_req`` is
high, no acknowledge is being given and the unit is idle (no row operation
pending and no push in flight). It samples ``ad_win_we``, the index, the
write data and ``CTRL.ADAPT_EN`` in that clock, and a write takes effect
at the end of it. ``ad_win_ack`` is high for one clock, in the next clock.
The requester must hold ``ad_win_req`` high, with the same write enable,
index and data, until and including the clock of the acknowledge, and
drop it in the clock after. A request that is still high in the clock of
the acknowledge is not taken as a new one. An access waits for every pending row operation and its
push, 15 clocks for each, so at most 75 clocks when the five operations
are pending. Loop writes never delay an access, and no centering shift is
requested while ``ad_win_req`` is high, so the wait stays bounded while
the adaptation runs.

Pushes
------

A push sends the working set to zm_mimo with load strobes that follow
the zm_mimo pipeline, so that all three sets of one push apply from the
same input beat on. For a push started in clock t:

================= ========= =========================================
Strobe            Clock     Notes
================= ========= =========================================
``ad_rot_load``   t + 1
``ad_taps_load``  t + 7     ``ad_taps_mark`` with it for a row operation
``ad_trk_load``   t + 14
================= ========= =========================================

Only the selected sets are loaded. The buses always show the working set,
and zm_mimo samples them with the strobe. A push is in flight from clock
t + 1 until its last strobe. ``ad_reseed_done`` is high in the clock of
the ``ad_taps_load`` of a re-seed.

A loop write at the end of clock t raises the load strobe of its own set
in clock t + 1, without a mark and outside the push schedule, so each
loop reaches zm_mimo as soon as its set is written. A load strobe is high
when either source asks for it.

Row operations
--------------

A request pulse makes its operation pending. A pending operation is
carried out in a clock in which no push is in flight, and only the
highest of the pending operations in the order below is carried out in
one clock. The working set changes at the end of that clock, and the push
starts in the same clock. A second request of an operation that is still
pending is merged with it, and for the Y row shift the later count is
used.

======== ================= ================================================================================================================ ====================
Priority Request           Change to the working set                                                                                        Push
======== ================= ================================================================================================================ ====================
1        ``seq_clear``     reset values of the taps and of both matrices (a = c = 2^22, b = d = 0), rate sums zero                          all three, no mark
2        ``seq_reseed``    ``hyy[n] = conj(hxx[NTAPS-1-n])``, ``hyx[n] = -conj(hxy[NTAPS-1-n])``, the tracker is unchanged                  taps marked, tracker
3        ``sy_swap_req``   exchange hxx with hyx, hxy with hyy, and set ``a = conj(a)``, ``b = -conj(b)``                                   taps marked, tracker
4        ``sy_yshift_req`` hyx and hyy move by two taps per symbol of ``sy_yshift``, zero filled                                                           taps marked
5        centering         all four filters move by two taps, ``h'[n] = h[n + 2k]``, zero filled (see Tap centering)                          taps
======== ================= ================================================================================================================ ====================

Negation and conjugation saturate, so -(-32768) is 32767 and -(-2^23)
is 2^23 - 1. The tracker follows the taps so that the tracker output is
exchanged together with the FIR output. The exchange is the swap matrix
on both sides, ``[0 1; 1 0] M [0 1; 1 0]``, which keeps the form and
exchanges m00 with m11 and m01 with m10 (exactly on the accumulators,
and on the views up to their rounding). A tracker of the form already
meets the re-seed rule ``m10 = -conj(m01)``, ``m11 = conj(m00)``, so the
re-seed leaves it as it is. The rotation matrix is changed by a restart
only.

``seq_clear`` is carried out only while ``CTRL.ADAPT_EN`` is high, because
host-owned taps are configuration. Under either owner it cancels any
pending re-seed, exchange and shift (the Y row shift and the centering
shift) and clears the Y shift and centering counts.

The Y row shift moves the Y output by whole symbols so that the two
outputs can be brought into the same symbol when their main taps lie in
different symbols, which a re-seed can cause. ``sy_yshift`` is a signed
count k (-4 to 3) taken with the request, and both Y filters become

   h'[n] = h[n + 2k], and zero where n + 2k is outside 0 to NTAPS - 1

With k = 1 the Y output comes one symbol earlier: Y output lane j then
holds what lane j + 1 would have held. A negative k delays the Y output.
Taps shifted out are lost. zm_sync sees the result on the marked output
beat. The net count, the sum of every k since reset or the last
``seq_clear``, is kept in ``ADAPT_STATUS.YSHIFT``.

Singularity detector
--------------------

The detector works on the working tap set on every clock. With the active
tap count A from the commit stage (tap n active when ``abs(n - C) <=
floor(A / 2)``), for each filter f:

   S_f = sum of hf[n] over the active taps (exact, real and imaginary parts)

   g_f = clip16(floor(S_f / 4))

   Dv = g_xx g_yy - g_xy g_yx (exact complex arithmetic)

   d = clip16(floor(Dv / 65536)) on each part

   mag = max(abs(d_re), abs(d_im))

where clip16 clips to -32768 to 32767. With the reset taps, g_xx = g_yy =
4096 and mag = 256. The singular level is high when ``CTRL.ADAPT_EN`` is
high and mag is below ``ADAPT_CTRL.SING_THR``, and ``ad_singular`` is
high in the first clock of the level. A coefficient changed at the end of
clock t is seen by the level in clock t + 10, and the level uses
``CTRL.ADAPT_EN`` and the threshold of the clock before. A threshold of
zero disables the detector. The level is low in clocks r to r + 9 after
reset (see ``ADAPT_STATUS``).

The active tap count is held in a ``zm_commit_stage`` whose token is the
token bit of ``mi_tag`` on a valid mimo output beat, so it switches on the
same beat as the count in zm_mimo. After reset it is NTAPS.

The responses ``g_f`` are also the G of the rotation update. G in clock
c comes from the working set of clock c - 4.

Registers
---------

``ADAPT_CTRL`` (``0x0160``, reset ``0x100F_0020``):

====== ================ ===== =========================================================
Bits   Field            Reset Meaning
====== ================ ===== =========================================================
7:0    ``SING_THR``     32    singular when mag is below this value (256 is a unit determinant)
10:8   ``BLOCK``        0     FIR block of 2^BLOCK beats, values above 4 act as 4
15:12  ``LEAK``         0     FIR leakage shift L, 0 disables leakage
16     ``FIR_EN``       1     the FIR loop writes the taps
17     ``TRK_EN``       1     the tracker loop writes the tracker matrix, and above P = 8 allows the rate weight of 2
18     ``ROT_EN``       1     the rotation loop writes the rotation matrix
19     ``CENTER_EN``    1     tap centering during CMA
23:20                   0     write zero
31:24  ``CONV_BLOCKS``  16    blocks below threshold for ``ad_converged``
====== ================ ===== =========================================================

``ADAPT_THR`` (``0x0168``, reset ``0x019A_0400``):

====== ============== ===== ===========================================================
Bits   Field          Reset Meaning
====== ============== ===== ===========================================================
15:0   ``THR``        1024  CMA and RDE error power threshold, 1.0 = 4096 (CMA in 16QAM adds 891)
31:16  ``DD_THR``     410   decision error power threshold, 1.0 = 4096
====== ============== ===== ===========================================================

``ADAPT_ERR`` (``0x016C``, read only):

====== ============== ===========================================================
Bits   Field          Meaning
====== ============== ===========================================================
15:0   ``POWER``      POWER of the last FIR block
23:16  ``COUNT``      consecutive blocks below threshold
25:24  ``MODE``       FIR error of the last block: 0 none, 1 CMA, 2 RDE, 3 decision
27:26                 zero
31:28  ``CSHIFT``     net centering shift in symbols, signed, saturating at -8 and 7
====== ============== ===========================================================

``ADAPT_CENTROID`` (``0x0170``, read only):

====== ============== ===========================================================
Bits   Field          Meaning
====== ============== ===========================================================
15:0   ``MOMENT``     ``sat16(floor(D / 16))``, signed
31:16  ``ENERGY``     ``min(65535, floor(T / 16))``
====== ============== ===========================================================

The centroid is MOMENT / ENERGY taps after the centre tap, where a
positive value means that the energy lies towards tap NTAPS - 1 (earlier
samples). In clock c both fields show the working set as it was in clock
c - 7, and they are zero in clocks r to r + 6 after reset (r is the first
clock in which ``rst_n`` is high).

``ADAPT_STATUS`` (``0x0164``, read only):

====== ============== ===========================================================
Bits   Field          Meaning
====== ============== ===========================================================
0      ``OWNER``      ``CTRL.ADAPT_EN`` of the clock before
1      ``SINGULAR``   singular level
2      ``BUSY``       a row operation is pending or a push is in flight
7:4    ``YSHIFT``     net Y row shift in symbols, signed, saturating at -8 and 7, positive is earlier
15:8                  zero
31:16  ``DET``        mag of the detector
====== ============== ===========================================================

In clock c, ``BUSY`` is high when an operation is pending in it or a push
is in flight in it, and ``DET`` and ``SINGULAR`` are the mag and the level
of that clock. ``OWNER`` is ``CTRL.ADAPT_EN`` of clock c - 1, because the
unit registers it before the port, and it is low in clock r. The level
is formed from the mag of the clock before, so a coefficient changed at
the end of clock t shows in ``DET`` in clock t + 9 and in the level in
clock t + 10.

The detector pipeline is not reset, so it holds values from before a
reset. A reset valid flag follows each beat of it, and ``DET`` is zero
until the flag reaches the mag. With r the first clock in which
``rst_n`` is high, ``DET`` in clock c is the mag of the working set of
clock c - 8 when c is r + 8 or later, and zero in clocks r to r + 7,
whatever the length of the reset. From r + 8 on it reads 256 with the
reset taps.

Order of operations
-------------------

The window, the row operations and the pushes share the working set and
are carried out one at a time. A row operation waits for a push in flight
to finish, and a window access waits for both. So:

- a window write and a row operation requested in the same clock: the
  write is carried out first when it is seen in that clock, otherwise the
  operation is;
- a ``PUSH`` write always pushes the set as it is after every earlier
  write and operation;
- two operations requested together are carried out in priority order,
  each with its own push, at least 15 clocks apart;
- a loop write and a row operation in the same clock: the operation is
  carried out and the loop write is dropped (see Suspension);
- a window read and a loop write in the same clock: the read returns the
  value before the write.

Reset
-----

The chip has a single clock domain, and ``rst_n`` resets the whole unit.
It sets the working set to its reset values, clears the rate sums, every pending
operation, push in flight, the Y shift and centering counts, the valid
flags of the detector, the centroid and every loop pipeline, the block
sum, regressor history and convergence count, sets the active tap count, step sizes and format to
their reset values, and drops an access in progress without an
acknowledge. All load strobes and pulses are low during reset and in the
clock after it. While ``rst_n`` is low the unit sees no request. In the
first clock after reset a pending window request is seen and a row
operation request is taken.

The data registers of the detector, centroid and loop pipelines are not
reset. They can hold values from before a reset shorter than the
pipeline, so nothing from them reaches a register or an output before
its valid flag (``DET`` and ``ADAPT_CENTROID`` read zero until then).
