Verification
============

Formal proofs
-------------

SymbiYosys proves the commit path and the sequencer at small sizes on the
real RTL. Each proof has a wrapper module in ``dv/formal/`` that
instantiates the unit, drives its inputs freely and holds the properties
as immediate assertions under ``FORMAL``. You run every proof with
``make formal``, which writes one log per proof to ``build/formal/`` and
fails if any task ends in anything but PASS, so a property that is
undecided counts as failed.

============================= ==================== ========================== ============== =========
Proof                         Unit                 Sizes                      Engine         Result
============================= ==================== ========================== ============== =========
``zm_commit_stage`` lat0      ``zm_commit_stage``  WIDTH 1, LAT 0, reset 1    abc pdr        proved
``zm_commit_stage`` lat3      ``zm_commit_stage``  WIDTH 3, LAT 3, reset 5    abc pdr        proved
``zm_ctl_commit`` prove_p4    ``zm_ctl_commit``    P 4, SF_W 4, FLIGHT_W 3    abc pdr        proved
``zm_ctl_commit`` prove_p64   ``zm_ctl_commit``    P 64, SF_W 4, FLIGHT_W 3   abc pdr        proved
``zm_ctl_commit`` cover_p4    ``zm_ctl_commit``    P 4, depth 16              smtbmc yices   all reached
``zm_ctl_seq`` prove          ``zm_ctl_seq``       P 4, TO_W 2                smtbmc yices   proved
``zm_ctl_seq`` prove_vary     ``zm_ctl_seq``       P 4, TO_W 2                smtbmc yices   proved
``zm_ctl_seq`` cover          ``zm_ctl_seq``       as above, depth 104        smtbmc yices   all reached
============================= ==================== ========================== ============== =========

Every proof is unbounded. The sequencer proofs are k-inductions of depth 6,
the others are PDR. The cover tasks are bounded searches that show the
properties are not vacuous: each cover statement must be reached within
the stated depth. The whole target runs one proof file at a time and takes
about 1.5 minutes.

Every wrapper starts in reset and lets ``rst_n`` fall again at any clock,
so the properties also hold across a reset in mid-traffic.

Commit stage
~~~~~~~~~~~~

The wrapper keeps, for each stage s, whether the beat s clocks ago carried
the token and which pending word it carried. It asserts that stage s takes
exactly that word on the clock it reaches the stage and otherwise holds
its last value, starting from ``RESET_VALUE``. This proves the following:

* a stage changes only s clocks after a token beat, with all bits at once;
* the value loaded is the pending word of that beat;
* each stage follows stage 0 exactly s clocks later;
* no stage shows a word that was neither pending on a token beat nor the
  reset value.

Commit engine
~~~~~~~~~~~~~

The wrapper models the chain between the ADC input and the sync output as
a FIFO of three beats that carries the token bit. You can pop a beat at
any clock (``sy_valid``) and push one at any clock (``adc_valid``) within
its depth. Beats that leave sync are numbered by a counter that steps by
one per beat or jumps to any position (a rebase). In a clock with no push
or pop, the token can move to the next beat in the FIFO, as zm_mimo moves
it after a new alignment. Once the token has left sync, a free input
returns it as ``dm_tok``. Commit and cancel requests,
``mi_valid``, ``mi_moved`` and ``cm_locked`` are free, with the commit and
cancel requests never in the same clock. A second copy of the engine sees
the same inputs except a commit request made while it is busy.

================================ ========================================================================
Property                         Assertion
================================ ========================================================================
one token in flight              the chain never holds more than one token, and holds one exactly while
                                 the engine is in flight
injection                        ``cm_tok`` only while armed, with ``adc_valid``, and with no token in the
                                 chain
one outcome per commit           every accepted commit ends in done or cancelled and never both, no
                                 acceptance while busy, and the DONE and CANCELLED flags differ
                                 afterwards
