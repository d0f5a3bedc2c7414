Verification
============

Top-level checks
----------------

A top-level case records the unit boundaries named in its ``PROBE_UNITS``
and, at its end, replays the transaction model of each of those units
against the records. The replay takes several times the CPU time of the
simulation (137 s for all ten units over the 15,118 clocks of
``AcquireQpsk1101``, zm_adapt, zm_cdeq, zm_cpr and zm_mimo the largest), so
each unit is replayed in full once per build and kind of run, and the
other cases replay the units that their feature drives.

====================================== ========================== =======================================
Case                                   Units replayed             Feature at those boundaries
====================================== ========================== =======================================
``SmokeAcquire`` at P = 4, 16 and 64   all ten                    the only top-level run of its build
``AcquireQpsk1101``                    all ten                    the fixed-tap chain at P = 8
``GapsInTrainingPilotCommit``          all ten                    bubbles pass through every unit
``ResetMidTraffic``                    all ten                    every unit restarts from reset
``Acquire16qam1601``                   sync, foe, cpr, demap, mon acquisition and monitoring in 16QAM
other ``Acquire*`` seeds               sync, foe, cpr, demap      frame search, frequency and phase loops
``DeskewIOnLanes``, ``DeskewQOnLanes`` ingress                    the deskew
``SwappedPolarization``                mimo, adapt, sync, foe     swap, row exchange and coarse estimate
``QuarterTurnSlips``                   cpr, demap                 phase slips and their correction
``InterpolatorSlipOnBlockBoundary``    tr, mimo, sync, demap      slip flag, slip tag, the new search and
                                                                  the LLRs after the relock
``FrameLossRecovered``                 foe, cpr, demap            training update while locked and the
                                                                  LLRs after the relock
``PilotEvmRecovered``, ``Los*``,       demap                      the noise estimate and the LLRs after a
``SaturatedInput``                                                restart and relock
``FormatChangeUnderTraffic``           adapt, cpr, demap, mon     every unit that takes the format
``FormatChangeOnTarget``               cpr, demap, mon            the switch of the LLR format
``PhaseCountUnderTraffic``             cpr                        the test-phase count
blind cases with the probe on          adapt                      each mode of the adaptation
monitor cases                          mon                        capture, SNR, EVM and BER
====================================== ========================== =======================================

This is enough because a unit model sees nothing but the records of its
own boundary. A unit that passed its full replay in one case on the same
build meets the same rules in another, and only what that case changes at
the unit's boundary (a skew, a swap, a slip, a format, a gap or a reset)
adds to the check. Every case still checks the LLR port through the
decoder model, its registers and the bound checkers, which run on every
clock of every case. The pull-in, frequency-edge, reconfiguration and
token cases replay no unit and record none.
``SmokeAcquire`` also replays every unit when the chain misses its lock, so
that a failed acquisition names the first unit that departs from its model.

The P = 64 top level is the largest Verilator build. Verilator inlines every
instance, so the C++ grows with the lanes, and the 64 correlator lanes of
zm_sync alone would make a quarter of it. ``dv/zmdv/hier_blocks.vlt`` lists
the blocks that are verilated once as hierarchical blocks and shared by all
their instances. Verilator 5.052 inlines a hierarchical block with
parameters again in its final run, so only ``zm_sync_lane``, which has
none, is listed. The P = 64 top level also writes its C++ in files of ten
times the default size, because each file loads the precompiled header of
the whole model. The other builds are flat and keep the default.

Formal proofs
-------------

SymbiYosys proves the commit path and the sequencer at small sizes on the
real RTL, and the token order on a model of the chain around the real
commit stage. Each proof has a wrapper module in ``dv/formal/`` that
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
``zm_token_chain`` small      chain model          P 4, NTAPS 25, NPHASES 16  smtbmc yices   proved
``zm_token_chain`` main       chain model          P 8, NTAPS 15, NPHASES 32  smtbmc yices   proved
``zm_token_chain`` mid        chain model          P 16, NTAPS 7, NPHASES 64  smtbmc yices   proved
``zm_token_chain`` default    chain model          P 64, NTAPS 15, NPHASES 32 smtbmc yices   proved
============================= ==================== ========================== ============== =========

Every proof is unbounded. The sequencer proofs are k-inductions of depth 6,
the token order proofs k-inductions of depth 4, and the others are PDR. The cover tasks are bounded searches that show the
properties are not vacuous: each cover statement must be reached within
the stated depth. The whole target runs one proof file at a time and takes
about 3 minutes.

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

Token order
~~~~~~~~~~~

The token order proof checks that a commit token stays on its beat from
the ingress input to the demap output, and that every stage of every unit
switches its committed field on exactly that beat. It runs on a model of
the chain, built from the real ``zm_commit_stage`` and the unit latencies,
once for each shipped build. ``cm_tok`` and ``adc_valid`` are free, with
the token only on a valid beat, so the model sees any pattern of gaps and
any number of commits.

