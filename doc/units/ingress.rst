zm_ingress: front-end conditioning
==================================

zm_ingress takes the four 8-bit ADC lanes and delivers 12-bit complex
samples at the operating level of the chain. Each ADC lane is delayed by
its own programmable skew, has its DC offset removed, and the I and Q
lanes of each polarization are orthogonalized by Gram-Schmidt. An AGC per
polarization then scales the samples to a programmable target level. The
DC, Gram-Schmidt and AGC coefficients are estimated from block-averaged
statistics and recomputed by the shared multicycle reciprocal, and the
coefficients are applied to every sample at full rate. The unit also
reports the raw power and the clip count of each polarization to mon.

The latency is 7 clocks at every P. Output beat n leaves exactly 7 clocks
after input beat n, and ``ig_valid`` and ``ig_sb`` are delayed by the same
number of clocks.

Ports
-----

================= ===== ======== ===================================================
Port              Dir   Width    Meaning
================= ===== ======== ===================================================
``clk``           in    1        clock
``rst_n``         in    1        active-low asynchronous reset
``adc_valid``     in    1        input beat valid
``adc_xi``        in    2P x 8   X in-phase ADC samples, lane k at ``[k*8 +: 8]``
``adc_xq``        in    2P x 8   X quadrature ADC samples
``adc_yi``        in    2P x 8   Y in-phase ADC samples
``adc_yq``        in    2P x 8   Y quadrature ADC samples
``cm_tok``        in    1        commit token of the beat of the clock before
``cm_tok_lane``   in    6        symbol lane of symbol 0 in the beat of the clock before
``cfg_ing_skew``  in    32       ``ING_SKEW`` register
``cfg_ing_dc``    in    32       ``ING_DC`` register
``cfg_ing_gsop``  in    32       ``ING_GSOP`` register
``cfg_ing_agc``   in    32       ``ING_AGC`` register
``seq_clear``     in    1        sequencer restart pulse, not used (see below)
``ig_valid``      out   1        output beat valid
``ig_xi``         out   2P x 12  X in-phase samples, lane k at ``[k*12 +: 12]``
``ig_xq``         out   2P x 12  X quadrature samples
``ig_yi``         out   2P x 12  Y in-phase samples
``ig_yq``         out   2P x 12  Y quadrature samples
``ig_sb``         out   8        sample-domain sideband
``ig_stat_valid`` out   1        one-clock pulse: the four statistics below are new
``ig_power_x``    out   32       mean raw power of X, ADC LSB^2 with 8 fraction bits
``ig_power_y``    out   32       mean raw power of Y
``ig_clip_x``     out   16       clipped X samples in the last measurement block, saturating
``ig_clip_y``     out   16       clipped Y samples in the last measurement block
================= ===== ======== ===================================================

The sideband of an input beat is formed in the clock after the beat, from
its input register, as token ``cm_tok``, slip zero and lane
``cm_tok_lane`` of that clock. It is zero for a clock without
``adc_valid``.

Normal operation
----------------

All arithmetic is two's complement. ``floor`` is rounding towards minus
infinity, ``a >>> s`` is ``floor(a / 2^s)``, ``sat(v, W)`` clips v to the
signed W-bit range and ``clamp(v, lo, hi)`` clips v to [lo, hi]. The four
ADC lanes are called XI, XQ, YI and YQ.

Every beat passes through five steps, in this order. The same
coefficients serve all 2P samples of a beat.

Deskew
~~~~~~

Each ADC lane L is a stream of samples ``r_L[i]`` with i counted over
valid beats, so sample j of input beat n is ``r_L[2Pn + j]``. With the
skew ``s_L`` of that lane (0 to 16) the deskewed sample is

   d_L[2Pn + j] = r_L[2Pn + j - s_L]

where samples before the first beat after reset are zero. The unit keeps
the last 16 samples of every lane in a history register that moves only
on valid beats, so the delay reaches across beat boundaries at every P,
including P = 4 where a beat holds 8 samples. Each beat is deskewed
with the ``ING_SKEW`` value present in the clock in which it enters the
unit, so a new value applies from the first beat that enters after the
register has changed. The history is not cleared when it changes.

DC removal
~~~~~~~~~~

Every lane has a DC estimate ``dc_L``, a signed value with 8 fraction
bits (17 bits, so -128.0 to +127.996). The rounded estimate

   dcr_L = (dc_L + 8) >>> 4

has 4 fraction bits, and the DC-free sample is

   v = 16 * d - dcr_L

a 13-bit value with 4 fraction bits. No saturation is needed.

Gram-Schmidt orthogonalization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each polarization has two coefficients, ``a`` and ``b``, signed 16-bit
with 1.0 = 16384. The in-phase lane passes unchanged and the quadrature
lane is corrected:

   gi = vi

   gq = sat((a * vq + b * vi + 8192) >>> 14, 13)

