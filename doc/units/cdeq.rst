zm_cdeq: chromatic-dispersion equalizer
=======================================

zm_cdeq removes chromatic dispersion from the T/2 sample stream by
overlap-save filtering in the frequency domain. Each polarization has its
own N-point forward FFT and inverse FFT, where N = 4P, and both are fully
parallel and pipelined, so one transform of each kind starts on every
clock. One coefficient set of N complex values serves both polarizations.
Two coefficient banks are held in flops and written over APB, and the bank
in use is a committed field that switches on the token beat.

Throughout this section L = log2(N) is the number of radix-2 stages.

===== ===== ===== =============================
P     N     L     Latency (clocks, 8L + 5)
===== ===== ===== =============================
4     16    4     37
8     32    5     45
16    64    6     53
64    256   8     69
===== ===== ===== =============================

The twiddle table is built for N up to 256, so P must not exceed 64.

Ports
-----

=================== ===== ============ ===========================================
Port                Dir   Width        Meaning
=================== ===== ============ ===========================================
``clk``             in    1            clock
``rst_n``           in    1            active-low asynchronous reset
``ig_valid``        in    1            input beat valid
``ig_xi``           in    2P x 12      X in-phase samples, lane k at ``[k*12 +: 12]``
``ig_xq``           in    2P x 12      X quadrature samples
``ig_yi``           in    2P x 12      Y in-phase samples
``ig_yq``           in    2P x 12      Y quadrature samples
``ig_sb``           in    8            sample-domain sideband
``cm_pend_cd_bank`` in    1            pending bank select, taken on the token beat
``cm_bank_lock``    in    1            refuse all bank writes while high
``cd_win_req``      in    1            window request
``cd_win_we``       in    1            window write
``cd_win_addr``     in    12           window word index
``cd_win_wdata``    in    32           write data
``cd_win_ack``      out   1            one-clock acknowledge
``cd_win_rdata``    out   32           read data, valid with the acknowledge
``cd_win_err``      out   1            access refused, valid with the acknowledge
``cd_valid``        out   1            output beat valid
``cd_xi``           out   2P x 12      X in-phase samples
``cd_xq``           out   2P x 12      X quadrature samples
``cd_yi``           out   2P x 12      Y in-phase samples
``cd_yq``           out   2P x 12      Y quadrature samples
``cd_sb``           out   8            sideband of the input beat, unchanged
=================== ===== ============ ===========================================

Normal operation
----------------

Every input beat n brings 2P new complex samples per polarization,
x[2Pn] to x[2Pn + 2P - 1]. The unit keeps the previous valid beat in a
history register and forms the frame of N points

   f[m] = history lane m for m < 2P, and input lane m - 2P for m >= 2P.

The frame goes through the forward FFT, every bin k is multiplied by
coefficient H[k] of the selected bank, and the product goes through the
inverse FFT. Points 2P to 4P - 1 of the inverse transform are the output
beat, lane i taken from point 2P + i. Points 0 to 2P - 1 are discarded.
Both polarizations use the same coefficients and the same arithmetic.

The history register takes the input lanes only on a valid beat, so a
bubble does not disturb the overlap. After reset the history is zero. The
output for beat n needs beat n and the one before it only, so the unit has
no look-ahead, and output beat n leaves exactly 8L + 5 clocks after input
beat n. ``cd_valid`` and ``cd_sb`` are ``ig_valid`` and ``ig_sb`` delayed
by the same number of clocks. The output lanes are not defined while
``cd_valid`` is low.

Pipeline
~~~~~~~~

The frame register takes one clock. Each forward stage takes four clocks,
one for the halved sum and difference and three for the twiddle multiply
in ``zm_cmul``, while the sum waits in a three-clock delay. The coefficient
multiply takes three clocks. Each inverse stage takes four clocks, three
for the twiddle multiply and one for the sum and difference. The output
scaling takes one clock. So no stage holds more than one multiply or two
16-bit adds. The coefficient register in front of the multiply is loaded
from a 2:1 bank mux in the clock before, and the bank select that drives
the mux is replicated once per 16 bins.

