Phase recovery (zm_cpr)
=======================

zm_cpr removes the residual carrier phase left by zm_foe with a blind phase
search (BPS) on each polarization, unwraps the estimate across lanes and
beats, and resolves the quarter-turn ambiguity with the training and pilot
symbols. The output is held for 128 symbols, so a cycle slip found at the
next used reference symbol is corrected on every symbol it affected before
any of them leaves the unit, also when a training lies between that
reference and the one before it.

The two polarizations are processed independently with the same rules.
Only the lock state is shared.

Ports
-----

====================================== === ============ =====================================================
Port                                   Dir Width        Meaning
====================================== === ============ =====================================================
``fo_valid``                           in  1            input beat valid
``fo_xi`` .. ``fo_yq``                 in  P x 12       input symbols, lane 0 in the low bits
``fo_tag``                             in  ``ZM_TAG_W`` symbol-domain tags
``cm_pend_format``                     in  1            pending format, taken on the token beat
``cm_pend_nphase``                     in  7            pending test-phase count, taken on the token beat
``sy_quad_x``, ``sy_quad_y``           in  2            initial quadrant from the sync training check
``sy_quad_valid``                      in  1            strobe for ``sy_quad_x`` and ``sy_quad_y``
``cfg_cpr_ctrl``                       in  32           ``CPR_CTRL`` register
``seq_state``                          in  4            sequencer state
``seq_clear``                          in  1            sequencer clear pulse
``cp_valid``                           out 1            output beat valid
``cp_xi`` .. ``cp_yq``                 out P x 12       corrected output symbols
``cp_tag``                             out ``ZM_TAG_W`` tags of the output beat, unchanged
``cp_lock``                            out 1            the quadrant is resolved and the references agree
``cp_uncorrectable``                   out 1            one-clock pulse, a reference showed a half-turn error
``cp_status``                          out 32           ``CPR_STATUS`` register
``cp_pre_valid``                       out 1            beat valid before the hold
``cp_pre_xi`` .. ``cp_pre_yq``         out P x 12       symbols before the hold (no slip correction)
``cp_pre_phase_x``, ``cp_pre_phase_y`` out P x 10       total phase removed from each symbol before the hold
``cp_pre_tag``                         out ``ZM_TAG_W`` tags of the beat before the hold
====================================== === ============ =====================================================

The ``cp_pre_*`` outputs carry the decision-directed error path towards
zm_adapt and leave ahead of the hold.

Phase units
-----------

Phases are 10-bit unsigned numbers with a full turn equal to 1024, so a
quarter turn is 256. Rotating a symbol by a phase ``phi`` always means
multiplying it by ``exp(-j*2*pi*phi/1024)``, that is, the phase is removed.

A rotation by a table phase uses ``zm_sincos`` and ``zm_cmul`` with
``B_W = 12`` and ``SHIFT = 11``. For a symbol ``r`` and phase ``phi`` the
result is ``zm_cmul(r, cos(phi) - j*sin(phi))``, rounded half up and
saturated to 12 bits on each part as the shared multiplier does, where
``cos`` and ``sin`` are the 12-bit table values (2047 at full scale).

A rotation by ``q`` quarter turns multiplies by ``(-j)^q``. It is exact
apart from saturation: ``q = 1`` maps ``(I, Q)`` to ``(Q, -I)``,
``q = 2`` to ``(-I, -Q)`` and ``q = 3`` to ``(-Q, I)``, and a negated
value of -2048 becomes +2047.

Test phases and distance
------------------------

The hardware grid has ``NPHASES`` test phases. Test phase ``i`` is the
phase ``i * 256 / NPHASES``. For every symbol ``r``, every test phase ``i``
and both polarizations, the rotated symbol ``y = rot(r, i * 256 / NPHASES)``
is sliced per dimension to the nearest level of the beat's format:

* QPSK: +724 for ``y >= 0``, else -724.
* 16QAM: +324 or -324 for ``|y| < 648`` and +972 or -972 otherwise, with the
  sign of ``y`` (zero counts as positive).

With the error ``e = y - level`` of each dimension, the quantized
magnitude is ``q = min(|e|, 1023) >> 3`` (0 to 127) and the distance is
``d = qI^2 + qQ^2`` (at most 32,258). The format is the active format of
the beat that contains the symbol.

Window and argmin
-----------------

The window sum of test phase ``i`` for symbol ``k`` of the stream is the
sum of ``d`` over symbols ``k-N`` to ``k+N``, where ``N`` is the window
half-length ``CPR_CTRL.HALF``. The window spans lanes and neighbouring
beats. Symbols before the first beat after reset or after ``seq_clear``
count as zero. The sum is at most 999,998 and is kept exactly in 20 bits.