Automatic gain control
~~~~~~~~~~~~~~~~~~~~~~

Each polarization has a gain ``g``, unsigned 16-bit with 1.0 = 1024, so
the gain ranges from 1/1024 to almost 64. The output components are

   out = sat((g * gc + 512) >>> 10, 12)

for gc = gi and gc = gq. Because v carries 4 fraction bits, a gain of
1.0 maps an ADC step of one LSB to 16 output LSB.

Operating level
~~~~~~~~~~~~~~~

The default target is 512 rms per component, a mean complex power of
2^19 per polarization, which leaves 12 dB of headroom to the 12-bit
limit of 2047. This level is the input level that mimo and the rest of
the chain are scaled for, and MIMO taps computed for a known channel can
assume it.

Statistics and updates
----------------------

Blocks
~~~~~~

The unit counts valid beats from reset in periods of 2H beats. The first
H beats of a period are the measurement block and the last H beats leave
time for the reciprocal. Every beat of period n uses the coefficients
computed from the measurement block of period n - 1, and period 0 uses
the reset values. The coefficients never change within a period.

The statistics use the first NS = min(2P, 16) sample lanes of every beat
of the measurement block, and H = 8192 / NS, so every block holds 8192
samples per lane (Q = 13) at every P. The clip counts use all 2P lanes.

=== ====== ==========
P   NS     H (beats)
=== ====== ==========
4   8      1024
8   16     512
16  16     512
64  16     512
=== ====== ==========

Sums
~~~~

Over the measurement block, for every lane and polarization:

============== ============================================ ================
Sum            Terms                                        Taken from
============== ============================================ ================
``S_dc`` (L)   ``d`` of lane L                              deskew output
``S_raw`` (p)  ``di^2 + dq^2``                              deskew output
``S_i`` (p)    ``gi``                                       Gram-Schmidt output
``S_q`` (p)    ``gq``                                       Gram-Schmidt output
``S_ii`` (p)   ``gi^2``                                     Gram-Schmidt output
``S_qq`` (p)   ``gq^2``                                     Gram-Schmidt output
``S_iq`` (p)   ``gi * gq``                                  Gram-Schmidt output
``S_out`` (p)  ``outi^2 + outq^2``                          AGC output
``clip`` (p)   count of ``d = -128`` or ``d = 127``,        deskew output
               I and Q counted separately, all 2P lanes
============== ============================================ ================

The sums are exact. With Q = 13, the means are ``M_x = S_x >>> Q`` for ``S_ii``,
``S_qq``, ``S_iq`` and ``S_out``.

Published statistics
~~~~~~~~~~~~~~~~~~~~

At the end of every measurement block ``ig_power_p = S_raw >>> (Q - 8)``
and ``ig_clip_p = min(clip, 65535)`` are loaded, and ``ig_stat_valid`` is
high for one clock in the clock where they change. That clock comes 7, 7,
8 or 9 clocks (at P = 4, 8, 16 and 64) after the last beat of the block
is presented at ``adc_*``, because the tree that sums the clip count over
all 2P lanes grows with P. The values hold until the next block. At the
default operating point the power is the mean of ``xi^2 + xq^2`` in ADC
LSB^2 with 8 fraction bits, and a full-scale square wave on both lanes
reads 2 * 128^2 * 256 = 2^23. After reset both are zero.

Ratio
~~~~~

The coefficient updates use one ratio function built on the shared
reciprocal ``zm_recip`` with IN_W = 16, OUT_W = 16 and FRAC = 31. For an
unsigned denominator den and a signed numerator num:

#. Let p be the position of the leading one of den (p = 0 when den = 0).
#. If p >= 15, ``dn = den >> (p - 15)`` and ``nn = num >>> (p - 15)``.
   Otherwise ``dn = den << (15 - p)`` and ``nn = num << (15 - p)``.
#. ``n16 = clamp(nn, -2^17, 2^17 - 1) >>> 2``.
#. ``r = min(65535, floor(2^31 / dn))``, and r = 65535 when dn = 0.
#. ``ratio(num, den) = (n16 * r) >>> 15``.

The result is ``num / den`` with 14 fraction bits, within about 2^-14
relative error while ``|num| <= 2 * den``.

DC update
~~~~~~~~~

For every lane, with k = ``DC_SHIFT`` and ``m = S_dc >>> (Q - 8)`` (the
block mean with 8 fraction bits):

   dc' = dc + ((m - dc) >>> k)

when ``DC_EN`` is set, and dc' = 0 otherwise. The estimate is a
first-order filter of the block means with a time constant of 2^k
periods.