bank lock                        ``cm_busy`` (``cm_bank_lock`` in zm_ctl) is high exactly from the clock
                                 after acceptance to the clock of done or cancel
refusal                          a commit request while busy is refused, and every other output of the
                                 engine equals that of the copy that never saw the request
ordering                         a token with no rebase and no move between its injection and its exit
                                 from sync leaves sync on beat 0 of the target superframe
================================ ========================================================================

The covers reach a deferred commit that is done on its boundary, a commit
done after a rebase with the token in flight, a moved token leaving sync,
a cancel, a refusal in flight and a deferral after a rebase.

Sequencer
~~~~~~~~~

Every status input, ``sq_enable`` and ``sq_restart`` is free in every
clock. The timeouts are free but nonzero. They are fixed after reset in
``prove`` and may change on any clock in ``prove_vary``. Since the
status inputs are free, this includes every pattern that zm_mon can
produce while ``adc_valid`` stays low. The wrapper counts the clocks since
the current state was entered, where a restart into the same state (WAIT
after a WAIT timeout, CMA after a singularity) counts as an entry.

================================ ========================================================================
Property                         Assertion
================================ ========================================================================
progress bound                   a state from WAIT to DD lasts at most 256 x TO clocks, TO being its own
                                 ``SEQ_TO_*`` value, or at most 768 clocks (256 x the largest TO of
                                 the proof) when the timeouts change while it runs
watchdog                         with ``mo_watchdog`` high in a state after WAIT, the sequencer is in WAIT
                                 or IDLE two clocks later
IDLE                             IDLE is left in the clock after ``sq_enable`` is seen high
restart cause                    every entry that is not a normal step records a cause in the same clock,
                                 a normal step never does, and the cause matches the target state (WAIT
                                 for LOS, WATCHDOG, TIMEOUT and HOST, CMA for SINGULAR, FRAME for SLIP,
                                 FRAME and EVM) and names the state that was left
================================ ========================================================================

LOCKED has no timeout, so its progress bound is the no-beat watchdog of
zm_mon plus the two clocks above. To keep the induction short, the wrapper
also asserts that its clock count equals the prescaler and unit counter of
the sequencer, and that the registered timeout and watchdog match its own
copies. These helper assertions are proved with the others.

Limits
~~~~~~

The commit engine is proved at P = 4 and P = 64 with 4-bit superframe
indices, so positions wrap after 16 superframes. The chain holds at
most three beats, and ``mi_tok`` is a free input that is only high while
the token is in the chain, so the OFFBOUND flag is not checked.

The bound checkers of ``rtl/common/sva.f`` and ``rtl/ctl/sva.f`` run in
every simulation and hold concurrent versions of the commit-stage
properties, the injection, refusal, ordering and one-outcome rules, the
bank lock, the progress bound, the watchdog exit and the restart causes.

Mutation testing
----------------

Mutation testing plants one-line faults in a copy of the RTL and checks
that the test of the faulty unit fails. The faults are deliberate test
bugs. They never appear in ``rtl/`` itself and are never selected by a
switch in the product.

The faults are kept in ``dv/mutants/mutants.tsv``, which is committed
before any run. Its first line says that the rows are deliberate test
bugs, and its columns are:

========= ==================================================================
Column    Contents
========= ==================================================================
id        two-digit row number
unit      unit folder under ``rtl/`` (``common`` for the shared modules)
file      RTL file, relative to the repository
line      line number in that file when the row was drawn
class     ``control`` or ``data``
old       the line as drawn, without its indentation
new       the line with the fault
test      pytest node ids that must fail with the fault
========= ==================================================================

Drawing faults
~~~~~~~~~~~~~~

``dv/mutants/draw.py`` reads every ``.v`` file of the units and of
``rtl/common``. It skips comments, declarations, port lists, instance
connections, generate labels and the reset branches of registers, and
keeps a line only if an operator of the list below applies to it. A line
is control if it holds a condition, a comparison or a logical operator, if
it assigns a state, counter, flag, enable or handshake signal, or if it
belongs to zm_ctl. Every other line is data.