Each unit is a delay line of beats, cleared in reset, with the latency of
its specification. mimo and cpr also hold beats back: mimo forms the
output of beat N when beat N + D has arrived and drops the first D beats
after reset, and cpr lets a beat leave only after ``HB + H`` later beats.

========= ================= =========== ==================================
Unit      Latency (clocks)  Held beats  Commit stage (taken at, LAT)
========= ================= =========== ==================================
ingress   7                 0           none
cdeq      8L + 5            0           input, 4L - 1
tr        12                0           input, 12 + TED_LAT
mimo      18                D           FIR stage (clock 6), 1
adapt     (mimo output)     0           mimo output, 0
sync      1                 0           none
foe       7                 0           input, 16
cpr       16 + Lp + La      HB + H      input, 0
demap     4                 0           input, 0
mon       (cpr output)      0           cpr output, 0
========= ================= =========== ==================================

Here L = log2(4P), TED_LAT = 3 + ceil(log2(2 min(P/2, 16)) / 2), D is the
mimo look-ahead and Lp, La, HB and H are the cpr terms, all as in the
unit specifications. The commit stage depths are the LAT parameters with
which the units instantiate ``zm_commit_stage``.

Every beat, and every idle clock, carries the parity of the commits that
entered before or with it. A commit stage takes its pending word from the
beat that carries the token, which stands for the pending bank that zm_ctl
freezes from acceptance until ``dm_tok``. The proof asserts that

* every unit output carries the token on the valid beat on which the
  parity changes, and on no other clock;
* every stage of every commit stage shows, in every clock, the parity of
  the beat at that stage, so each beat from the token on sees the new
  value and every earlier beat the old one.

Helper assertions relate each delay stage and each held beat to its
neighbour, which makes the proof inductive. A wrong commit depth or a
stage taken at the wrong place fails the induction step, and
``make formal`` then fails.

The same property runs in simulation as the checker ``zm_token_chk``,
bound to zm_top in ``rtl/zm_sva.f``. It counts the valid beats in and out
of ingress, cdeq, tr, mimo, sync, foe and cpr, notes which input beat
carried the token, and asserts that the token leaves on the output beat
with the same number and on no other. A token that mimo moved after a
rebase (``moved`` set) may land one beat later. For demap it asserts that
``dm_tok`` follows a token beat at the input by exactly 4 clocks.
``test_top_token`` runs three commits with gaps in ``adc_valid`` through
zm_top at P = 8 under this checker, in Verilator with ``--assert``, and
passes. Each commit is done, so each token left demap.

Limits
~~~~~~

The token order proof is a proof of the model, not of the unit RTL. It
shows that the latencies and commit depths fit together. That each unit
has its stated latency and passes the token along is checked by the unit
checkers and by ``zm_token_chk`` in simulation. Rebases and moved tokens
are not in the model.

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
draws a line that is already in the table. A unit built after the first
draw gets its rows from an appended draw restricted to it, for example
``draw.py --append --units mon --control 2 --data 2``. A row is never
replaced by another, and rows are never written by hand. You can try it on a scratch
table with ``--out build/mutants/scratch.tsv``.

Running faults
~~~~~~~~~~~~~~

``make mutants`` runs ``dv/mutants/run.py``. It takes the rows of the
units listed in ``dv/mutants/joined.txt``, first runs their tests on the
unchanged RTL and stops if any of them fails, and then runs the rows in
parallel (``JOBS``). For each row it copies ``rtl/`` to
``build/mutants/<id>/rtl``, checks that the old text is still on its line,
puts in the new text, and runs the row's tests against the copy with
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
moved to N the old text is on line N instead, and the table must    no
           be brought up to date
line gone  the old text is no longer in its file, and the row is     no
           to be removed
========== ======================================================== ========

The run prints one line per row, then a table, and ends with the line
``mutants: K killed, S survived, B no build``. It fails if a row survives,
times out, has moved or whose line is gone.

A survivor needs a new test that kills it or a proof that it is
equivalent to the design. A row proved equivalent with eqy names the
proof's command in its test column
(``python3 dv/mutants/run.py --equiv --ids 08``) and is settled by that
proof. ``make mutants`` lists it without running it, because each proof
takes 10 to 25 minutes. A survivor that neither a test nor a proof settles
can be waived in ``dv/mutants/waived.txt`` with its reason, and at most
two rows can be waived. A waived row is not run.

A zm_ctl row builds the ``main`` model once and runs its three test
modules in about 45 s. A row of the shared modules builds seven small
models and takes about 3 minutes. Both figures were measured with other
builds running on the same machine.

Status
~~~~~~

The first draw placed 30 rows across the units that existed then (rows 01
to 30). zm_mon and zm_adapt were built later, and each got four rows from
an appended draw restricted to it (rows 31 to 34 and 35 to 38). The units
listed in ``dv/mutants/joined.txt`` run in CI. A unit joins once its own
tests pass and each of its rows is killed, proved or waived.

The table below gives the last result of each row and the test that
killed it. The time is the wall-clock time of the row in its last run,
build included, with other builds running on the same machine.

