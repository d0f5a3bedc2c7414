Demapper (zm_demap)
===================

zm_demap turns the phase-corrected symbols of both polarizations into
max-log LLRs, four per symbol, scaled by the inverse noise variance of the
polarization. The noise variance is estimated from the errors of the
pilot symbols, and its reciprocal is recomputed by the multicycle
``zm_recip`` after every estimation block, never per symbol. demap also
drives the output stream of the block.

Ports
-----

======================== === ============= ==================================================
Port                     Dir Width         Meaning
======================== === ============= ==================================================
``cp_valid``             in  1             input beat valid
``cp_xi`` .. ``cp_yq``   in  P x 12        phase-corrected symbols
``cp_tag``               in  ``ZM_TAG_W``  symbol-domain tags
``cm_pend_format``       in  1             pending format, taken on the token beat
``cfg_demap_ctrl``       in  32            ``DEMAP_CTRL`` register
``seq_state``            in  4             sequencer state
``llr_valid``            out 1             output beat valid
``llr_sof``              out 1             first beat of a superframe
``llr_format``           out 1             format of the output beat (0 QPSK, 1 16QAM)
``llr_data``             out 2 x P x 4 x 6 LLRs, packed as in the architecture
``dm_tok``               out 1             one-clock pulse when the token beat leaves
``dm_sigma_x``, ``_y``   out 32            ``DEMAP_SIGMA_X`` and ``DEMAP_SIGMA_Y`` registers
======================== === ============= ==================================================

LLR computation
---------------

Every dimension ``y`` (12-bit) of every symbol is demapped on its own.
With ``A = 324`` (16QAM inner level) the max-log distance differences,
divided by the common factor ``4A``, are:

=========== ======= ===========================================================
Format      Bit     ``u``
=========== ======= ===========================================================
16QAM       sign    ``y`` when ``|y| <= 648``, ``2*(y - 324)`` when ``y > 648``, ``2*(y + 324)`` when ``y < -648``
16QAM       level   ``|y| - 648``
QPSK        sign    ``y``
=========== ======= ===========================================================

The sign bit is bit 0 (I) or bit 2 (Q) and the level bit is bit 1 (I) or
bit 3 (Q) of the Gray map. For QPSK the I sign is bit 0 and the Q sign is
bit 1, and bits 2 and 3 are zero.

Each LLR is::

   LLR = sat31((u * W + 2^17) >>> 18)

where ``W`` is the 16-bit scale of the polarization and format and
``sat31`` limits the result to -31 to +31. ``u`` is at most 14 bits signed.

Scale
-----

The scale is::

   W = min(65535, (GAIN * R * F + 2^13) >> 14)

with ``GAIN`` from ``DEMAP_CTRL``, ``R`` the reciprocal of the
polarization and ``F = 4A`` of the format (1,296 for 16QAM and 2,896 for
QPSK, where ``A = 724`` is the QPSK level). ``R`` is::

   R = min(65535, floor(2^28 / S))

where ``S`` is the noise-variance estimate below (the complex error power,
so twice the per-dimension variance). This makes the LLR
``(GAIN / 16) * D / S``, where ``D`` is the max-log squared-distance
difference in symbol units. With the reset ``GAIN`` of 8 it is half of
the exact max-log LLR. At 18 dB in 16QAM (``S`` near 16,600) the sign
bit of an inner symbol gets about 12 and the level bit about -12, and the
sign bit of an outer symbol saturates.

After reset ``S`` is 16,384 and ``R`` is 16,384. They return to these
values in every clock in which ``seq_state`` is neither DD nor LOCKED, as
stated under Restart.
``W`` is recomputed continuously from ``GAIN`` and ``R`` through three
register stages, so a new ``R`` or ``GAIN`` is used from the fourth clock
on.

Noise variance
--------------

The reference beats are the ``plt`` beats, and the reference symbol is
lane 0 of the beat. The reference value of each dimension is +972 or
-972 in 16QAM and +724 or -724 in QPSK, with the sign from ``ref_x`` or
``ref_y`` (1 is negative), and the format is that of the beat. The error
of each dimension is ``y - ref``, saturated to -2047 to +2047, and the
error power of a symbol is ``eI^2 + eQ^2``.