The script draws 15 control and 15 data lines with
``shuf --random-source=<(yes zermatt)``, so the same RTL always gives the
same draw. For each line it numbers the operators that apply and takes the
one selected by a hash of the file name and line number.

===================== ==========================================================
Operator              Change
===================== ==========================================================
eq_to_ne, ne_to_eq    ``==`` and ``!=`` exchanged
lt_to_le, le_to_lt    ``<`` and ``<=`` exchanged in an expression
gt_to_ge, ge_to_gt    ``>`` and ``>=`` exchanged
and_to_or, or_to_and  ``&&`` and ``||`` exchanged
bitand_to_or, ...     binary ``&`` and ``|`` exchanged, ``^`` to ``~^``
add_to_sub, ...       binary ``+`` and ``-`` exchanged
arith_to_logic_shift  ``>>>`` to ``>>``
swap_ternary          the two arms of a ``?:`` exchanged
invert_if             an ``if`` condition negated
drop_not              a ``!`` removed
off_by_one            a constant increased by one
drop_term             the last term of a sum removed
stuck_at              ``1'b0`` and ``1'b1`` exchanged
===================== ==========================================================

Bit selects, part-select widths, replication counts and the assignment
operator are never changed. The script refuses to write over an existing
table. With ``--append`` it adds new rows after the existing ones and never
draws a line that is already in the table. You can try it on a scratch
table with ``--out build/mutants/scratch.tsv``.

Running faults
~~~~~~~~~~~~~~

``make mutants`` runs ``dv/mutants/run.py``. It takes the rows of the
units listed in ``dv/mutants/joined.txt``, first runs their tests on the
unchanged RTL and stops if any of them fails, and then runs the rows in
parallel (``JOBS``). For each row it copies ``rtl/`` to
``build/mutants/<id>/rtl``, checks that the old text is still on its line,
puts in the new text (following the line if an edit has moved it within
its file), and runs the row's tests against the copy with
``ZM_RTL_ROOT`` pointing at it. The Verilator models of a row are built in
``build/mutants/<id>/sim`` under build names that end in the row id.

========== ======================================================== ========
Result     Meaning                                                  Kill
========== ======================================================== ========
killed     a test failed, including an assertion or the cycle        yes
           watchdog of the testbench
survived   every test passed                                        no
no build   the copy did not compile, and the row is to be removed    no
timeout    the wall-clock limit (``--timeout``, 1,800 s) ran out     no
line gone  the old text is no longer on its line, and the row is     no
           to be removed
========== ======================================================== ========

The run prints one line per row, then a table, and ends with the line
``mutants: K killed, S survived, B no build``. It fails if a row survives
or times out, unless the surviving row is listed in
``dv/mutants/waived.txt`` with its reason. At most two rows can be waived,
each because it was shown to be equivalent to the design with eqy or mcy.
A survivor that is not equivalent needs a new test.

A zm_ctl row builds the ``main`` model once and runs its three test
modules in about 45 s. A row of the shared modules builds seven small
models and takes about 3 minutes. Both figures were measured with other
builds running on the same machine.

Status
~~~~~~

The table holds 30 rows drawn across every unit. The rows of ``common``
and ``ctl`` run in CI. One run of the other rows whose unit tests pass,
stopped before it finished, gave the results below. Those units join CI
once each of their rows is killed, shown equivalent or waived.

==== ======= ========================================================================
Row  Unit    Result of the first run
==== ======= ========================================================================
01   cdeq    killed (``test_cdeq[8-identity]``)
06   cpr     killed
10   cpr     killed
12   sync    killed
16   cdeq    killed
09   foe     survived: a reset value of the training-enable pipe
13   sync    survived: the clear value of the correlator history
others       not finished
==== ======= ========================================================================