The estimate ``a[k]`` is the test phase with the smallest window sum among
the phases of the centre symbol's subset. The subset holds every phase
``i`` for which ``(i * count) mod NPHASES`` is zero, where ``count`` is the
active test-phase count of the beat that contains symbol ``k``. For a
legal count (a power of two from 16 to ``NPHASES``) this is every
``(NPHASES / count)``-th phase. Because the distances are always taken on
the full grid, a window that straddles a count change still adds like
angles. When several phases share the smallest sum, the lowest index wins.

Unwrap
------

The estimates are unwrapped in stream order across lanes, with a carry
from the last lane of one valid beat to lane 0 of the next. With
``diff = a[k] - a[k-1]``:

* ``jump = -1`` when ``diff > NPHASES/2``,
* ``jump = +1`` when ``diff < -NPHASES/2``,
* ``jump = 0`` otherwise.

The quarter count is ``u[k] = u[k-1] + jump`` modulo 4, and the unwrapped
phase of the symbol is ``v[k] = a[k] + NPHASES * u[k]`` modulo
``4 * NPHASES`` (one full turn). After reset and after ``seq_clear`` the
carry is ``a = 0`` and ``u = 0``.

Each symbol is first rotated by its fine phase ``a[k] * 256 / NPHASES``
(the table rotation above). The result is called the fine symbol ``z``.

Quadrant offset and references
------------------------------

Each polarization has a quadrant offset ``off`` (2 bits, modulo 4). A
symbol entering the hold gets the quarter count ``t = u + off``. Its
pre-hold output is ``z`` rotated by ``t`` quarter turns, and its pre-hold
phase is ``(a * 256 / NPHASES + 256 * t) mod 1024``.

A beat with the ``trn`` tag is a reference beat with its reference in
lane P-1. A beat with the ``plt`` tag is a reference beat with its
reference in lane 0. The reference quadrant ``qref`` of the reference lane
follows from its ``ref_x`` or ``ref_y`` bits (I sign bit, Q sign bit):
(0,0) is 0, (1,0) is 1, (1,1) is 2 and (0,1) is 3. The quadrant of a fine
symbol uses the same numbering on the sign bits of ``z`` (zero counts as
positive). The reference error is::

   e = (quad(z) - t - qref) mod 4

evaluated on the reference lane with the quarter count it holds when the
beat enters the hold. An error of 1 or 3 is a quarter-turn slip, an error
of 2 is uncorrectable.

A reference is used on a polarization only when its fine symbol is close
to a diagonal, that is when ``4 * min(|zI|, |zQ|) >= max(|zI|, |zQ|)``
(within about 31 degrees). A reference symbol inside the transition of a
phase step can be off by nearly 45 degrees and would name the wrong
quadrant. An unused reference does nothing on that polarization. Its
open symbols stay open until the next used reference, nothing is corrected
and nothing is counted, and open symbols that leave the hold before that
reference keep the quarter count they have.

References are used only while ``seq_state`` is CPR, RDE, DD or LOCKED.
In the other states the unit is unresolved and unlocked, and
``sy_quad_valid`` is ignored. While locked, training references are not
used (see Training references while locked).

Hold and correction
-------------------

The hold keeps the last ``H = 128/P`` beats that entered it. It advances
only when a valid beat enters, and the beat that entered ``H`` beats
earlier leaves towards the output in the same clock. Every symbol in the
hold carries its quarter count ``t`` and an open bit.

The open symbols of a polarization are the symbols that entered after
the last used reference lane of that polarization. When a beat enters, its
lanes are added in order and each opens itself. On a reference beat the
reference lane is added and the event is then evaluated, the open symbols
up to and including the reference lane are corrected where needed and then
closed, and the later lanes of the beat (lanes 1 to P-1 of a pilot beat)
start the next interval.

A phase step of less than a quarter turn that the search follows the wrong
way round turns the estimate gradually across the window, so the estimate
gives no sign of the slip at the step itself. The slip is therefore placed
where the unwrapped phase passes the midpoint between the two references
that bound the interval. Each polarization keeps an anchor ``r0``, the
unwrapped phase ``v`` of its last used reference lane (zero after reset and
after ``seq_clear``). At a used reference with unwrapped phase ``r1``, with
differences taken modulo ``4 * NPHASES`` into the range ``-2 * NPHASES`` to
``2 * NPHASES - 1``::

   D    = r1 - r0
   w[k] = v[k] - r0
   s[k] = 2 * w[k] - D