Gram-Schmidt update
~~~~~~~~~~~~~~~~~~~

The Gram-Schmidt update works on the second moments about the block
means, so a DC residual that the DC filter has not yet removed does not
look like an I/Q imbalance. The block means carry 4 more fraction bits
than v:

   mi = S_i >>> (Q - 4)

   mq = S_q >>> (Q - 4)

   C_ii = max(0, M_ii - ((mi * mi) >>> 8))

   C_qq = max(0, M_qq - ((mq * mq) >>> 8))

   C_iq = M_iq - ((mi * mq) >>> 8)

When ``GSOP_EN`` is clear, a' = 16384, b' = 0 and the update count n is
cleared. When it is set and ``C_ii < 2^GSOP_MIN`` or
``C_qq < 2^GSOP_MIN``, a, b and n hold. Otherwise the update takes the
step s, which is 0 while n < 4 and ``GSOP_SHIFT`` once n = 4, raises n
by one (up to 4) and computes

   e = clamp(ratio(-C_iq, C_ii), -32768, 32767) >>> s

   c = 16384 + ((clamp(ratio(3 C_ii + C_qq, C_ii + 3 C_qq), 0, 65535) - 16384) >>> s)

   a' = clamp((c * a) >>> 14, 4096, 32767)

   b' = clamp((c * clamp(b + e, -32768, 32767)) >>> 14, -32768, 32767)

With s = 0 the term e removes the measured correlation of gq with gi,
and c is the rational approximation (3r + 1) / (r + 3) of sqrt(r) for the
power ratio r = C_ii / C_qq, which equals sqrt(r) to third order near
r = 1 and never leaves (1/3, 3). No square root is needed, and such a
full step converges to equal I and Q power within two or three periods.

A full step also carries the whole noise of one 8,192-sample estimate,
about 1/sqrt(8192) = 0.011 rms in b / a for Gaussian input. The first four updates after
reset, or after ``GSOP_EN`` is set again, take full steps, so a phase
imbalance of 15 degrees or an amplitude imbalance of 3 dB is pulled in as
fast as with unfiltered estimates. Every later update moves a and b by
2^-GSOP_SHIFT of the full correction, a first-order filter of the
estimates with a time constant of about 2^GSOP_SHIFT periods. At the
reset value of 2 the filter passes sqrt(1/7), about 0.38, of the noise
of a full step. The count n is reset state of each polarization and is not cleared by
``seq_clear``.

AGC update
~~~~~~~~~~

With the target ``T = 2 * AGC_TARGET^2``, the mean complex power of the
target level: when ``AGC_EN`` is clear, g' = 1024. When it is set and
``M_out < 2^AGC_MIN``, g holds, so an absent or all-zero input leaves the
gain where it was. Otherwise

   c = clamp(ratio(3 T + M_out, T + 3 M_out), 0, 65535)

   g' = clamp((c * g) >>> 14, 1, 65535)

The gain moves by at most a factor of 3 per period, so the output power
settles from a saturated input, from an all-zero input and after a
signal returns.

The three updates of one polarization read the coefficients in use
during the measurement block and write the coefficients for the next
period. The computation ends within 60 clocks of the last beat of the
measurement block entering the unit, and H is at least 512 beats, so it
is always done before the next period begins.

The AGC takes a full step every period and has no filter. Its power
estimate over 8,192 complex samples varies by about 0.05 dB, and the
output power stays well inside its 0.5 dB bound (within 0.1 dB of T in
the model tests of the accuracy table below).

Accuracy
~~~~~~~~

The following bounds hold for input with a DC offset of up to 16 LSB per
lane, an amplitude imbalance of up to 3 dB, a phase imbalance of up to
15 degrees and an rms level of 30 LSB per component, with the default
registers. They are measured over the measurement block of the period
that follows the stated number of periods of traffic. The output DC is
referred to the ADC input, that is divided by 16g/1024. The I/Q power
ratio and the correlation describe the unit itself. Each output
component is fitted by least squares to the in-phase and quadrature
components of the source and a constant, and the ratio and the
correlation are taken from the fitted coefficients. A plain sample
correlation of the output over one block would add the sample
correlation of the source, about 0.011 rms over 8,192 samples, which no
estimator can remove.

======================================= ================ ===========
Quantity                                Bound            After
======================================= ================ ===========
output DC per lane, at the ADC input    below 4 LSB       8 periods
I/Q power ratio per polarization        within 0.2 dB     8 periods
I/Q correlation ``|E[iq]| / E[i^2]``    below 0.02        8 periods
output power against ``T``              within 0.5 dB     6 periods
======================================= ================ ===========