Number formats
--------------

All arithmetic is two's complement. In the formulas below, ``rnd1(v)`` is
``floor((v + 1) / 2)``, a halving with round half up, and ``sat(v, W)``
clips v to the signed W-bit range. A complex multiply by a value
``w = wr + j wi`` with a right shift of S bits gives, on each part
separately,

   re = sat(floor((ar*wr - ai*wi + 2^(S-1)) / 2^S), 16)

   im = sat(floor((ar*wi + ai*wr + 2^(S-1)) / 2^S), 16)

from the exact sums. This is the shared complex multiplier with a 16-bit
output. Internal values in both transforms are 16 bits for each of the
real and imaginary parts.

Frame scaling
~~~~~~~~~~~~~

A 12-bit input component is multiplied by 8 to enter the forward
transform, so its 16-bit value is ``8 * x``.

Twiddle table
~~~~~~~~~~~~~

The twiddle factors come from one table of 128 entries for a 256-point
transform, with 1.0 at 16384:

   C[t] = floor(16384 * cos(2 pi t / 256) + 0.5)

   S[t] = floor(16384 * sin(2 pi t / 256) + 0.5)

for t = 0 to 127. The forward twiddle of index t is ``C[t] - j S[t]`` and
the inverse twiddle is ``C[t] + j S[t]``. A stage whose butterflies span
h points uses t = j * 128 / h for butterfly offset j (0 to h - 1). Note
that C[0] = 16384 and S[64] = 16384, so the multiplies by 1 and by -j
are exact.

Forward transform
~~~~~~~~~~~~~~~~~

The forward FFT is radix-2 decimation in frequency, with the input in
natural order. It has L stages, s = 0 to L - 1, and stage s has span
h = N / 2^(s+1). The N points are split into blocks of 2h, and within each
block point i (offset j from the block start, j < h) pairs with point
i + h. With a = v[i] and b = v[i + h], the stage computes

   v'[i] = sat(rnd1(a + b), 16)

   v'[i + h] = cmul(sat(rnd1(a - b), 16), C[t] - j S[t], S = 14)

with t = j * 128 / h. The halving and saturation apply to the real and
imaginary parts separately. After the last stage, point p holds bin
``bitrev(p)``, where bitrev reverses the L bits of p. Because every stage
halves, the result is 8/N times the DFT of the frame, apart from
rounding.

Coefficient multiply
~~~~~~~~~~~~~~~~~~~~

Point p of the forward result holds bin k = bitrev(p) and is multiplied by
coefficient H[k] of the selected bank (12-bit parts, 1.0 = 1024):

   u[p] = cmul(v[p], H[bitrev(p)], S = 11)

The shift of 11 rather than 10 halves the spectrum, which is what keeps
the inverse transform from overflowing.

Inverse transform
~~~~~~~~~~~~~~~~~

The inverse FFT is radix-2 decimation in time, with the input in
bit-reversed order and the output in natural order. It has L stages, and
stage s has span h = 2^s, with the same pairing as above. With a = u[i]
and b = u[i + h], the stage computes

   t = cmul(b, C[t'] + j S[t'], S = 14) with t' = j * 128 / h

   u'[i] = sat(a + t, 16) and u'[i + h] = sat(a - t, 16)

on stages that do not halve, and

   u'[i] = sat(rnd1(a + t), 16) and u'[i + h] = sat(rnd1(a - t), 16)

on stages that do. The halving stages are s = 2, 4 and 6 (the even stages
from 2 up to L - 1). The transform has no 1/N factor. The inverse result
is therefore 4 / 2^Q times the filtered frame, where Q is the number of
halving stages.

Output
~~~~~~

The output component of lane i is taken from point z = u[2P + i] of the
inverse result and scaled back to the sample level:

=== === ============================== =================
P   Q   Output                         Output step (LSB)
=== === ============================== =================
4   1   ``sat(rnd1(z), 12)``           1
8   2   ``sat(z, 12)``                 1
16  2   ``sat(z, 12)``                 1
64  3   ``sat(2 * z, 12)``             2
=== === ============================== =================

At P = 64 the least significant output bit is always zero.

Overflow
~~~~~~~~

A coefficient set is legal when every coefficient has a magnitude of at
most 1.0, that is ``re^2 + im^2 <= 1024^2``. With a legal set, no
internal saturation can occur for any 12-bit input. The forward transform
holds the magnitude of every point below 23,200, because every butterfly
halves. The coefficient multiply halves the amplitude of the spectrum,
and by Parseval's theorem the partial inverse transforms then grow by at most
a factor of sqrt(2) per stage. The halving stages keep every inverse
stage below 23,200 as well. The output saturation at 12 bits is the only
clipping in normal operation, and it is reached when the filtered signal
exceeds the sample range. A set that is not legal is still computed with
the saturation defined above, and never wraps.

Accuracy
~~~~~~~~

The table gives the error of the unit against a double-precision
overlap-save with the same quantized coefficients. The input is complex
Gaussian noise with 256 LSB rms per component (-18 dBFS), and the
coefficients are a dispersion that fills the overlap. The unit testbench
measures these figures and prints them on every run. The error power
scales with the transform size, and the SNR rises by 6 dB for every
doubling of the input level.

=== ================================ ==========
P   Error power (LSB^2, per part)    SNR (dB)
=== ================================ ==========
4   0.34                             52.1
8   0.57                             49.5
16  1.22                             46.1
64  7.15                             38.0
=== ================================ ==========

Coefficient banks
-----------------

The two banks each hold N coefficients, which are 12-bit I and Q with 1.0
at 1024. Coefficient k multiplies frequency bin k in natural DFT order,
where bin k is ``sum f[m] exp(-2 pi j k m / N)``. After reset every
coefficient of both banks is 1.0 (``re`` 1024, ``im`` 0), which makes the
unit a delay of 8L + 5 clocks with only rounding error, so the chain runs
from reset at zero dispersion.

To compensate a dispersion, compute the impulse response of at most
2P + 1 taps, with tap 0 at index 0 of a length-N array, take its N-point
DFT, scale it so that the largest magnitude is at most 1.0 and quantize
it. Output sample x[m] then becomes

   y[m] = sum over d = 0 to 2P of h[d] x[m - d]

which is the linear convolution, because the 2P samples of the history
cover the whole response. A response centred on tap P delays the signal by
P samples. The reach of a 2P + 1 tap response, for a spread over the full
sample bandwidth of 2 Rs at 1550 nm and 25.6 GBd, is:

=== ===================
P   Reach (ps/nm)
=== ===================
4   +/-380
8   +/-760
16  +/-1,520
64  +/-6,090
=== ===================

Window
~~~~~~

The banks are the CD window at APB ``0x1000`` (``ZM_WIN_CD_BASE``). The
window word index ``cd_win_addr`` is decoded as below.

========== ===========================================================
Index bits Meaning
========== ===========================================================
11:10      must be zero
9          bank (bank 1 starts at APB ``0x1800``)
8:0        coefficient index k, which must be below N
========== ===========================================================

A coefficient word is laid out as follows.

====== ======= ===================================================
Bits   Field   Meaning
====== ======= ===================================================
11:0   ``re``  real part, signed, 1.0 = 1024
15:12          reads zero, ignored on write
27:16  ``im``  imaginary part, signed
31:28          reads zero, ignored on write
====== ======= ===================================================

The unit sees a request in the first clock in which ``cd_win_req`` is high
while no access is in progress. It samples ``cd_win_we``, the index, the
write data, ``cm_bank_lock`` and the two bank selects (below) in that
clock. The write, when allowed, takes effect at the end of the next clock,
and ``cd_win_ack`` is high for one clock, three clocks after the request
was seen. The request must stay high until the acknowledge, and a request
that is still high in the clock of the acknowledge is not taken as a new
one, so the next access can be seen from the clock after the acknowledge.

