Interface
=========

You control and observe Zermatt-DSP through one APB4 completer and one
level interrupt, next to its data ports. Everything runs on ``clk`` and
is reset by ``rst_n``. Behind the APB port sit the register file, the
memory windows of three units, the commit engine that applies run-time
parameters on a chosen symbol, and the acquisition sequencer.

All register addresses, field positions and reset values are defined
once in ``rtl/include/zm_regs.vh``, and software uses the same names from
``sw/zm_regs.h``. The tables below give them in full.

Ports
-----

============================================ === ================= ====================================================================
Port                                         Dir Width             Timing and meaning
============================================ === ================= ====================================================================
``clk``                                      in  1                 the only clock, 400 MHz
``rst_n``                                    in  1                 active-low reset, asserted asynchronously, released after two clocks
``adc_valid``                                in  1                 beat qualifier, gaps are legal and lose no samples
``adc_xi`` .. ``adc_yq``                     in  2P x 8            T/2 samples, sample 0 (oldest) in the low bits, two's complement
``synth_freq``                               out 17                signed frequency word, 200 / 32768 ppm per step (+/-400 ppm at the rails), acting on ``adc_*`` within 512 / P clocks of ``synth_valid``
``synth_valid``                              out 1                 one-clock update strobe for ``synth_freq``
``llr_valid``                                out 1                 LLR beat valid, high on every valid beat while LOCKED
``llr_sof``                                  out 1                 first beat of a superframe
``llr_format``                               out 1                 format of this beat, 0 QPSK, 1 16QAM
``llr_data``                                 out 2 x P x 4 x 6     LLRs as packed in the architecture, LLR output
``paddr``                                    in  16                byte address, bits 1:0 are ignored
``psel``, ``penable``, ``pwrite``            in  1                 APB4 transfer control
``pwdata``                                   in  32                write data
``pstrb``                                    in  4                 write byte strobes
``pprot``                                    in  3                 ignored
``prdata``                                   out 32                read data, valid with ``pready``
``pready``                                   out 1                 transfer complete, low in reset and in every wait
``pslverr``                                  out 1                 transfer refused, valid with ``pready``
``irq``                                      out 1                 level, OR of the enabled ``IRQ_STATUS`` bits, one clock after them
============================================ === ================= ====================================================================

Reset
~~~~~

There is one clock domain and one reset. While ``rst_n`` is low, and for
the two clocks of the reset synchronizer after it rises, the whole block
is in reset: ``pready``, ``pslverr``, ``llr_valid``, ``llr_sof``,
``synth_valid`` and ``irq`` are low, ``llr_format`` is 0 (QPSK),
``synth_freq`` is zero, no window request is made, and no beat is accepted
at the ADC input. ``llr_data`` is defined only while ``llr_valid`` is high
and ``prdata`` only with ``pready``.
An APB transfer that is in progress when reset is asserted is held with
``pready`` low. Reset returns every register to its reset value, empties
every pipeline and cancels an armed or in-flight commit. After reset each
unit uses the reset values of the active bank.

A transfer whose ``psel`` is high in the first clock after reset is
served normally, with that clock as its setup phase, whether it is in its
setup or its access phase. ``pready`` of a register access therefore
comes two clocks later. The sequencer leaves IDLE in the first clock
after reset when ``CTRL.SEQ_EN`` is set, which it is at reset.

APB transfers
-------------

The completer is APB4 with 32-bit data. A transfer is answered as
follows:

========================================== ====================================================
Access                                     Answer
========================================== ====================================================
register read or write                     ``pready`` in the second access clock (one wait)
window read or write                       ``pready`` in the clock after the unit acknowledges
unmapped address                           PSLVERR, ``prdata`` zero, nothing changes
write to a read-only register              PSLVERR, nothing changes
read of a write-only register              zero, no error
write with a field out of range            PSLVERR, the register keeps its value
window write with any ``pstrb`` bit clear  PSLVERR, the window is not accessed
window access refused by the unit          PSLVERR, ``prdata`` zero
========================================== ====================================================

``pstrb`` selects the byte lanes of a register write, and the range check
applies to the word that results. A register write with ``pstrb`` zero
changes nothing: no register, flag, interrupt or command takes effect,
and a ``COMMIT`` write of that kind neither arms a commit nor sets
REFUSED. Its PSLVERR answer is the one that the address and state give
without regard to the strobes, so such a write to a read-only register,
to ``COMMIT`` while a commit is armed or in flight, or to
``COMMIT_CANCEL`` while the token is in flight is still answered with
PSLVERR. The unit configuration registers hold all 32 bits. In
the other registers reserved bits read as zero and ignore writes, except
in range-checked registers, where a set reserved bit refuses the write.
``pprot`` and bits 1:0 of ``paddr`` are ignored.