==== ======= =========================== ===================================================== ======
Row  Unit    Result                      Killed or proved by                                   Time
==== ======= =========================== ===================================================== ======
01   cdeq    killed                      ``test_cdeq[8-identity]``
03   ingress killed                      ``test_ingress_residuals``                            143 s
06   cpr     killed                      ``test_cpr_main[slips_without_correction]``           381 s
08   tr      equivalent (eqy)            ``run.py --equiv --ids 08``
09   foe     equivalent (eqy)            ``run.py --equiv --ids 09``
10   cpr     killed                      ``test_cpr_main[slips_without_correction]``           382 s
11   ingress equivalent (eqy)            ``run.py --equiv --ids 11``
12   sync    killed                      ``test_sync_unit`` (``a_shift_after_corr``)           121 s
13   sync    survived, waived
16   cdeq    killed                      ``test_cdeq``
17   ingress killed                      ``test_ingress_residuals``                            141 s
18   tr      killed                      ``test_tr_model_with_aid[8--200]``                    85 s
19   cdeq    killed                      ``test_cdeq[8-overlap_save]``
20   tr      killed                      ``test_tr_pull_in[8-200]``
21   mimo    killed                      ``test_mimo_unit[main]``
22   mimo    killed                      ``test_mimo_unit[main]``
23   cdeq    killed                      ``test_cdeq[8-identity]``
24   mimo    killed                      ``test_mimo_unit[main]``
25   foe     equivalent (eqy)            ``run.py --equiv --ids 25``
26   cpr     killed                      ``test_cpr_main[slips_without_correction]``           314 s
27   foe     killed                      ``test_foe_atan``                                     35 s
28   cpr     survived, waived
29   demap   killed                      ``test_unit_against_model[demap-main]``               74 s
30   foe     killed                      ``test_foe_unit[first_training_symbol_unpaired]``     73 s
31   mon     killed                      ``test_mon_unit[main]`` (``a_pending_armed``)         90 s
32   mon     killed                      ``test_mon_unit[main]``                               100 s
33   mon     killed                      ``test_mon_unit[main]``                               102 s
34   mon     killed                      ``test_mon_unit[main]``                               101 s
35   adapt   killed                      ``test_adapt_unit.py``                                564 s
36   adapt   killed                      ``test_adapt_unit.py``                                565 s
37   adapt   killed                      ``test_adapt_unit.py``                                310 s
==== ======= =========================== ===================================================== ======

The rows of ``common`` and ``ctl`` (02, 04, 05, 07, 14, 15) run in CI
too. Row 38 left the table when the special unitary tracker step
replaced its line in ``zm_adapt_blind.v``, and rows 06, 10, 26 and 37
follow their lines, which moved when the cpr slip rule and the adapt
detector changed. The adapt rows name the whole adapt unit test file, whose three cases
take most of their time.

Row 18 also names the check of zm_tr against its model with the aid,
because the recentering term is held off while the integrator is past a
rail, and the pull-in and forced-slip cases it named no longer kill it.
Row 29 names the unit check of zm_demap against its model in place of
``test_top_acquire``, because the unit check kills it in about a minute
without a top-level build. Row 30 is killed by a foe case written for
it: trainings that are silent after their first symbol, where both
training sums are zero, so a first symbol paired with anything but zero
moves the frequency word, and the unit is compared with its model every
clock. The foe cases run one by one, so a row names only the case that
kills it.
Rows 06, 10 and 26 name only the cpr case that kills them
(``slips_without_correction``), which saves the three cases before it on
every run. Most of a cpr row's time is the build of its P = 8 model.

Six rows survive because they cannot change what the unit does at its
ports. Four of them are proved equivalent with eqy, and two are waived.

* Row 08 shifts the tr lock threshold right with ``>>`` in place of
  ``>>>``. The threshold is built with a zero sign bit, so both shifts give
  the same value. eqy proves the two versions of ``zm_tr_loop``
  equivalent (``dv/mutants/equiv/08.eqy``).
* Row 11 weakens the Gram-Schmidt busy flag of ``zm_ingress_pol``. Only
  the bound checker reads that flag, and a weaker flag cannot make its
  assertion fail. eqy flattens zm_ingress at P = 4, where the flag is
  dead logic in both versions, and proves them equivalent in 3,627
  partitions in about 10 minutes with four jobs
  (``dv/mutants/equiv/11.eqy``).
* Rows 09 and 25 set the enable and close pipes of the foe training
  estimator to ones on a clear instead of zeros. Both pipes are cleared
  together and shift in step, and an estimate is evaluated only where both
  are set, so the ones of one pipe always meet the zeros of the other.
  eqy proves each of them equivalent to the design with the two pipes left
  unmatched and proved together by induction (``dv/mutants/equiv/09.eqy``
  in 976 s, ``25.eqy`` in 870 s with one job, with the training coherence
  test in the design).
* Row 13 (waived) clears the last correlator symbol of zm_sync to ones
  instead of zeros. That symbol only enters the differential of lane 0 of
  the first beat after a clear. Its magnitude enters both running sums
  whose difference is a window energy, so it cancels, and the correlator
  discards the first ``HIST_BEATS + 1`` beats after a clear, so the
  differential and its code are never in a window that is evaluated. The
  equivalence rests on this reasoning only. An SBY miter of zm_sync at
  P = 4 timed out while it converted the design, and no eqy proof was
  tried, because the running sums of the two versions differ by a
  constant offset and so cannot be matched register for register.
