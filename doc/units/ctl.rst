Control (zm_ctl)
================

zm_ctl is the APB4 completer of the block. It holds the register file
with the shadow, pending and active banks, forwards window accesses to
the units, runs the commit engine and the acquisition sequencer, and
drives ``irq``. The registers, the commit rules and the sequencer as seen
from outside are specified in the interface specification. This section
describes how the unit is built and what it drives inside the block.

The unit is split into four sub-modules with their own ports, so that a
formal wrapper can drive the commit engine and the sequencer alone.

================= =================================================================
Module            Contents
================= =================================================================
``zm_ctl``        port list and connections, token lane, slip decode
``zm_ctl_apb``    APB4 transfer state machine and window forwarding
``zm_ctl_regs``   register decode, range checks, banks, configuration, interrupts
``zm_ctl_commit`` beat position tracking, commit state, token injection
``zm_ctl_seq``    sequencer states, timeouts, restart causes
================= =================================================================

Ports
-----

The APB ports and ``irq`` are specified in the interface specification.
The ports to the other units are:

======================================= === ================ ===========================================================
Port                                    Dir Width            Meaning
======================================= === ================ ===========================================================
``cfg_<register>``                      out 32               contents of the static register of that name
``cfg_ctrl``                            out 32               ``CTRL``, bits 1:0 (RESTART reads zero)
``cm_pend_*``                           out field            pending bank, stable from acceptance until done
``cm_tok``                              out 1                token of the ADC beat of the clock before
``cm_tok_lane``                         out 6                ``mi_shift`` of the clock before, zero extended
``cm_bank_lock``                        out 1                high from commit acceptance until done
``adc_valid``                           in  1                ADC beat valid
``mi_valid``, ``mi_tag``                in  1, ZM_TAG_W      mimo output, token and moved bits used
``mi_shift``                            in  log2(P)          alignment shift in use at the mimo output
``sy_valid``, ``sy_tag``                in  1, ZM_TAG_W      sync output, token, slip, sf and beat fields used
``dm_tok``                              in  1                the token beat leaves zm_demap
``seq_state``                           out 4                sequencer state
``seq_clear``                           out 1                one clock, first clock of WAIT after a restart
``seq_reseed``                          out 1                one clock, first clock of CMA after a singularity
``<unit>_win_*``                        --  --               window request and answer for cd, ad and mo
status inputs                           in  --               as listed in the architecture, Internal control signals
======================================= === ================ ===========================================================

``sy_frame_ok``, ``sy_frame_miss`` and ``cp_uncorrectable`` are not used,
because zm_mon reports the loss-of-lock causes in ``mo_status``.
``pprot`` is not used.

APB transfers
-------------

``zm_ctl_apb`` has four states. In IDLE it captures the address, write
data and strobes of any clock with ``psel`` high. It does not wait for a
setup phase, so an access phase that was held through reset is served. In
DECODE the register file answers in the same clock, or a window request
is registered. WINDOW holds the request until the acknowledge, and DONE
drives ``pready`` with the registered ``prdata`` and ``pslverr``. A
register access therefore has one wait state, and a window access at
least three.

The register file decodes the held address in DECODE. The strobed word is
formed from the current value and the write data, and every range check
is made on that word, so a refused write changes nothing. A refused
commit request still reaches the commit engine so that it can flag the
refusal. Every command (commit, cancel, restart, capture command) needs
at least one strobe, because the strobed word of a write without strobes
is the old value. The error answer does not depend on the strobes.

Commit engine
-------------

``zm_ctl_commit`` works on beat positions, where a position is the
superframe index and the beat index joined as one number
(``sf * 16384 / P + beat``). It keeps three registers:

* the number of beats in flight between the ADC input and the sync
  output, incremented by ``adc_valid`` and decremented by ``sy_valid``;
* the position that the next ADC beat will have at the sync output;
* the position expected for the next beat that leaves sync.

On every ``sy_valid`` beat the input position is recomputed as the sync
position plus the beats in flight, so a rebase is taken up on the next
clock. A beat that leaves sync at another position than expected is a
rebase, and neither a token nor a deferral is decided in that clock. The token is injected on
the ADC beat whose position equals beat 0 of the target. While armed, a
target behind the input position is deferred to the superframe after the
one of the input position.

The engine has three states, IDLE, ARMED and INFLIGHT. ``cm_bank_lock``
is high in ARMED and INFLIGHT. ``dm_tok`` in INFLIGHT completes the
commit, and the register file copies the pending bank into the active
bank in the same clock.

Timing: the position registers are updated from ``sy_tag`` through one
adder of 16 + log2(16384/P) bits. The token decision is an equality
compare of registers gated by the rebase compare of ``sy_tag``. The
decision is registered with ``mi_shift`` and leaves as ``cm_tok`` and
``cm_tok_lane`` in the next clock, so the token reaches zm_ingress from a
register.

Sequencer
---------