An open symbol is near the anchor when ``D > 0`` and ``s[k] < 0``, or when
``D < 0`` and ``s[k] > 0``, so no symbol is near when ``D = 0`` and the
reference lane is never near. The corrected symbols are the open symbols
after the last near open symbol, up to and including the reference lane,
or every open symbol when none is near. The anchor then takes ``r1`` at
every used reference, whether or not anything was corrected.

While locked, a reference error ``e`` of 1 or 3 on a polarization adds
``e`` to ``t`` of every corrected symbol of that polarization and to
``off``, unless ``CPR_CTRL.NO_CORR`` is set. The correction is seen by the
beat leaving in the same clock, so every symbol of the interval is
corrected before it leaves. Lanes after the reference lane enter with the
new ``off``. Every error of 1 or 3 found while locked counts one slip in
``CPR_STATUS.SLIPS``, also when ``NO_CORR`` is set.

A reference error of 2 on a polarization while locked corrects
nothing on that polarization, pulses ``cp_uncorrectable``, counts in
``CPR_STATUS.UNCORR`` and clears both the lock and the resolved state. A
slip found on the other polarization by the same reference is still
corrected and counted.

The output symbol is ``z`` of the leaving beat rotated by its final
``t`` quarter turns. When a reference beat enters, the hold and the
entering beat together contain the last 128 + P symbols, the oldest
``P`` of them in the beat that leaves in the same clock. While locked,
pilots are 64 symbols apart within a superframe, and the pilot at symbol
16,320 of a superframe and the first pilot after the next training, at
symbol 64, are 128 symbols apart. That interval, and an interval of two
blocks around a pilot that is not used, still sit in the hold when their
closing pilot enters, so no symbol of a corrected interval is delivered
uncorrected. Open symbols of a longer interval leave with the quarter
count they have.

Training references while locked
--------------------------------

While locked, the reference lane of a training beat is an unused
reference on both polarizations, whatever its symbol: nothing is
corrected, nothing is counted, ``cp_uncorrectable`` does not pulse, the
anchors, the open bits, ``off``, the slip scores, the last errors and the
lock stay as they are, and an error of 2 does not end the lock. The
symbols from the last pilot of a superframe to the first pilot after the
next training stay open, and that pilot closes the whole 128-symbol
interval with the midpoint rule of the previous section, as it closes any
pilot interval. The lock that counts is the one that stands when the
training beat enters the hold, so the training beat on which the unit
locks is still used, and the later beats of that training are not.

A training is judged by the zm_sync training check at the cpr output,
long after its references have entered the hold, and a training that
fails that check (one of random corners, for example) gives random
reference errors. A training reference therefore decides nothing while
locked. A training of random corners on a locked link turns no symbol,
on either side of it or in it, and changes nothing in ``CPR_STATUS`` or
in the lock. A real slip between the last pilot of a superframe and the
first pilot after the training is corrected at that pilot on every symbol
after the last near open symbol, so a slip that falls inside the training
is placed by the midpoint of the 128-symbol interval rather than at the
next training reference. Two slips that cancel inside one interval leave
the closing pilot with no error, so the symbols between them are not
corrected. That holds for the 64-symbol intervals within a superframe as
well, but the interval across a training is twice as long.

Before the lock the training references are used as any other reference
(see Lock).

Lock
----

``sy_quad_valid`` while unlocked (and in a reference state) records the
quadrants. They are applied on the next valid beat that enters the hold:
``sy_quad_x`` is added to ``t`` of every X symbol in the hold, to the
entering X beat and to ``off``, likewise for Y, and the unit becomes
resolved. ``sy_quad = k`` therefore turns the output by ``(-j)^k``. The
beat already in the output register and a beat leaving on the clock that
records the strobe are not turned, and every later beat is. sync must report ``k`` such that the training at
the cpr output lies ``k`` quarter turns counterclockwise of its reference.
While locked, ``sy_quad_valid`` is ignored.

While resolved and unlocked, each reference beat entering the hold that
is used on both polarizations, other than the one on which the quadrants
are applied, counts as agreeing when both polarizations have ``e = 0``. An agreeing reference increments the
agreement count (saturating at 15) and any other such reference clears it.
A reference beat that is not used on both polarizations leaves the count
unchanged. The unit locks at such a reference when the count reaches
``CPR_CTRL.LOCK_REFS`` and neither slip score, as it stood before that
reference, is above ``CPR_CTRL.LOCK_SCORE``. With ``LOCK_REFS`` zero it
locks at once when the quadrants are applied. No correction is made
while unlocked.