* Row 28 (waived) opens every slot of the cpr hold on a restart without a
  beat instead of closing it. Only the beats in the hold at the restart
  are affected, and the cpr specification leaves the outputs of the beats
  inside the unit at a clear undefined, so no check of the specified
  behaviour can fail. The outputs do differ, so no equivalence proof
  applies.

Every unit is listed in ``dv/mutants/joined.txt`` and runs in CI. foe,
sync and cpr joined last, once rows 13 and 28 were waived.

You rerun the eqy proofs of rows 08, 09, 11 and 25 with
``python3 dv/mutants/run.py --equiv``, which runs eqy with ``--jobs``
make jobs, or one of them with ``--equiv --ids``.

run.py never runs a row whose old text has left its line. It reports the
row as ``moved to N``, as ``moved, K candidates`` when the text is on
several lines, or as ``line gone``, and fails, so that the table is
brought up to date first. Rows 02 and 07 (ctl), 03, 11 and 17
(ingress), 08 and 20 (tr), 12 and 13 (sync), 30 (foe) and 35 and 37
(adapt) have moved with edits of their files since the table was drawn,
and the table names their new lines. The lines of rows 18 (tr), 29 (demap) and 21, 22 and 24 (mimo)
were rewritten, and each row now applies the same fault to the rewritten
line: the recentering term dropped from the word sum, the sign bit of the
scale set, a logical shift for the arithmetic one before the lane and
matrix saturation, and ones for zeros on a masked-off tap. The text of row 07 occurs on many lines of
``zm_ctl_regs.v``, so its line was found by its register (SH_FORMAT).

Synthesis and timing
--------------------

``make synth`` synthesizes and times every unit of the main build
(P = 8) and of the default build (P = 64) on ASAP7. ``SYNTH_BUILDS``
selects the builds and ``SYNTH_UNITS`` the units (all of them when it is
empty), for example ``make synth SYNTH_BUILDS=main SYNTH_UNITS=zm_demap``.
For each unit, ``syn/synth.sh`` runs Yosys with
``read_slang`` on the unit as its own top with the build's parameters,
maps the registers with ``dfflibmap`` and the logic with ``abc`` to the
RVT slow-corner (WC: SS, 0.63 V, 100 C) NLDM libraries of the OpenROAD
flow platform, with a delay target of 2,500 ps. The RAM wrapper places the platform's
``fakeram7`` macros for arrays over 4,096 bits. Synthesis reads them as
black boxes from their liberty files in place of their simulation models,
and any other memory over 4,096 bits stops the run. OpenSTA then times the unit against a
2,500 ps clock.

The timing is taken before placement: the clock is ideal, there is no
wire load, the asynchronous reset is not timed (recovery checks off), and
unit inputs and outputs have zero delay, so a path that crosses a unit
boundary is only timed inside each unit. Each unit gets
``build/syn/<build>/<unit>/`` with the area report, the netlist, every
endpoint's slack and up to 200 failing paths, and
``build/syn/report.txt`` sums them up per unit: cells, area, register
area, worst slack, failing endpoints and each failing path with its start
and end register.

``read_slang`` flattens a unit into one module, and a flat zm_cpr or
zm_cdeq at P = 8 does not fit in 7 GB during techmap. The units named in
``SYNTH_HIER`` (zm_cpr and zm_cdeq by default) are therefore read with
their hierarchy. The reader gives every instance a module of its own.
Identical copies of a module (the mimo lanes, the lanes of one cpr test
phase, the cpr window phases, the cdeq butterflies with one twiddle, the X
and Y transforms of cdeq) are merged first, deepest first, so the later
steps see each distinct module once. The shared leaves (``zm_sincos``,
``zm_cmul`` and ``zm_delay``) are then folded into the modules that use
them, so that a table phase still reduces its multiplier to a constant
one, and the copies are merged once more. The cdeq butterflies take their
twiddle as a parameter for the same reason. The modules are mapped to
cells one at a time to bound the memory. The area report counts every
module once per instance, and OpenSTA times the hierarchical netlist as a
whole, so paths between submodules are timed. A flat unit's count likewise
includes every instance of its submodules.

An array of more than 4,096 bits that is written only at constant
addresses (a pipeline stage written in a loop over its lanes) is a
register bank and stays in flops. Any other writable array of that size
stops the run unless it is a delay line or the adapt regressor history.

