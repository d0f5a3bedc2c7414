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

The adaptation algorithms (CMA, radius-directed and decision-directed
updates, the tracker and rotation updates, leakage and tap centering) are
not built yet. Until they are, the working set changes only through the
window and the row operations, and the inputs that they will use
(``mi_x*``, ``mi_reg_*``, ``cp_*``, ``cm_pend_mu``, ``cm_pend_format``
and ``seq_state``) are ignored.

Ports
-----

====================== === =================== ===================================================================================
Port                   Dir Width               Meaning
====================== === =================== ===================================================================================
``clk``                in  1                   clock
``rst_n``              in  1                   active-low asynchronous reset
``mi_valid``           in  1                   mimo output beat valid
``mi_x*``, ``mi_y*``   in  P x 12 each         mimo output symbols (reserved for the adaptation)
``mi_tag``             in  36 + 4P             mimo output tag, the token bit is used
``mi_reg_valid``       in  1                   regressor valid (reserved)
``mi_reg_*``           in  NADAPT x NTAPS x 12 regressors (reserved)
``cp_valid``, ``cp_*`` in  P x 12 each         cpr output stream (reserved)
``cm_pend_taps``       in  5                   pending active tap count, taken on the mimo output token
``cm_pend_mu``         in  16                  pending step sizes (reserved)
``cm_pend_format``     in  1                   pending format (reserved)
``cfg_ctrl``           in  32                  ``CTRL``, bit ``ZM_CTRL_ADAPT_EN`` gives the taps to the adaptation
``cfg_adapt_ctrl``     in  32                  ``ADAPT_CTRL``
``seq_state``          in  4                   sequencer state (reserved)
``seq_clear``          in  1                   restart pulse
``seq_reseed``         in  1                   re-seed request pulse
``sy_swap_req``        in  1                   row exchange request pulse
``sy_yshift_req``      in  1                   Y row shift request pulse
``sy_yshift``          in  3                   with ``sy_yshift_req``: signed Y row shift in symbols, positive moves the Y output earlier
``ad_win_req``         in  1                   window request
``ad_win_we``          in  1                   window write
``ad_win_addr``        in  12                  window word index
``ad_win_wdata``       in  32                  write data
``ad_win_ack``         out 1                   one-clock acknowledge
``ad_win_rdata``       out 32                  read data, valid with the acknowledge
``ad_win_err``         out 1                   access refused, valid with the acknowledge
``ad_taps_re``         out 4 x NTAPS x 16      working tap set, real parts, filter f tap n at ``[(f*NTAPS + n)*16 +: 16]``
``ad_taps_im``         out 4 x NTAPS x 16      working tap set, imaginary parts
``ad_taps_load``       out 1                   mimo loads the tap set
``ad_taps_mark``       out 1                   with ``ad_taps_load``: the set comes from a row operation
``ad_rot_re``          out 4 x 16              working rotation matrix r00, r01, r10, r11, real parts
``ad_rot_im``          out 4 x 16              working rotation matrix, imaginary parts
``ad_rot_load``        out 1                   mimo loads the rotation matrix
``ad_trk_re``          out 4 x 16              working tracker matrix m00, m01, m10, m11, real parts
``ad_trk_im``          out 4 x 16              working tracker matrix, imaginary parts
``ad_trk_load``        out 1                   mimo loads the tracker matrix
``ad_converged``       out 1                   level, high while the host owns the taps
``ad_singular``        out 1                   one-clock pulse: the 2x2 response became singular
``ad_reseed_done``     out 1                   one-clock pulse: the re-seeded set is being loaded
``ad_status``          out 32                  contents of ``ADAPT_STATUS``
====================== === =================== ===================================================================================

``sy_yshift_req``, ``sy_yshift``, ``ad_rot_re``, ``ad_rot_im`` and
``ad_rot_load`` are not yet connected in ``zm_top``. The Y row shift
inputs are driven by zm_sync and the rotation outputs go to zm_mimo.

Coefficients
------------