The slip score measures how often the reference error changes, which is
the rate of quarter-turn slips of the search. Two agreements in a row
come by chance within a few pilots when the error changes every few
references, and a lock on such an output ends in a half-turn error soon
after. Each polarization keeps a score (0 to 63) and the error ``e`` of
its last used reference. At every used reference of the polarization in
a reference state, locked or not, the score rises by 8 (saturating at 63)
when a last error is kept and differs from ``e``, and otherwise falls by 1
(stopping at 0). The reference's ``e`` then becomes the last error. The
application of quadrants forgets the last error, so the reference on which
they are applied counts as steady. The scores and the last errors are
cleared when the unit leaves the reference states and by ``seq_clear``.
The score runs while the sequencer waits in CPR before the first
quadrant report, so a steady output locks two references after its
quadrants are applied, while a score near 63 needs about 40 steady
references to fall to the reset limit of 24.

``seq_clear`` in clock T acts on every stage in that clock, whatever beat
is there:

* The window stage stops counting every beat in its history and the beat
  that enters it in clock T, and its running sum restarts from zero. A beat
  taken at the input in clock c enters the window stage in clock
  c + 7 + Lp (Lp as under Latency).
* The unwrap stage sets both carries to zero, so the next beat it unwraps
  starts from ``a = 0`` and ``u = 0``.
* The hold entry sets ``off`` and the anchors to zero and clears the open
  bits, the lock, the resolved state, the agreement count, the slip
  scores and a recorded quadrant.

The hold contents are kept and still leave. The outputs of beats that are
inside the unit at the clear are not defined, and the quadrant is unknown
until the next ``sy_quad_valid`` is applied, which is what the sequencer
waits for after its restart.

Reset
-----

The unit has one clock domain and one reset. While ``rst_n`` is low no
input beat is taken, ``cp_valid``, ``cp_pre_valid``, ``cp_lock`` and
``cp_uncorrectable`` are low and ``cp_status`` is zero. Reset empties the
window and the hold, so beats inside the unit are dropped, and clears the
offsets, anchors, carries, counts, slip scores and the committed
fields. A beat presented in the first clock after reset is taken, and its
window counts the symbols before it as zero. ``cp_xi`` to ``cp_yq``, ``cp_tag`` and the ``cp_pre_*`` payloads have
no reset and are defined only while their valid is high.

Committed fields
----------------

The format and the test-phase count are taken from ``cm_pend_format`` and
``cm_pend_nphase`` on the valid input beat whose tag has ``token`` set.
Every beat carries its own values through the unit, so the token beat and
all later beats use the new values. After reset the format is QPSK and the
count is ``NPHASES``.

Registers
---------

``CPR_CTRL`` (read and write, reset ``0x1800_0208``):

========== ===== ===== ==============================================================
Field      Bits  Reset Meaning
========== ===== ===== ==============================================================
HALF       3:0   8     window half-length N, 1 to 15 (0 is taken as 1)
LOCK_REFS  11:8  2     agreeing reference beats needed to lock
NO_CORR    16    0     disable slip correction (references still evaluated)
LOCK_SCORE 29:24 24    largest slip score at which the unit locks (63 turns the
                       score check off)
========== ===== ===== ==============================================================

``CPR_STATUS`` (read only):

======== ===== ==============================================================
Field    Bits  Meaning
======== ===== ==============================================================
LOCK     0     ``cp_lock``
RESOLVED 1     quadrants applied since the last clear
OFF_X    3:2   quadrant offset of X
OFF_Y    5:4   quadrant offset of Y
SLIPS    15:8  quarter-turn slips found while locked, both polarizations, saturating at 255
UNCORR   23:16 uncorrectable reference errors, saturating at 255
======== ===== ==============================================================

The counts are cleared only by reset.

Latency
-------

For back-to-back beats an input beat leaves ``L`` clocks after it
entered, with::

   L = 16 + Lp + La + HB + H
   Lp = ceil(log2(P) / 2), La = ceil(log2(NPHASES) / 2)
   HB = ceil(16 / P), H = 128 / P

This gives 39 clocks for the main build (P = 8, 32 phases), 55 at P = 4
with 16 phases, 30 at P = 16 with 64 phases and 25 at P = 64 with 32
phases. The window needs ``HB`` later beats and the hold ``H`` later beats, so a beat
leaves only after ``HB + H`` further valid beats have arrived. The
pre-hold outputs leave ``L - H - 1`` clocks after the input under the same
condition with ``HB`` in place of ``HB + H``.

Note that L counts from the clock in which a beat is driven at the input
to the clock before it is seen at the output, as the unit test measures
it. In register stages, the count that the other units give, the output
follows the input by L + 1 clocks.