OpenSTA on the whole netlist of zm_cpr at P = 8 (2.3 million cells)
passed 6 GB before its first report, so a unit of that size is not timed
whole. A unit named in both ``SYNTH_HIER`` and ``SYNTH_SPLIT`` is timed
in parts instead. Every module with more than one instance and more than
20,000 cells with its submodules is a part of its own. Smaller repeated
modules (a butterfly, an interpolator lane) are timed inside their parent.
Then, while a part with its submodules still holds more than
``SYNTH_PART_CELLS`` cells (one million by default), its largest submodule
becomes a part as well. A part left with no cells of its own (an FFT
whose stages are all parts) is not timed. The first part timed is the unit
with every other
part reduced to its ports, and each other part is then timed once with the
same rule applied below it. At the pins of a reduced module, paths start
and end with zero delay, as at the unit's ports. A path through those pins
is thus timed in pieces, each against the whole period, and the sum of the
pieces is not checked. A module with one instance stays inside its parent
unless the size rule takes it, so the slip correction loop between zm_cpr
and its hold is timed whole while the cpr part stays under the limit.
``syn/synth.sh`` prints the parts of each unit before it times them.
``build/syn/report.txt`` lists each part with its instance count, its own
cells and area and its worst slack, and counts the endpoints of a part
once.

The main build is synthesized unit by unit, not under zm_top, because a
whole-design run had not left coarse synthesis after 48 minutes on the
shared machine.

Layout
------

``make pnr`` lays out units on ASAP7 with the stock OpenROAD flow, one
unit at a time, at the small build's parameters (P = 4, 25 taps, 16 test
phases). A whole unit is laid out where it stays near 40,000 cells or
fewer. Past that size, its largest repeated module that stays under that
size is laid out alone, with the parameters that the unit gives it at
P = 4. These are set in
``syn/pnr/config.mk`` (``ZM_MODULE_PARAMS_<module>``), so ``PNR_UNITS``
takes a module name as well as a unit name. ``PNR_UNITS`` picks the
units (zm_ctl and zm_mon by default), and ``NUM_CORES`` the flow's
threads, for example ``make pnr PNR_UNITS=zm_ctl NUM_CORES=3``. Each unit
runs in ``build/pnr/<unit>``.

Every unit uses ``syn/pnr/config.mk`` and ``syn/pnr/constraint.sdc``. The
flow reads the RTL with ``read_slang``, maps adders without ABC's adder
chains (``SYNTH_ARGS = -noabc``), and times two corners, WC (SS, 0.63 V,
100 C) for setup and BC (FF) for hold. zm_mon places the platform's
``fakeram7`` macros of its capture banks with a halo of 2 um. The sine
table of ``zm_sincos`` in zm_foe_lane is inferred as two ROMs of 512 x 11
bits, which Yosys maps to gates, so the flow's memory limit
(``SYNTH_MEMORY_MAX_BITS``) is raised to exactly 5,632 bits for that module.

The constraints are those of a unit inside zm_top.

============== ============= =====================================================
Port           Delay         Reason
============== ============= =====================================================
``clk``        2,500 ps      the 400 MHz clock, with 50 ps of setup and 20 ps of
                             hold uncertainty (cycle jitter does not apply to a
                             check between flops on the same edge)
inputs         max 500 ps,   driven from a register of another unit through a
               min 100 ps    ``BUFx2`` driver; the minimum stands for the
                             driving unit's own clock insertion delay (about
                             95 ps at BC for a unit of zm_ctl's size)
outputs        max 500 ps,   captured by a register of another unit, with a
               min 0 ps      2 fF load
``rst_n``      as an input   the output of the reset synchronizer of zm_top
============== ============= =====================================================

``rst_n`` of a unit is driven by the reset synchronizer of zm_top, so its
release is synchronous to ``clk``. It is timed like any other input, and
the recovery and removal checks of the registers stay on. Its assertion is
asynchronous and is not timed. There is no other timing exception.

After the final report, ``syn/pnr/signoff.tcl`` writes
``6_signoff.rpt`` with the signal nets that have no wire, the cells and
area without fill and tap cells, and the worst setup and hold slack of
each corner. ``syn/pnr/check.py`` then fails the unit if a net is
unrouted, if the router's last count of DRC violations is not zero, if
any slack is negative, or if the report or a line of it is missing or
cannot be parsed.

The parts in the table pass. Each routes all of its nets with no router
DRC violation.

==================== ======== ========== ========== ========= ========== =========
Part                 Cells    Area       WC setup   WC hold   BC setup   BC hold
==================== ======== ========== ========== ========= ========== =========
zm_ctl               12,017   1,396.2    165.2      11.4      967.3      15.2
zm_adapt_grad_coef   18,583   2,385.7    447.9      40.2      1,283.4    7.8
zm_cpr_window_phase  6,642    1,005.1    1,055.3    28.6      1,525.0    31.1
zm_cpr_dist_lane     3,137    404.9      869.9      11.7      1,461.8    17.7
zm_mimo_dot          2,718    354.0      620.3      173.2     1,345.2    75.8
zm_tr_farrow_lane    6,435    815.1      739.0      18.5      1,397.1    8.1
zm_ingress_lane      4,239    521.2      1,097.8    4.9       1,563.8    2.4
zm_foe_lane          11,120   1,350.7    674.6      38.9      1,385.9    12.2
zm_sync_lane         17,520   2,252.3    1,401.7    34.4      1,712.6    15.8
==================== ======== ========== ========== ========= ========== =========