From a saturated ADC input (every sample at -128 or 127) the output
power is within 0.5 dB of T after 6 periods. During an all-zero input
the gain holds, and when a signal of 8 LSB rms or more returns the
output power is within 0.5 dB of T after 8 periods, from any gain the
unit had reached.

Registers
---------

``ING_SKEW`` (``0x0100``, reset ``0x0000_0000``)

===== ============ =====================================================
Bits  Field        Meaning
===== ============ =====================================================
4:0   ``SKEW_XI``  delay of the XI lane in samples, 0 to 16
12:8  ``SKEW_XQ``  delay of the XQ lane
20:16 ``SKEW_YI``  delay of the YI lane
28:24 ``SKEW_YQ``  delay of the YQ lane
===== ============ =====================================================

A value above 16 is taken as 16.

``ING_DC`` (``0x0104``, reset ``0x0000_0102``)

===== ============ =====================================================
Bits  Field        Meaning
===== ============ =====================================================
3:0   ``DC_SHIFT`` time constant of the DC filter, 2^DC_SHIFT periods
8     ``DC_EN``    DC removal enabled, the estimate is zero when clear
===== ============ =====================================================

``ING_GSOP`` (``0x0108``, reset ``0x0000_2801``)

===== =============== ==================================================
Bits  Field           Meaning
===== =============== ==================================================
0     ``GSOP_EN``     orthogonalization enabled, identity when clear
11:8  ``GSOP_MIN``    no update while a lane power is below 2^GSOP_MIN
15:12 ``GSOP_SHIFT``  step of the updates after the first four, 2^-GSOP_SHIFT
===== =============== ==================================================

The ``GSOP_MIN`` default of 8 is a power of 256 in units of v, that is
one ADC LSB rms. ``GSOP_SHIFT`` 0 gives a full step on every update.

``ING_AGC`` (``0x010C``, reset ``0x0200_0081``)

===== ============== ===================================================
Bits  Field          Meaning
===== ============== ===================================================
0     ``AGC_EN``     gain control enabled, gain 1.0 when clear
7:4   ``AGC_MIN``    no update while the output power is below 2^AGC_MIN
26:16 ``AGC_TARGET`` target rms per output component, 1 to 2047
===== ============== ===================================================

A change to any field takes effect at the next period boundary, except
the skews, which apply from the next beat.

Sequencer states
----------------

The estimators run in every sequencer state and are not affected by
``seq_clear``. They follow the analog front end rather than the link, so
keeping them running through a restart avoids a level step in the
samples that the equalizer is about to acquire on. The token and its
lane pass through unchanged, and the unit has no committed field.

Reset
-----

The unit has one clock domain and ``rst_n`` resets all of it. Reset
clears the valid and sideband pipelines, so beats in flight are lost and
``ig_valid`` is low until the first beat after reset has passed through.
It clears the skew history and the period counter, sets dc to 0, a to
16384, b to 0, g to 1024 and the Gram-Schmidt update count to 0 in both
polarizations, clears every sum, the
published statistics and ``ig_stat_valid``, and stops a reciprocal in
progress. While ``rst_n`` is low the unit takes no beat. The first valid
beat after reset is beat 0 of period 0 and is taken in the first clock
after reset. The sample datapath has no reset, and its contents are never
used without a valid bit. ``ig_sb`` is zero whenever ``ig_valid`` is low,
and ``ig_power_x`` to ``ig_clip_y`` read zero from reset until the end of
the first measurement block.

Verification
------------

The bound checker ``zm_ingress_chk`` asserts the fixed latency of the
beat stream, the sideband, that new coefficients are ready before the
period that uses them, and that the statistics change only with their
strobe. The unit tests (``dv/tests/test_ingress_unit.py``) compare the
RTL with NumPy computations and, in ``residual_bounds``, with the model.
The model tests (``dv/tests/test_model_ingress.py``) check the accuracy
table at P = 8, 16 and 64 and the Gram-Schmidt update rule, full steps and
restart included, against the rule as written above.

============================ ===========================================================
Test                         Check
============================ ===========================================================
``deskew_and_reset``         identity coefficients and skews 0, 16, 5 and 11: every output equals 16 times the delayed input, with bubbles, a reset in mid-traffic and a beat in the first clock after reset, at P = 4, 8, 16 and 64
``skew_change``              skews rewritten on random clocks, often in the clock of a beat, with bubbles: every beat is deskewed with the skews of its own input clock, at P = 4, 8, 16 and 64
``residual_bounds``          DC, I/Q imbalance and level after 8 periods against the accuracy table, and the measured block equal to the model's, four filtered Gram-Schmidt steps included (P = 8)
``agc_saturated``            level after 6 periods of saturated input, gain held through silence, level 8 periods after the signal returns (P = 8)
============================ ===========================================================