Filter f is hxx (0), hxy (1), hyx (2) or hyy (3), with X_out = hxx X +
hxy Y and Y_out = hyx X + hyy Y. Taps and matrix elements are 16-bit I and
Q with 1.0 = 16384, and the tap order and the formulas that use them are
those of the zm_mimo specification. After reset the working set is a
centred unit tap on hxx and hyy (tap C = (NTAPS - 1) / 2 is 16384, every
other tap zero) and the identity for both matrices, which equals the
reset contents of zm_mimo, so no push is needed after reset.

The taps are owned by the host while ``CTRL.ADAPT_EN`` is low and by the
adaptation while it is high. Ownership decides only whether window writes
are accepted. Row operations are carried out under either owner.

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
``ad_win_rdata`` zero.

Window timing
~~~~~~~~~~~~~

The unit sees a request in the first clock in which ``ad_win_req`` is
high, no acknowledge is being given and the unit is idle (no row operation
pending and no push in flight). It samples ``ad_win_we``, the index, the
write data and ``CTRL.ADAPT_EN`` in that clock, and a write takes effect
at the end of it. ``ad_win_ack`` is high for one clock, in the next clock.
A request that is still high in the clock of the acknowledge is not taken
as a new one. An access waits for every pending row operation and its
push, which is at most 75 clocks when all four operations are pending.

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
1        ``seq_clear``     reset values of the taps and of both matrices                                                                    all three, no mark
2        ``seq_reseed``    ``hyy[n] = conj(hxx[NTAPS-1-n])``, ``hyx[n] = -conj(hxy[NTAPS-1-n])``, ``m10 = -conj(m01)``, ``m11 = conj(m00)`` taps marked, tracker
3        ``sy_swap_req``   exchange hxx with hyx, hxy with hyy, m00 with m11 and m01 with m10                                               taps marked, tracker
4        ``sy_yshift_req`` hyx and hyy move by two taps per symbol of ``sy_yshift``, zero filled                                                           taps marked
======== ================= ================================================================================================================ ====================

Negation and conjugation saturate, so -(-32768) is 32767. The tracker
rows follow the taps so that the tracker output is exchanged or re-seeded
together with the FIR output.

``seq_clear`` is carried out only while ``CTRL.ADAPT_EN`` is high, because
host-owned taps are configuration. Under either owner it cancels any
pending re-seed, exchange and shift and clears the Y shift count.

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
zero disables the detector. The level is low for the first ten clocks
after reset.

The active tap count is held in a ``zm_commit_stage`` whose token is the
token bit of ``mi_tag`` on a valid mimo output beat, so it switches on the
same beat as the count in zm_mimo. After reset it is NTAPS.

``ad_converged`` is high while ``CTRL.ADAPT_EN`` is low. While it is high
the level will come from the adaptation algorithms, and until they are
built it stays low.

Registers
---------

``ADAPT_CTRL`` (``0x0160``, reset ``0x0000_0020``):

====== ============== ===========================================================
Bits   Field          Meaning
====== ============== ===========================================================
7:0    ``SING_THR``   singular when mag is below this value (256 is a unit determinant)
31:8                  reserved for the adaptation, write zero
====== ============== ===========================================================

``ADAPT_STATUS`` (``0x0164``, read only):

====== ============== ===========================================================
Bits   Field          Meaning
====== ============== ===========================================================
0      ``OWNER``      ``CTRL.ADAPT_EN`` as seen by the unit
1      ``SINGULAR``   singular level
2      ``BUSY``       a row operation is pending or a push is in flight
7:4    ``YSHIFT``     net Y row shift in symbols, signed, saturating at -8 and 7, positive is earlier
15:8                  zero
31:16  ``DET``        mag of the detector
====== ============== ===========================================================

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
  each with its own push, at least 15 clocks apart.

Reset
-----

The chip has a single clock domain, and ``rst_n`` resets the whole unit.
It sets the working set to its reset values, clears every pending
operation, push in flight, the Y shift count and the detector, sets the
active tap count to NTAPS, and drops an access in progress without an
acknowledge. All load strobes and pulses are low during reset and in the
clock after it. While ``rst_n`` is low the unit sees no request. In the
first clock after reset a pending window request is seen and a row
operation request is taken.