``zm_ctl_seq`` registers every status input once. A prescaler counts 256
clocks per unit and a 16-bit counter counts units since the state was
entered, so the timeout is a compare of that counter with the register of
the current state. The prescaler restarts at one on every entry, which
makes a state last exactly 256 x TO clocks. The settle flag is set on the
16th clock of a state (``ZM_SEQ_SETTLE``), and normal exits and the frame
loss check wait for it. DD also waits for ``MON_STATUS.EVM_VALID``,
registered with the other status inputs, so LOCKED follows an EVM result
of the present DD stay. A re-seed request is outstanding from the
``seq_reseed`` pulse until ``ad_reseed_done``, a restart at WAIT, or IDLE.

The restart choice is one priority chain in the order of the recovery
table of the interface specification: host restart, LOS, watchdog,
singularity, slip tag in LOCKED, frame loss (``sy_found`` low), loss of
lock in LOCKED, frame miss or uncorrectable slip in DD, timeout. A loss
of lock is classified from the registered ``MON_STATUS`` bits, frame miss
before slip before EVM. The chain only orders causes that meet in one
clock. Which cause comes first after an event is set by zm_mon, which
decides a dead input within four beats and holds slip and EVM results
while the frame is in doubt, so the sequencer itself waits for nothing.

Checkers
--------

The bound checkers in ``rtl/ctl/sva.f`` run in every simulation.

=========================== ====================================================================
Checker                     Properties
=========================== ====================================================================
``zm_ctl_apb_chk``          no ``pready`` in reset, ``pready`` only in an access phase, PSLVERR only with ``pready``, requester holds a waiting access, one window request at a time, window request held until acknowledged and dropped after it, no acknowledge in the clock the request rises, a capture command only in the clock after a write of ``MON_CAP_CMD`` with byte 0 strobed
``zm_ctl_regs_chk``         ``irq`` follows enabled status, an event is never lost to a clear, a refused access writes nothing, a write without strobes requests no commit, cancel or restart
``zm_ctl_commit_chk``       token only with a beat, when armed and on the target position, one token per commit, refusal when busy, deferral moves forward, target changes only on acceptance or deferral, done only in flight, beat count never under- or overflows
``zm_ctl_seq_chk``          legal state, legal steps, ``seq_clear`` only in WAIT, ``seq_reseed`` only in CMA, IDLE when disabled, each timed state left within 256 x TO clocks
``zm_ctl_chk``              token qualified by ``adc_valid`` and the bank lock, pending bank frozen while locked, lock from acceptance to done
=========================== ====================================================================

Verification
------------

``dv/tests/test_ctl.py`` runs the cocotb tests of zm_ctl alone. The
testbench in ``dv/zmdv/ctl_env.py`` stands in for the chain with fixed
clock latencies to the mimo, sync and demap outputs, numbers the beats
that leave sync with its own superframe counter, and answers the windows
after random delays. Expected values come from ``dv/zmdv/ctl_model.py``,
which is written from the interface specification.

============== ============================================================================ ===================
Module         Tests                                                                        Builds
============== ============================================================================ ===================
``ctl_apb``    reset values, access types, byte strobes, unmapped addresses, field ranges,  all four
               windows, reset during a window wait and a commit, access in the first clock
               after reset
``ctl_commit`` token on beat 0 with gaps in ``adc_valid``, long gaps, deferral (past, far    main, mid, default
               past, too close, during training), refusal while armed and in flight,
               a ``COMMIT`` write without strobes idle and armed, cancel, CD bank lock,
               rebase while armed, in flight and in the token clock, unlocked
``ctl_seq``    acquisition path in QPSK and 16QAM with DD held until ``EVM_VALID``,         main, default
               every timeout with ``adc_valid`` low,
               watchdog and LOS in every state, every recovery from LOCKED, loss of lock
               in DD (EVM holds, frame miss and slip restart), causes that meet in one
               clock, host control, reset while locked
============== ============================================================================ ===================

``dv/tests/test_regs_header.py`` checks that ``sw/zm_regs.h`` defines
every constant of ``zm_regs.vh`` and the sequencer states and causes with
the same values, and that register addresses are unique and aligned.

Results
~~~~~~~

Tests passed, with every checker of ``rtl/ctl/sva.f`` compiled in:

======= =========== ============== ===========
Build   ``ctl_apb`` ``ctl_commit`` ``ctl_seq``
======= =========== ============== ===========
main    7 of 7      8 of 8         9 of 9
small   7 of 7      8 of 8 (1)     not run
mid     7 of 7      8 of 8         6 of 6 (1) (2)
default 7 of 7      8 of 8         9 of 9
======= =========== ============== ===========

(1) run once, left out of CI for time.
(2) run before the loss-of-lock cases in DD and the causes that meet in
    one clock were added.

The unit is clean under Verilator ``-Wall`` and slang at all four builds
and elaborates in Yosys without latches. The sequencer progress proof
(``dv/formal/zm_ctl_seq.sby``, prove, prove with varying timeouts and
cover) passes with the frame-miss restart in DD.