An access is refused (``cd_win_err`` high, ``cd_win_rdata`` zero, no bank
changed) when:

- bits 11:10 of the index are not zero, or k is N or more;
- it is a write and ``cm_bank_lock`` is high;
- it is a write to an active bank.

Reads of either bank are allowed at any time, including while the lock is
high. A write that is not refused returns ``cd_win_rdata`` zero.

Bank switch
-----------

The bank select is the committed field ``cm_pend_cd_bank``. The unit holds
it in a ``zm_commit_stage`` that takes the pending value on the valid beat
whose sideband carries the token at the unit input. Every beat uses
exactly one bank for its whole computation, both polarizations and all N
bins, namely the bank committed at the time the beat entered. The frame
that holds the token beat in its second half uses the new bank, so the
first output beat computed with the new bank is the token beat itself,
and every earlier beat is computed with the old bank. A beat is never
computed from a mix of banks.

Inside the unit the select exists twice. The input select changes in the
clock after the token beat enters. The multiply select, which picks the
coefficients of the beat that enters the coefficient multiply, changes 4L
clocks after the token beat enters, when that beat reaches the coefficient
register. A bank is active while either select names it. Both name the
same bank except in those 4L clocks.

In the system ``cm_bank_lock`` is high from the acceptance of a commit
until it is done. So a bank cannot change between the arming of a switch
and the last beat computed with the old bank, and the bank that the token
selects is complete when it takes over.

Reset
-----

The chip has a single clock domain, and ``rst_n`` resets the whole unit at
once. It clears the valid and sideband pipelines, so beats in flight are
lost and ``cd_valid`` is low until the first beat after reset has passed
through. It sets the history to zero, both banks to 1.0 and the bank
select to bank 0 (``ZM_RST_CD_BANK``), and it drops an access in progress
without an acknowledge. While ``rst_n`` is low the unit takes no beat and
sees no request. In the first clock after reset a valid input beat is
taken and a pending request is seen. The transform pipeline itself has no
reset, and its contents are never used without a valid bit. During reset
``cd_win_ack`` and ``cd_win_err`` are low and ``cd_win_rdata`` is zero.
``cd_sb`` and ``cd_xi`` to ``cd_yq`` are defined only while ``cd_valid``
is high.

Verification
------------

The unit testbench (``dv/tests/test_cdeq.py``) runs every test at P = 4,
8 and 16. The P = 64 runs of ``overlap_save`` and ``bank_switch`` are
listed but not run, because the Verilator model of the 256-point unit does
not build within the CI budget. The P = 64 figure in the accuracy table
comes from the bit-exact model. Its reference is
a bit-exact NumPy model written from this section. NumPy's FFT, a
double-precision overlap-save and a direct convolution are independent
checks of the model and of the unit.

===================== ======================================================================================
Test                  Check
===================== ======================================================================================
``transform``         the forward and inverse transform modules, fed a new frame every clock, match the model bit for bit and ``numpy.fft`` within rounding
``identity``          with the reset banks and random bubbles every output beat matches the model, and the input within rounding
``overlap_save``      a dispersion of 2P + 1 taps in bank 1 matches the model bit for bit, and a direct convolution and a float overlap-save at 35 dB SNR or better
``bank_switch``       four switches under traffic each land on the token beat, and every beat equals the result of its own bank and differs from the other
``window``            reads, writes and refusals of both banks before, during and after a commit, spare and out-of-range indices, and the 4L-clock boundary of the multiply select
``reset_in_traffic``  a reset in mid-traffic with a write in flight, and a request held through a reset, each followed by a beat and an access in the first clock
===================== ======================================================================================

Every test also checks the exact output clock of every beat and the
sideband, and the acknowledge three clocks after each request. The bound
checkers (``rtl/cdeq/sva.f``) assert the window handshake, that nothing
crosses a port in reset, that a locked or active bank never changes, that
every copy of the bank select agrees, and the latency of valid and
sideband.