Areas are in square micrometres and slacks in picoseconds, each from
``make pnr PNR_UNITS=<part>``, with ``NUM_CORES=2`` for zm_adapt_grad_coef
and 4 for the others. The zm_ctl layout holds at every P, because P enters
zm_ctl only as a constant of the build register.

A module laid out alone is timed with the port constraints of a unit, so
a path through its ports is checked only up to the port. In zm_adapt, the
block controls of zm_adapt_grad_coef (``gc_take``, ``gc_first``,
``gc_shift``) fan out from zm_adapt_grad to all 100 copies, and this net
was the worst path of zm_adapt at P = 4 in synthesis (+630 ps). In zm_mimo,
the Booth digits of zm_mimo_dot come through zm_mimo_recode with no
register between, and each window sample drives every lane. Neither
fan-out is part of a layout.

zm_tr_farrow_lane leaves out the timing detector and the loop of zm_tr,
zm_foe_lane the polarization-alignment product of zm_foe (its worst path
in synthesis), and zm_sync_lane the peak pick and the full-precision sum
of zm_sync. zm_ingress is represented by zm_ingress_lane only, the deskew
and DC removal of one ADC component. Its polarization stage
zm_ingress_pol is 117,905 cells at P = 4 in the flow's own synthesis, and
the Gram-Schmidt and AGC datapath of each sample, which holds most of the
unit, is a generate block of zm_ingress_pol and not a module of its own.

zm_demap was laid out whole and did not finish. After clock tree synthesis
it had 49,952 cells and 6,165.7 um2, with +738.7 ps of setup slack and
+0.07 ps of hold slack at WC on estimated parasitics
(``4_cts_final.rpt``). Hold repair had added 3,151 buffers on 900
endpoints, the worst of them the symbol input registers ``dm_sym_s1`` at
-290 ps. Detailed routing needs more memory than the 10 GB that a layout
may take on the shared machine. It reached 11.1 GB at 30 % of the first
iteration on four threads and 9.9 GB at 20 % on two, and both runs were
stopped there. A first run was ended by the kernel's out-of-memory killer
at 3.7 GB while other jobs held the rest of the machine. The router's
memory grows with the work done and hardly with the thread count (4.6 and
4.5 GB at 10 %). zm_adapt_grad_coef peaked at 5.9 GB.

zm_mon stops in clock tree synthesis, where hold repair reaches the flow's
buffer limit (6,130 buffers) with 1,355 endpoints below zero at first and
-117 ps left. Its register tree is balanced against the clock pins of the
two capture macros, so its registers see a larger insertion delay than the
100 ps that the minimum input delay assumes, and the paths from the symbol
inputs to their first registers (``u_ber.br_sym_s1``, ``u_dead.dd_x_s1``)
need the difference in hold buffers. A constraint that takes the input
launch from the clock arrival at a register of the unit (``set_input_delay
-reference_pin``) would model the balanced top-level tree, but it has not
been tried.