A register write takes effect at the end of the first access clock, one
clock before ``pready``. Anything that the description below ties to the
clock of a write refers to the clock in which ``pready`` is high.

Register map
------------

Access types: RW read and write, RO read only, W1C write one to clear, WO
write only, CMD a command that is also readable. Reset values marked
*unit* are given in the unit's own specification.

======= =================== ====== ============== ==========================================
Address Name                Access Reset          Contents
======= =================== ====== ============== ==========================================
0x0000  ``ID``              RO     0x5A4D_0100    block identification
0x0004  ``BUILD``           RO     build          P, NTAPS and NPHASES
0x0008  ``CTRL``            RW     0x0000_0001    sequencer and adaptation enables, restart
0x000C  ``STATUS``          RO     live           sequencer state and unit status levels
0x0010  ``CAUSE``           RO     0x0000_0000    last restart cause and restart count
0x0014  ``IRQ_STATUS``      W1C    0x0000_0000    interrupt status
0x0018  ``IRQ_ENABLE``      RW     0x0000_0000    interrupt enable
0x001C  ``FRAME``           RO     0x0000_0000    position of the last beat that left sync
0x0040  ``COMMIT``          CMD    0x0000_0000    commit request, reads the target superframe
0x0044  ``COMMIT_CANCEL``   WO     0              cancel an armed commit
0x0048  ``COMMIT_STATUS``   RO     0x0000_0000    commit state and result flags
0x004C  ``COMMIT_LEAD``     RO     live           beats in flight from ADC to sync, bits 8:0
0x0060  ``SH_FORMAT``       RW     0              shadow modulation format
0x0064  ``SH_CD_BANK``      RW     0              shadow CD coefficient bank
0x0068  ``SH_TAPS``         RW     NTAPS          shadow active tap count
0x006C  ``SH_MU``           RW     0x6686         shadow adaptation step sizes
0x0070  ``SH_TR_GAIN``      RW     0x0E08         shadow timing loop gains
0x0074  ``SH_FOE_GAIN``     RW     0x0C06         shadow fine frequency loop gains
0x0078  ``SH_NPHASE``       RW     NPHASES        shadow test-phase count
0x0080  ``ACT_FORMAT``      RO     0              active modulation format
0x0084  ``ACT_CD_BANK``     RO     0              active CD coefficient bank
0x0088  ``ACT_TAPS``        RO     NTAPS          active tap count
0x008C  ``ACT_MU``          RO     0x6686         active step sizes
0x0090  ``ACT_TR_GAIN``     RO     0x0E08         active timing loop gains
0x0094  ``ACT_FOE_GAIN``    RO     0x0C06         active fine frequency loop gains
0x0098  ``ACT_NPHASE``      RO     NPHASES        active test-phase count
0x0100  ``ING_SKEW``        RW     0x0000_0000    lane deskew, range checked
0x0104  ``ING_DC``          RW     unit           zm_ingress DC removal
0x0108  ``ING_GSOP``        RW     unit           zm_ingress orthogonalization and its step
0x010C  ``ING_AGC``         RW     unit           zm_ingress gain control
0x0110  ``ING_POWER_X``     RO     live           ``ig_power_x``
0x0114  ``ING_POWER_Y``     RO     live           ``ig_power_y``
0x0118  ``ING_CLIP``        RO     live           ``ig_clip_y`` in 31:16, ``ig_clip_x`` in 15:0
0x0140  ``TR_CTRL``         RW     unit, by P     zm_tr control
0x0144  ``TR_STATUS``       RO     live           ``tr_status``
0x0148  ``TR_SLIPS``        RO     live           ``tr_slip_count`` in 15:0
0x014C  ``TR_FREQ``         RO     live           ``synth_freq`` in 16:0, sign extended
0x0150  ``TR_PATH``         RW     unit, by P     zm_tr word path to the detector
0x0160  ``ADAPT_CTRL``      RW     unit           zm_adapt control
0x0164  ``ADAPT_STATUS``    RO     live           ``ad_status``
0x0168  ``ADAPT_THR``       RW     0x019A_0400    zm_adapt convergence thresholds
0x016C  ``ADAPT_ERR``       RO     live           ``ad_err``
0x0170  ``ADAPT_CENTROID``  RO     live           ``ad_centroid``
0x0180  ``SYNC_CTRL``       RW     unit           zm_sync control
0x0184  ``SYNC_SEED_X``     RW     0x005D_2C47    X LFSR seed, range checked
0x0188  ``SYNC_SEED_Y``     RW     0x001B_6E93    Y LFSR seed, range checked
0x018C  ``SYNC_STATUS``     RO     live           ``sy_status``
0x0190  ``SYNC_MISSES``     RO     live           ``sy_misses``
0x01A0  ``FOE_CTRL``        RW     unit           zm_foe control
0x01A4  ``FOE_FREQ``        RO     live           ``fo_freq``
0x01C0  ``CPR_CTRL``        RW     unit           zm_cpr control
0x01C4  ``CPR_STATUS``      RO     live           ``cp_status``
0x01E0  ``DEMAP_CTRL``      RW     unit           zm_demap control
0x01E4  ``DEMAP_SIGMA_X``   RO     live           ``dm_sigma_x``
0x01E8  ``DEMAP_SIGMA_Y``   RO     live           ``dm_sigma_y``
0x0200  ``MON_LOS``         RW     unit           zm_mon loss-of-signal limits
0x0204  ``MON_WATCHDOG``    RW     unit           zm_mon no-beat watchdog
0x0208  ``MON_LOL``         RW     unit           zm_mon loss-of-lock limits
0x020C  ``MON_STATUS``      RO     live           ``mo_status``
0x0210  ``MON_FREQ``        RO     live           ``fo_freq``, the frequency readout
0x0214  ``MON_MEAS``        RW     unit           zm_mon SNR and BER windows
0x0218  ``MON_SNR_X``       RO     0x0000_0000    X pilot SNR
0x021C  ``MON_SNR_Y``       RO     0x0000_0000    Y pilot SNR
0x0220  ``MON_EVM``         RO     0x0000_0000    X and Y pilot EVM
0x0224  ``MON_MSE_X``       RO     0x0000_0000    X mean pilot error power
0x0228  ``MON_MSE_Y``       RO     0x0000_0000    Y mean pilot error power
0x022C  ``MON_MEAS_STATUS`` RO     0x0000_0000    published and dropped windows
0x0230  ``MON_BER_X``       RO     0x0000_0000    X training bit errors
0x0234  ``MON_BER_Y``       RO     0x0000_0000    Y training bit errors
0x0238  ``MON_BER_BITS``    RO     0x0000_0000    training bits per polarization
0x023C  ``MON_FREQ_COARSE`` RO     0x0000_0000    coarse part of ``fo_freq``
0x0260  ``MON_FREQ_FINE``   RO     0x0000_0000    fine part of ``fo_freq``
0x0264  ``MON_CAP_CTRL``    RW     unit           capture source, triggers, pre-trigger depth
0x0268  ``MON_CAP_CMD``     WO     0              capture arm, trigger and abort
0x026C  ``MON_CAP_STATUS``  RO     0x0000_0000    capture state and trigger
0x0270  ``MON_CAP_FRAME``   RO     0x0000_0000    frame position of the trigger beat
0x0240  ``SEQ_TO_WAIT``     RW     0x2000         WAIT timeout
0x0244  ``SEQ_TO_CMA``      RW     0x2000         CMA timeout
0x0248  ``SEQ_TO_FRAME``    RW     0x2000         FRAME timeout
0x024C  ``SEQ_TO_FOE``      RW     0x2000         FOE timeout
0x0250  ``SEQ_TO_CPR``      RW     0x2000         CPR timeout
0x0254  ``SEQ_TO_RDE``      RW     0x2000         RDE timeout
0x0258  ``SEQ_TO_DD``       RW     0x2000         DD timeout
0x1000  CD window           --     --             two CD coefficient banks, 4 KiB
0x2000  tap window          --     --             MIMO taps and tracker matrix, 4 KiB
0x4000  capture window      --     --             capture buffer, 16 KiB
======= =================== ====== ============== ==========================================