Each reference beat adds the error power of its reference symbol to the
block sum of each polarization. A block is ``2^K`` reference beats,
where ``K`` is ``DEMAP_CTRL.SIGMA_SHIFT`` limited to 5 to 10, taken as
it was one clock before the term of a beat is summed. At the end of a
block ``S = sum >> K``, the sum and the beat count restart from zero,
and the reciprocal of ``S`` is started for each polarization. When a
term arrives while the open block already holds ``2^K`` beats or more,
because K was lowered, that block is dropped without an estimate and the
beat starts a new one, so blocks of the new length follow from that beat
on. The block ends when the error power of its last beat is summed,
``5 + ceil(log2(P) / 2)`` clocks after that beat entered demap (7 at
P = 8), and the reciprocal starts on the next clock. ``R`` takes the result when
``zm_recip`` reports done, 30 clocks after the start. A block ends at
least 32 clocks after the previous one, so the reciprocal is never busy
at a start. ``S`` is limited to ``2^24 - 1`` before the reciprocal.

A reference beat is counted when ``seq_state`` is DD or LOCKED in the
clock in which the beat enters demap. In any other state the block sum and
count stay at zero.

The training symbols are not used. zm_sync judges a training at the cpr
output, after its beats have entered demap, and a training that fails
that check (one of random corners, for example) is uncorrelated with its
references. At P = 8 its eight beats would raise ``S`` of their block
about 30 times at 18 dB in 16QAM, and the LLRs of the inner levels would
round to zero until the next block ends.

Restart
-------

In every clock in which ``seq_state`` is neither DD nor LOCKED, ``S``
and ``R`` are set to their initial values of 16,384, so ``dm_sigma_x``
and ``dm_sigma_y`` show 16,384 from the clock after the first such
clock. Every restart enters WAIT, CMA or FRAME, so an estimate taken
before a restart never scales the LLRs after the relock. The estimate is
discarded because pilots that were garbled while the sequencer was still
in DD or LOCKED (a burst or a slip) can leave ``S`` far too large, and
the LLRs of the relocked stream would then round to zero. Until the
first block after DD is entered ends, the LLRs are scaled by the initial
``R``, which matches an error power of 16,384 (near 18 dB in either
format).

The clearing takes priority over the end of a block. A block that ends in
a clock outside DD and LOCKED, because its last beat entered just before
the state changed, updates neither ``S`` nor ``R`` and starts no
reciprocal. A reciprocal result is taken into ``R`` only when
``seq_state`` is DD or LOCKED in the clock in which ``zm_recip`` reports
done, and is dropped otherwise.

Output stream
-------------

============== ======================================================
Output         Rule
============== ======================================================
``llr_valid``  the beat is valid and ``seq_state`` was LOCKED when it entered demap
``llr_sof``    ``llr_valid`` and the beat has the ``sof`` tag
``llr_format`` the active format of the beat
``llr_data``   the LLRs of the beat, valid with ``llr_valid``
``dm_tok``     the beat is valid and has the ``token`` tag, whatever the state
============== ======================================================

The format is taken from ``cm_pend_format`` on the valid input beat with
the ``token`` tag and applies to that beat and every later one. After
reset it is QPSK.

Reset
-----

While ``rst_n`` is low no beat is taken and ``llr_valid``, ``llr_sof`` and
``dm_tok`` are low. Reset returns ``S``, ``R`` and ``W`` to their initial
values, clears the block sum and count and sets the format to QPSK, so a
beat presented in the first clock after reset is demapped with the initial
scale. During reset ``llr_format`` is 0 (QPSK) and ``dm_sigma_x`` and
``dm_sigma_y`` show the initial ``S``. ``llr_data`` has no reset and is
defined only while ``llr_valid`` is high.

Latency
-------

An input beat leaves 4 clocks after it entered. demap has no look-ahead.

Registers
---------

``DEMAP_CTRL`` (read and write, reset ``0x0000_0608``):

=========== ===== ===== =================================================
Field       Bits  Reset Meaning
=========== ===== ===== =================================================
GAIN        4:0   8     LLR gain in units of 1/16
SIGMA_SHIFT 11:8  6     block length ``2^K`` reference beats, K from 5 to 10
=========== ===== ===== =================================================

``DEMAP_SIGMA_X`` and ``DEMAP_SIGMA_Y`` (read only):

====== ===== ====================================================================================
Field  Bits  Meaning
====== ===== ====================================================================================
S      23:0  the noise-variance estimate ``S`` of the polarization, 16,384 outside DD and LOCKED
====== ===== ====================================================================================