zm_cdeq is represented by the first stage of its forward FFT
(``zm_cdeq_fft_stage``, N = 16, STAGE = 0), whose eight butterflies carry
six twiddles that are not trivial, the most of any stage. Its layout
(25,789 cells in synthesis) was stopped at global routing and has not been
rerun. After clock tree synthesis it had +516.9 ps of WC setup slack and
+0.01 ps of BC hold slack (``4_cts_final.rpt``), and hold repair had added
4,512 buffers on 522 endpoints. The worst of them, at -180.4 ps, were the
first butterfly registers (``cd_sum_*_s1``, ``cd_diff_*_s1``), which take
the stage inputs through an adder and a clip. The 16 coefficient bins
(``zm_cdeq_coef_bin``, 11,602 cells each in the flow's synthesis) have not
been laid out.

Gate-level reset check
----------------------

``make gates`` synthesizes every unit at the small build's parameters
with ``syn/synth.sh small`` and simulates each netlist from unknown values
in Icarus with the ASAP7 cell models of the flow platform and the
simulation models of the RAM macros. ``dv/gates/xcheck.py`` writes a
testbench per unit that holds every input at zero, asserts ``rst_n`` for
8 clocks from time zero and then releases it. For the next 32 clocks every
control output must be known. A control output is a one-bit output or one
whose name contains valid, sof, tok, tag, regs, state, status, cause,
irq, pready, pslverr, lock, los, slip, req, err, flag, busy, done or
clear. Where the unit has an APB port, the testbench then reads register 0
and checks that ``pready`` rises, ``pslverr`` is low and ``prdata`` is
known. ``GATES_UNITS`` picks the units. A missing netlist, a build error or
any unknown value fails the check.

In zm_mimo the four filter lanes, and in zm_adapt the modules without
reset (``zm_adapt_grad_coef``, ``_hist``, ``_back``, ``_matmul``,
``_norm``, ``_rot`` and ``_trk``), are replaced by modules that drive X on
every output. Unknown inputs can only make more outputs unknown, so a pass
holds for the real modules. Icarus takes about 11 kB per cell (1.21 GB for
zm_foe, 2.09 GB for zm_tr), so the whole zm_mimo netlist, with four lanes
of 253,331 cells, would need about 13 GB and zm_adapt about 33 GB.

The table lists the runs on the present RTL. Peak memory is that of
Icarus.

============ ========== ================ ======== ==================================
Unit         Cells      Control outputs  Peak     Result
============ ========== ================ ======== ==================================
zm_ctl       7,844      18               0.5 GB   every output known, APB read
zm_ingress   205,903    2                2.3 GB   every output known
zm_cdeq      342,342    3                3.6 GB   every output known
zm_tr        183,488    6                2.1 GB   every output known
zm_mimo      1,184,229  3                1.9 GB   every output known, with the
                                                  lanes driving X
zm_adapt     2,926,223  11               4.5 GB   every output known, with the
                                                  modules above driving X
zm_foe       105,804    5                1.2 GB   every output known
zm_demap     39,586     4                0.5 GB   every output known
zm_mon       22,731     7                0.5 GB   every output known, with two
                                                  ``fakeram7_256x256`` models
zm_sync      164,062    12               --       every output known
============ ========== ================ ======== ==================================

zm_ctl, zm_demap and zm_mon ran in one call, which peaked at 0.5 GB.
zm_cpr (638,440 cells) was not run on the present RTL, because it would
need about 7 GB in Icarus. The peak of the zm_sync run was not
measured.

The netlists are those of ``syn/synth.sh``, not of the flow, and the
check covers reset only.

Gate-level smoke test
---------------------

``make gates`` then runs the small build's top-level smoke test
(``SmokeAcquire``: QPSK at 20 dB, 300 ps/nm, fixed taps, lock from reset,
every unit boundary and the LLRs against the models, zero bit errors) with
one unit's netlist in place of its RTL, once for each unit in
``GATES_TOP_UNITS``. The simulator is Verilator, the simulator of the RTL
benches. ``dv/gates/top.py`` prepares each netlist as follows:

1. Yosys replaces every cell by the function of its liberty file
   (typical corner) and keeps the netlist's own modules. It then
   propagates the constants of the tie cells, which removes the unused
   set or reset pin of each flop, merges identical gates and drops the
   unused inverted flop that the liberty function gives each flop cell.
   These steps keep the function of every output.
2. The netlist's modules are renamed with the prefix ``zm_gl_``, and a
   wrapper with the unit's name and the RTL's parameters (with a check
   that they are the small build's) instantiates the netlist's top.
3. Verilator builds the netlist on its own into a library
   (``--lib-create``), and the top-level build links it in place of the
   unit's RTL and bound checkers. A netlist module with more than one
   instance gets a library of its own, built once and linked by the
   modules above it. The simulation models of the RAM macros are built
   into the library of the module that uses them.

The liberty functions are used instead of the flow's Verilog models,
because those build their flops from UDPs, which Verilator updates in the
active region, so that one flop can pass a new value to the next in the
same edge. The cells are expanded before Verilator reads the netlist,
because Verilator takes far more memory for a cell instance than for the
gates inside it. For the zm_tr netlist alone it took 2.7 GB with the cells
expanded, against more than 4.5 GB (stopped unfinished) with cell
instances. The separate libraries keep Verilator from holding a netlist
and the RTL of the top level at once. Verilator's own hierarchical mode is
not used, because its first run holds the whole netlist while the blocks
are built. The netlists carry no delays.

The table lists the runs on the present RTL. Peak memory is the summed
resident size of the run's processes, sampled every second. The C++ is
compiled at ``-O1`` with two jobs. You can set more with ``GATES_JOBS``,
but note that each job can take more than a gigabyte.

============ ========== ======= ========= ============= ========== ====== ======== ======
Unit         Cells      Netlist Libraries Library build Top build  Run    Peak     Result
============ ========== ======= ========= ============= ========== ====== ======== ======
zm_ctl       7,844      1.0 MB  1         17 s          122 s      159 s  0.9 GB   pass
zm_demap     39,586     4.5 MB  1         78 s          106 s      177 s  0.9 GB   pass
zm_mon       22,731     2.6 MB  1         46 s          125 s      173 s  0.9 GB   pass
zm_foe       105,804    13 MB   1         199 s         127 s      186 s  1.7 GB   pass
zm_tr        183,488    22 MB   1         334 s         119 s      163 s  2.7 GB   pass
zm_ingress   205,903    24 MB   1         439 s         126 s      183 s  3.2 GB   pass
zm_cdeq      342,342    30 MB   3         472 s         108 s      190 s  3.2 GB   pass
zm_cpr       638,440    13 MB   22        254 s         99 s       172 s  1.3 GB   pass
zm_mimo      1,184,229  8.5 MB  9         152 s         73 s       212 s  1.0 GB   pass
zm_sync      164,062    22 MB   1         --            134 s      234 s  --       pass
============ ========== ======= ========= ============= ========== ====== ======== ======

Library build is the Verilator and C++ time of all of a unit's
libraries, and top build that of the top level that links them. The run
time is mostly the testbench, which replays every unit boundary through
its model. zm_tr and zm_ingress peak in Verilator on the netlist, and
zm_cdeq, zm_cpr and zm_mimo in Yosys while it expands the cells, because
their largest modules are built as libraries of their own (the zm_cdeq
figure is from an earlier call whose expanded netlist the run reused).
Every passing run locked from reset, matched every unit boundary and the
LLRs against the models and made no bit error. A zm_demap netlist with
the flop of one ``llr_data`` bit swapped for an inverting one fails at
the demap boundary (expected 31, seen -1), so the test does see the
netlist.

zm_adapt (2,926,223 cells, a 134 MB netlist) is not run in the
top-level test. Only ``zm_adapt_grad_coef`` (100 instances) and a few
small modules repeat, so about 1.1 million cells would be verilated in one
library. Yosys alone passed 5 GB, and was stopped, while it expanded the
cells of the 483,568-cell regressor history (``zm_adapt_hist``) on its
own. For zm_sync the library build time and the peak memory were not
recorded. The whole top level as one netlist has not been run.

Coverage
--------

Every simulation of ``make test`` and ``make test-p64`` records Verilator
line and branch coverage of the RTL and the hit counts of the ``cover
property`` statements of the bound checkers when you set ``ZM_COVERAGE=1``.
CI sets it, so the coverage builds are the test builds and no test runs
twice. ``make coverage`` then merges every ``coverage.dat`` under
``build/sim`` with ``verilator_coverage``, counts the lines and branches of
the ``.v`` files under ``rtl/`` per unit, and lists each line, branch and
cover property that no run reached in ``build/coverage/missed.txt``. A
point counts as hit when any build at any P reached it. The P=16
builds of zm_cpr and zm_top carry no counters in zm_cpr, to keep the C++
of its phase search small. The same lines are counted in the P=4 and P=8
builds.

The target is 90 % of the lines and of the branches, and every cover
property hit. ``make coverage`` fails below it, and also when no coverage
data is found or a line of the merged data cannot be parsed. The option
``--known-below`` reports a shortfall without failing, for a run whose
shortfall is a listed known issue. The last CI run reached 99.2 % of the
lines and 98.8 % of the branches, with every unit at 94 % or more and all
eight cover properties hit, so CI runs the report without it. Verilator
counts the lines and branches of procedural code and the arms of conditional
expressions, so a continuous assignment without a condition
is not a point of its own.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one path (with an
optional line span) and its reason per row. A row without a reason stops
the report.

=========================== =====================================================
Excluded                    Reason
=========================== =====================================================
``rtl/common/macros``       simulation models of the platform's RAM macros,
                            replaced by the macros themselves in a layout
=========================== =====================================================

Continuous integration
----------------------

``.ci/run`` runs every CI step on a clean clone and sizes its parallelism
from ``nproc``. The test step gets one pytest worker per core. The other
steps keep few cores busy for most of their run, so they start in the
background beside it and fill the cores that it leaves idle while builds
compile and its last cases run. Coverage runs last, because it reads the
results of both test runs.

============ ======================================= ==========================================
Step         Command                                 Parallelism
============ ======================================= ==========================================
test         ``ZM_COVERAGE=1 make test``             ``nproc`` workers, two compile jobs a
                                                     build from 4 cores up (``ZM_BUILD_JOBS``),
                                                     four for the top levels
test-p64     ``ZM_COVERAGE=1 make test-p64``         2 workers from 8 cores up, else 1
lint         ``make -j <nproc> lint``                one rule per tool and build, the default
                                                     build last, once 10 GB are available
test-p64-top ``make test-p64-top``                   one case, its build on four compile jobs,
                                                     started when lint ends and 10 GB are
                                                     available (both verilations peak near 8 GB)
elab         ``make -j 2 elab``                      one rule per build
formal       ``make formal``                         one proof at a time
mutants      ``make mutants JOBS=<nproc/2>``         half the cores, at least one job
coverage     ``make coverage``                       after every other step
============ ======================================= ==========================================

The test step hands out the first case of each long build first, longest
build first, then the cases that need no build, then the longest cases
(``dv/tests/conftest.py``), so no long case is left to run alone at the
end. Tests that ask for the same top level, parameters and arguments share
one Verilator build, and ccache (in ``build/ccache``, held to 2 GB)
compiles the Verilator run-time library once per set of flags. A finished
build keeps its simulator and drops its C++ sources, objects and
precompiled headers, which are about ten times the simulator's size.

Memory and disk set the limits of the parallel steps as much as the cores
do. With the default build's lint beside the first builds of the test
step, an 8-core machine with 24 GB once ran out of memory, so the two
verilations that peak near 8 GB wait until 10 GB are available (for at
most 900 s). ``.ci/run`` prints the free disk space at its start, the
largest memory in use on the machine during the run, and the size of
``build/`` at its end.

Every simulator build and run appends its wall and CPU time to
``build/sim/times.txt``. At the end ``.ci/run`` prints the wall time of
every step and the CPU time of all steps together. The CPU time divided by
the cores of a smaller machine is a lower bound of its wall time there.