Every other address is unmapped. The unit configuration registers are
32-bit words driven on the ``cfg_*`` port of the same name, and their
fields are given in the unit specifications. The live status registers
show their input as it was in the first access clock of the read.

Control and status
~~~~~~~~~~~~~~~~~~

``CTRL``:

======== ==== ===== ===============================================================
Field    Bits Reset Meaning
======== ==== ===== ===============================================================
SEQ_EN   0    1     the sequencer runs; low parks it in IDLE
ADAPT_EN 1    0     the adaptation owns the taps; low gives them to the host
RESTART  2    0     write 1 to restart acquisition from WAIT, reads 0
======== ==== ===== ===============================================================

``STATUS``:

========== ===== ====================================
Field      Bits  Meaning
========== ===== ====================================
STATE      3:0   sequencer state (``ZM_SEQ_*``)
LOCKED     4     the state is LOCKED
LOS        5     ``mo_los``
LOL        6     ``mo_lol``
TR_LOCK    7     ``tr_lock``
FOUND      8     ``sy_found``
WATCHDOG   9     ``mo_watchdog``
FO_LOCK    10    ``fo_lock``
CP_LOCK    11    ``cp_lock``
CONVERGED  12    ``ad_converged``
ARMED      13    a commit is armed
INFLIGHT   14    a commit token is in flight
========== ===== ====================================

``CAUSE`` is written on every restart:

====== ===== =================================================
Field  Bits  Meaning
====== ===== =================================================
CODE   3:0   restart cause (``ZM_CAUSE_*``, see Recovery)
STATE  7:4   the state that was left
COUNT  31:16 restarts since reset, saturating at 65,535
====== ===== =================================================

``FRAME``:

======== ===== ==============================================
Field    Bits  Meaning
======== ===== ==============================================
SF       15:0  superframe index of the last beat that left sync
BEAT     27:16 beat index of that beat within its superframe
REBASES  31:28 ``sy_rebase`` pulses since reset, wrapping
======== ===== ==============================================

``BUILD`` holds P in bits 7:0, NTAPS in bits 15:8 and NPHASES in bits
23:16.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` bits are set by the events below and cleared by writing
one. An event in the first access clock or the ``pready`` clock of the
clearing write leaves the bit set. ``irq`` is high while any bit is set
in both ``IRQ_STATUS`` and ``IRQ_ENABLE``.

=== ================ ========================================================
Bit Name             Set when
=== ================ ========================================================
0   LOCKED           the sequencer enters LOCKED
1   LOS              a restart with cause LOS or WATCHDOG
2   LOL              a restart with cause EVM
3   SLIP             a restart with cause SLIP
4   SINGULAR         a restart with cause SINGULAR
5   FRAME_LOSS       a restart with cause FRAME
6   TIMEOUT          a restart with cause TIMEOUT
7   COMMIT_DONE      a commit is done
8   COMMIT_DEFER     a commit is deferred, once per deferral
9   COMMIT_REFUSE    a commit request is refused
10  CAPTURE          bit 24 of ``mo_status`` rises (capture complete)
=== ================ ========================================================

Unit memory windows
-------------------

Accesses inside a window are forwarded to the unit that owns the memory,
with the word index ``(paddr - base) / 4``. ``pready`` stays low until
the unit acknowledges, which takes at least two clocks. The unit decides
whether to refuse the access, and a refusal is returned as PSLVERR.

=========== ======= ====== ======== ==============================================================
Window      Base    Size   Unit     Refused when
=========== ======= ====== ======== ==============================================================
CD          0x1000  4 KiB  zm_cdeq  a write to the active bank, or to either bank while ``cm_bank_lock`` is high
tap         0x2000  4 KiB  zm_adapt a write while ``CTRL.ADAPT_EN`` is high
capture     0x4000  16 KiB zm_mon   every write, and a read unless a complete record is held (capture DONE)
=========== ======= ====== ======== ==============================================================

The word layout of each window is given in the unit specifications: bank
0 of the CD window starts at 0x1000 and bank 1 at 0x1800, the tap
window holds the four filters, then the tracker matrix, and the capture
window holds the record in time order, oldest entry at 0x4000. A window write
must set all four strobes.

The tap window stays readable while the adaptation owns the taps. zm_adapt
sees such a read within 75 clocks (the longest run of its pending row
operations) and returns the coefficient as it is in that clock, so the
loops are never stopped by an access and a set read word by word can mix
two updates. A write in that state is refused with PSLVERR and changes
nothing.

Hitless reconfiguration
-----------------------

The committed fields are held in three banks. You write the shadow bank
at any time. A commit copies the shadow bank into the pending bank, which
then stays frozen until the commit is done, and every unit switches to
the pending values on the beat that carries the commit token. When the
token leaves zm_demap the pending bank becomes the active bank, which you
read at the ``ACT_*`` addresses.

Committed fields
~~~~~~~~~~~~~~~~

============ ========== ========================================================= ===================
Register     Bits       Legal values                                              Used by
============ ========== ========================================================= ===================
SH_FORMAT    0          0 QPSK, 1 16QAM                                           cpr, adapt, demap, mon
SH_CD_BANK   0          0 or 1                                                    cdeq
SH_TAPS      4:0        odd, 7 to NTAPS                                           mimo, adapt
SH_MU        15:0       four 4-bit right shifts, each 1 to 15                     adapt
SH_TR_GAIN   12:8, 4:0  KI and KP, 5-bit right shifts, each 1 to 31               tr
SH_FOE_GAIN  12:8, 4:0  KI and KP, 5-bit right shifts, each 1 to 31               foe
SH_NPHASE    6:0        16, 32 or 64, at most NPHASES                             cpr
============ ========== ========================================================= ===================

``SH_MU`` holds the CMA shift in bits 3:0, the RDE shift in bits 7:4, the
DD shift in bits 11:8 and the tracker shift in bits 15:12. Any other bit
set in these registers refuses the write. Two static registers are range
checked in the same way. ``ING_SKEW`` holds the XI, XQ, YI and YQ deskew
in bits 4:0, 12:8, 20:16 and 28:24, each 0 to 16 samples. ``SYNC_SEED_X``
and ``SYNC_SEED_Y`` hold a non-zero 23-bit seed in bits 22:0.

Making a commit
~~~~~~~~~~~~~~~

To change the committed fields:

1. Write the new values into the shadow registers.
2. Read ``FRAME`` and choose a target superframe T ahead of ``FRAME.SF``.
3. Write T into ``COMMIT`` bits 15:0.
4. Wait for ``COMMIT_DONE`` in ``IRQ_STATUS``, or poll ``COMMIT_STATUS``.

The commit is accepted if no other commit is armed or in flight. The
engine then counts the beats in flight between the ADC input and the
sync output (``COMMIT_LEAD``) and puts the token (``cm_tok``) on the ADC
beat that will leave sync as beat 0 of superframe T. From the mimo output
on, that beat carries symbol 0 of T in lane 0, so every unit switches on
exactly that symbol. Gaps in ``adc_valid`` do not move the switch point,
because the count is kept in beats.

The ADC beat that can carry the token is the one presented in the clock
in which ``pready`` of the ``COMMIT`` write is high, or any later one. If
beat 0 of T belongs to an earlier beat, the boundary has passed and the
commit is deferred (see below). With the lead time of the chain, this
means that a target must be more than ``COMMIT_LEAD`` beats ahead of the
sync output when the write completes. Superframe indices are compared
modulo 65,536, so a target more than 32,767 superframes ahead also counts
as passed.

``COMMIT_STATUS``:

========== ===== ================================================================
Field      Bits  Meaning
========== ===== ================================================================
ARMED      0     accepted, waiting for its token beat
INFLIGHT   1     the token is in the chain
DONE       2     the token has left zm_demap and the active bank is updated
DEFERRED   3     the target moved to a later superframe
REFUSED    4     a second commit was refused while this one was armed or in flight
UNLOCKED   5     the sequencer was not in LOCKED at some clock from injection to done
OFFBOUND   6     the token did not leave sync on beat 0 of the target
CANCELLED  7     the host cancelled the commit before its token
SF         31:16 target superframe, after any deferral
========== ===== ================================================================

An accepted commit clears DONE, DEFERRED, REFUSED, UNLOCKED, OFFBOUND and
CANCELLED. Reading ``COMMIT`` returns SF in bits 15:0.

Deferral
~~~~~~~~

While a commit is armed, it is compared on every clock with the position
of the next ADC beat. When that position is past beat 0 of T, the target
becomes the superframe after the one that holds the next ADC beat, DEFERRED
is set and ``COMMIT_DEFER`` is raised. The same rule covers every way of
missing the boundary:

* a target that has already passed when the commit is written;
* a commit written during the training of T, which is always past its
  boundary;
* a target closer than the lead time, whose token beat has already
  entered the chain;
* a rebase that moves the sync counter past T while the commit is armed.

A rebase that moves the counter back leaves T ahead, and the commit is
applied on beat 0 of T by the new count. In the clock in which a rebased
beat leaves sync no token is injected, and a target that this clock
would have met is deferred.

Commit outcomes
~~~~~~~~~~~~~~~

======================================================================================== ================================================================================
Request                                                                                  Outcome
======================================================================================== ================================================================================
``COMMIT`` with no commit armed or in flight                                             accepted, pending bank loaded, ``cm_bank_lock`` high from the ``pready`` clock
``COMMIT`` while armed or in flight                                                      PSLVERR, REFUSED set, ``COMMIT_REFUSE`` raised, the first commit goes on unchanged
``COMMIT`` with ``pstrb`` zero                                                           no request, no flag and no interrupt, PSLVERR only while armed or in flight
``COMMIT_CANCEL`` bit 0 set while armed, first access clock before the injection clock   accepted, CANCELLED set, no token, ``cm_bank_lock`` low, the active bank unchanged
``COMMIT_CANCEL`` in flight, or with its first access clock in the injection clock       PSLVERR, the commit completes
``COMMIT_CANCEL`` with nothing armed or in flight                                        accepted, no effect
``COMMIT_CANCEL`` bit 0 clear while armed, first access clock before the injection clock accepted, no effect
shadow write while armed or in flight                                                    accepted, the pending bank is not affected
commit while the sequencer is not LOCKED                                                 applied on the flywheel count of sync, UNLOCKED set
rebase while armed                                                                       checked again, deferred where the boundary has passed
rebase while the token is in flight                                                      token never dropped, zm_mimo moves it, OFFBOUND set, done as usual
CD window write before acceptance or after done                                          forwarded, refused by zm_cdeq only if it targets the active bank
CD window write from acceptance until done                                               refused by zm_cdeq (``cm_bank_lock``), PSLVERR
reset while armed or in flight                                                           the commit is dropped with every bank at its reset value
``CTRL.SEQ_EN`` cleared while in flight                                                  the commit completes, UNLOCKED set
======================================================================================== ================================================================================

Acquisition sequencer
---------------------

The sequencer runs the states of the architecture (``ZM_SEQ_*``) and
drives ``seq_state`` to every unit. It samples every unit status input
through one register, and a state evaluates its exit condition only from
its 16th clock, so that the units see the new state before a status level
of the old one can end it. A unit must drop a level that belongs to the
earlier state within 16 clocks of a state change (for example zm_sync
clears ``sy_found`` when FRAME is entered).

Normal exits:

======= ======================================================================= ===========
State   Leaves when                                                             Goes to
======= ======================================================================= ===========
IDLE    ``CTRL.SEQ_EN`` is set                                                  WAIT
WAIT    ``mo_los`` and ``mo_watchdog`` are low                                  CMA
CMA     ``tr_lock`` and ``ad_converged``, and any re-seed has been pushed       FRAME
FRAME   ``sy_found``                                                            FOE
FOE     ``fo_coarse_done`` and ``fo_lock``                                      CPR
CPR     ``cp_lock``                                                             RDE in 16QAM, DD in QPSK
RDE     ``ad_converged``                                                        DD
DD      ``ad_converged``, ``cp_lock``, ``fo_lock``, EVM_VALID, no ``mo_lol``    LOCKED
======= ======================================================================= ===========

EVM_VALID is ``MON_STATUS.EVM_VALID``. zm_mon sets it with the first
pilot EVM result after DD is entered and clears it in every other state
than DD and LOCKED, so DD is left for LOCKED only after a result under
``MON_LOL.EVM_MAX``. To keep this wait short, a pilot EVM block in DD is
``2^min(EVM_SHIFT, 3)`` pilots, where LOCKED takes ``2^EVM_SHIFT``. The
first block holds the first pilots whose beats are at the zm_mon input
while ``seq_state`` is DD. If c is the clock in which its last pilot beat
is at the zm_mon input, EVM_VALID and the ``mo_lol`` of that result are seen
in c + N + 2, where N is the pilot error latency of the zm_mon
specification (7 at P = 8), and with the other conditions met the
sequencer enters LOCKED in c + N + 4. The eight pilots take 64 beats at
P = 8. A result taken while the frame is in doubt comes when the doubt
ends.

The format that selects RDE is the active format (``ACT_FORMAT``). While
the host owns the taps, ``ad_converged`` is high, so CMA and RDE pass as
soon as their other conditions hold. Clearing ``CTRL.SEQ_EN`` moves any
state to IDLE in the next clock without a cause.

Recovery
~~~~~~~~

Every restart writes ``CAUSE`` and raises its interrupt, with no host
write needed. If several apply in one clock, the first row wins.

=================================================== =================== ========== ============ ==============
Event                                               In states           Restart at CAUSE.CODE   Interrupt
=================================================== =================== ========== ============ ==============
``CTRL.RESTART`` written with 1                     WAIT to LOCKED      WAIT       8 HOST       none
``mo_los``                                          CMA to LOCKED       WAIT       1 LOS        LOS
``mo_watchdog`` (no valid beat)                     CMA to LOCKED       WAIT       2 WATCHDOG   LOS
``ad_singular``                                     CMA to LOCKED       CMA        6 SINGULAR   SINGULAR
slip bit on a valid ``sy_tag`` beat                 LOCKED              FRAME      3 SLIP       SLIP
``sy_found`` low (frame loss)                       FOE to LOCKED       FRAME      4 FRAME      FRAME_LOSS
``mo_lol`` with ``MON_STATUS.LOL_MISS``             LOCKED              FRAME      4 FRAME      FRAME_LOSS
``mo_lol`` with ``MON_STATUS.LOL_SLIP``             LOCKED              FRAME      3 SLIP       SLIP
``mo_lol`` otherwise (pilot EVM)                    LOCKED              FRAME      5 EVM        LOL
``mo_lol`` with ``MON_STATUS.LOL_MISS``             DD                  FRAME      4 FRAME      FRAME_LOSS
``mo_lol`` with ``MON_STATUS.LOL_SLIP``             DD                  FRAME      3 SLIP       SLIP
timeout of the current state                        WAIT to DD          WAIT       7 TIMEOUT    TIMEOUT
=================================================== =================== ========== ============ ==============

A restart at WAIT, including a re-entry of WAIT, pulses ``seq_clear`` in
the first clock of WAIT, and the units return their loops to reset while
keeping their configuration and active committed fields. A restart at
FRAME keeps the taps. Every restart returns the noise-variance estimate
of zm_demap (``DEMAP_SIGMA_X`` and ``DEMAP_SIGMA_Y``) to 16,384, and a new
one is taken from the first block of pilots after DD is
entered, so the LLRs after a relock are never scaled by an estimate of
the lost lock. zm_mon holds the frame-miss and uncorrectable-slip
causes until the state changes, and DD is left for LOCKED only without
``mo_lol``, so these causes also restart DD at FRAME. The pilot EVM cause
only keeps DD from locking: DD waits for its first EVM result and stays
while the results are over the limit, with no restart before its
timeout. A singularity pulses ``seq_reseed`` in the first
clock of CMA, and CMA is not left before ``ad_reseed_done``. A status
change reaches ``seq_state`` two clocks after it appears at the input.

When causes are decided
~~~~~~~~~~~~~~~~~~~~~~~

The table above orders causes that meet in one clock. Which cause you
read in ``CAUSE`` after an event also depends on when each unit decides
its cause, and these times are ordered so that the code names the event
and not one of its side effects:

============ ================================================= ==========================================================
Code         Decided by                                        Decided
============ ================================================= ==========================================================
1 LOS        zm_mon dead input check on ADC sample lanes 0-3   5 clocks after the 4th consecutive dead beat
1 LOS        zm_mon ingress power and clip limits              once per ingress statistics period (1,024 beats at P = 8)
2 WATCHDOG   zm_mon                                            after ``MON_WATCHDOG.CLOCKS`` clocks without a beat
6 SINGULAR   zm_adapt                                          as its unit specification states
3 SLIP       slip tag from zm_tr on a beat leaving zm_sync     on that beat, in LOCKED
4 FRAME      zm_mon frame misses, or ``sy_found`` low          ``MON_LOL.MISS_MAX`` failed training checks in a row
3 SLIP       zm_mon, a ``cp_uncorrectable`` pulse              at once, or when the frame is no longer in doubt
5 EVM        zm_mon, a pilot block, eight at most in DD        at the block end, or when the frame is no longer in doubt
7 TIMEOUT    sequencer                                         256 x ``SEQ_TO_<state>`` clocks after the state entry
============ ================================================= ==========================================================

Three rules follow from the zm_mon specification:

* An all-zero or saturated input is LOS. Its first four beats decide the
  dead input cause, and the sequencer leaves for WAIT two clocks later,
  about 11 clocks after the first dead beat for back-to-back beats.
  No beat of the dead input reaches zm_cpr, where slips and the EVM are
  measured, before that, because the chain from
  the ADC port to the cpr hold takes about 115 clocks at P = 8 (85 beats
  to the sync output as ``COMMIT_LEAD`` reads, 7 clocks in zm_foe and 22
  in zm_cpr before its hold).
* A corrupted training is FRAME. Its training references reach the
  zm_cpr hold long before the training check, so zm_cpr takes no
  reference from a training while locked and closes the interval from
  the last pilot of a superframe to the first pilot after the training at
  that pilot (Phase recovery, Training references while locked). zm_adapt
  decides the training symbols like data and reads no training reference
  (zm_adapt specification, Decision-directed error), and zm_demap
  estimates the noise variance from the pilots alone. zm_foe takes no
  frequency update from a training that does not correlate.
  While the training check of a superframe is open or misses are counted,
  zm_mon holds uncorrectable slips and EVM results, and the training beats
  do not count in the EVM, so a phase error that a partly corrupted
  training still causes does not end the lock before ``MISS_MAX`` misses
  do. The held results are dropped with the restart.
* A training whose 64 symbols of both polarizations are replaced by random
  corners, on a link locked with no other fault, gives one
  ``sy_frame_miss``. ``SYNC_MISSES`` and ``MON_STATUS.MISSES`` rise by
  one, the next passing check clears ``MISSES``, and there is no restart.
  ``CPR_STATUS.SLIPS`` and ``CPR_STATUS.UNCORR`` do not change and
  ``cp_uncorrectable`` does not pulse. ``MISS_MAX`` such trainings in a
  row set ``MON_STATUS.LOL_MISS`` and restart the sequencer with cause
  FRAME from the state it is in, which raises ``FRAME_LOSS`` and neither
  ``SLIP`` nor ``LOL``. Such a training costs only its own 64 symbols,
  which carry no data. zm_cpr turns no symbol on its account, the
  equalizer takes no step towards its references and the LLR scale does
  not change, so the data on both sides of it are decided as after an
  intact training.
* Pilot EVM is EVM, and an uncorrectable slip is SLIP. A result held
  while the frame is in doubt is applied when the doubt ends, so one found
  during a training check is reported when that check passes, and one
  found while misses are counted when the next check passes.

A weaker input that stays above a quarter of ``MON_LOS.PWR_MIN`` in
power is LOS only from the next ingress statistics strobe, and a slip or
EVM cause can be decided before it.

Carrier frequency changes under lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While locked, zm_foe follows a carrier offset that changes by up to
0.025 Rs per superframe at every P, through zero included, with no
restart and no slip. A faster change can end in a restart with cause
SLIP, and so does a step of the offset between superframes (for example
from +0.24 to -0.24 Rs). The fastest rate that the loop follows falls
with P, because the frequency aid acts once per block of beats.

Settings for the link
~~~~~~~~~~~~~~~~~~~~~

The pilot EVM cause compares the RMS pilot error of each block with
``MON_LOL.EVM_MAX`` (units of 4, that is 0.39 % of the unit amplitude
1024). Set it for the pilot SNR of your link, because below the limit's
SNR the cause stays set and the sequencer stays in DD. Leave a margin of
about 3 dB, because a DD block of eight pilots is a noisy estimate. For
Gaussian pilot errors, a link 2 dB under the limit's SNR passes about one
DD block in 50 and 3 dB under it one in 370 (computed, not simulated),
and such a pass enters LOCKED, which the first block of ``2^EVM_SHIFT``
pilots then ends with cause EVM.

================================= ================ ==========================================
Link                              ``EVM_MAX``      Used by
================================= ================ ==========================================
pilot SNR about 14.5 dB or more   0x30, 18.75 %    the reset value
16QAM near 16 dB                  0x40, 25 %       the cycle-slip runs (``make targets``)
QPSK near 10 dB                   0x80, 50 %       ``test_top_mon[TrainingBer]``
================================= ================ ==========================================

A link near 16 dB also needs the longest phase-search window. At the
reset half-length ``CPR_CTRL.HALF`` of 8, one run of such a link saw the
search of zm_cpr turn by a half turn between two pilots after about
5 x 10^5 symbols. zm_cpr cannot place that turn, so the sequencer
restarted. Such a link also needs the slip score check turned off
(``CPR_CTRL.LOCK_SCORE`` 63). Until zm_cpr locks, the equalizer adapts
blind (up to P = 8) and can leave one polarization about 2 dB below the other, where
the search slips on about one reference in five. Its score then stays
above the reset limit of 24 and the link stays in CPR, although a lock
taken there holds once DD has taken over. Keep the check at the reset
window, where a lock on chance agreements can end in a half-turn error in
DD. With both settings the four runs of 10^6 symbols locked within 4.03
superframes and held LOCKED (Verification, Cycle-slip runs).

================================= ================ ==========================================
Link                              ``CPR_CTRL``     Used by
================================= ================ ==========================================
18 dB or more                     0x1800_0208      the reset value (``HALF`` 8)
16QAM near 16 dB                  0x3F00_020F      the cycle-slip runs (``HALF`` 15,
                                                   ``LOCK_SCORE`` 63)
================================= ================ ==========================================

Timeouts
~~~~~~~~

Each of the states WAIT to DD has a timeout register ``SEQ_TO_<state>``
with a 16-bit count TO in units of 256 clocks. A state with TO above zero
that has not been left otherwise is left exactly 256 x TO clocks after it
was entered, restarting at WAIT with cause TIMEOUT. TO zero disables the
timeout of that state. A new value takes effect in the next clock, and a
value at or below the time already spent ends the state at once. The
timeouts count clocks, not beats, so every state is left within its bound
even when ``adc_valid`` stays low. Together with the no-beat watchdog of
zm_mon, this bounds the time to leave any state other than IDLE, WAIT and
LOCKED.

Requests that meet
------------------

Besides the commit outcomes above:

============================================================= ==================================================
Requests                                                      Outcome
============================================================= ==================================================
clearing write to an ``IRQ_STATUS`` bit with its event in the the bit stays set
first access clock or the ``pready`` clock of the write
``CTRL.RESTART`` and ``SEQ_EN`` 0 in one write                the sequencer goes to IDLE, no restart is recorded
``CTRL.RESTART`` while in IDLE                                ignored
``SH_TAPS`` above NTAPS or ``SH_NPHASE`` above NPHASES        PSLVERR, the shadow register keeps its value
``ING_SKEW`` lane above 16, seed of zero                      PSLVERR, the register keeps its value
unmapped address                                              PSLVERR, ``prdata`` zero
access while ``rst_n`` is low                                 held with ``pready`` low until after reset
access in the first clock after reset                         served normally
window access while the unit is busy                          ``pready`` low until the unit acknowledges
capture window read while a capture is armed or running       PSLVERR, ``prdata`` zero, the capture goes on
``MON_CAP_CMD`` ARM while a capture is armed or running       the capture restarts empty in ARMED
``MON_CAP_CMD`` with ABORT and ARM or TRIGGER                 ABORT wins, the capture is IDLE
capture trigger (host or event) after the first one           ignored, ``MON_CAP_STATUS.MISSED`` set until DONE
capture trigger events of several causes in one clock         the lowest cause code is recorded
``MON_CAP_CTRL`` or ``MON_MEAS`` write while measuring        taken at the next ARM or the next window
============================================================= ==================================================
