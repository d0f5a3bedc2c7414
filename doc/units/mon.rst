Monitor (zm_mon)
================

zm_mon watches the link and tells the sequencer when to restart. It
raises loss of signal (LOS) from the ingress power and clip statistics, a
separate watchdog when no ADC beat arrives for a programmed number of
clocks, and loss of lock (LOL) from frame misses, pilot EVM and
uncorrectable slips. The frequency-offset readout ``MON_FREQ`` is the
``fo_freq`` word of zm_foe, which ctl reads directly.

The pilot SNR and EVM registers, the pre-FEC BER estimate and the 4,096
entry capture buffer are not built yet. Every access to the capture window
is answered with an error, which ctl returns as PSLVERR.

Ports
-----

============================= === ============= ================================================
Port                          Dir Width         Meaning
============================= === ============= ================================================
``adc_valid``                 in  1             ADC beat valid, for the watchdog
``ig_stat_valid``             in  1             strobe of the ingress statistics
``ig_power_x``, ``_y``        in  32            ingress power per polarization
``ig_clip_x``, ``_y``         in  16            ingress clip count per polarization
``sy_frame_miss``             in  1             training check failed on a superframe
``sy_frame_ok``               in  1             training check passed on a superframe
``cp_valid``                  in  1             cpr output beat valid
``cp_xi`` .. ``cp_yq``        in  P x 12        cpr output symbols
``cp_tag``                    in  ``ZM_TAG_W``  cpr output tags
``cp_uncorrectable``          in  1             uncorrectable slip pulse from cpr
``cm_pend_format``            in  1             pending format, taken on the token beat
``fo_freq``                   in  32            frequency word of zm_foe, not used by mon
``cfg_mon_los``               in  32            ``MON_LOS`` register
``cfg_mon_watchdog``          in  32            ``MON_WATCHDOG`` register
``cfg_mon_lol``               in  32            ``MON_LOL`` register
``seq_state``                 in  4             sequencer state
``seq_clear``                 in  1             sequencer clear pulse
``mo_win_*``                  --  --            capture window request and answer
``mo_los``                    out 1             loss of signal
``mo_watchdog``               out 1             no ADC beat for the programmed time
``mo_lol``                    out 1             loss of lock
``mo_status``                 out 32            ``MON_STATUS`` register
============================= === ============= ================================================

``cm_pend_format`` is new compared with the first top-level port list.

Loss of signal
--------------

On every ``ig_stat_valid`` strobe both causes are evaluated from the
strobed values and held until the next strobe:

* low power, when ``ig_power_x[23:8]`` or ``ig_power_y[23:8]`` (the mean
  complex power in whole ADC LSB^2) is below ``MON_LOS.PWR_MIN``,
* clipping, when ``ig_clip_x`` or ``ig_clip_y`` is above
  ``MON_LOS.CLIP_MAX``.

``mo_los`` is the OR of the two, registered one clock after the strobe.
The reset limit of 32 LSB^2 is 4 LSB rms per component, 6 dB below the
lowest input level that zm_ingress is specified for (8 LSB rms), so the
block acquires from reset values at every specified level.
Both causes are zero after reset. They are not affected by ``seq_clear``
or by the sequencer state.

Watchdog
--------

A counter counts the clocks with ``adc_valid`` low and restarts from zero
on every clock with ``adc_valid`` high. It saturates at ``2^24 - 1``.
``mo_watchdog`` is high while the counter is at least
``MON_WATCHDOG.CLOCKS``, so it rises at the end of the ``CLOCKS``-th
consecutive clock without a beat and falls at the end of the first clock
with a beat. A ``CLOCKS`` of zero disables the watchdog.

Loss of lock
------------

The LOL causes are evaluated only while ``seq_state`` is DD or LOCKED. In
every other state and on ``seq_clear`` the causes, the miss count and the
EVM block are cleared.

* Frame misses: ``sy_frame_miss`` increments a miss count and
  ``sy_frame_ok`` clears it. The cause is set while the count is at least
  ``MON_LOL.MISS_MAX``. A ``MISS_MAX`` of zero disables the cause.
* Pilot EVM: every reference beat at the cpr output (lane 0 of a ``plt``
  beat and all lanes of a ``trn`` beat) adds its error power to a block
  sum per polarization, exactly as zm_demap forms it (reference levels
  +/-972 in 16QAM and +/-724 in QPSK, error saturated to 12 bits, a
  training beat contributing the lane sum shifted right by ``log2(P)``).
  A block is ``2^MON_LOL.EVM_SHIFT`` reference beats. At the end of a
  block the mean ``M = sum >> EVM_SHIFT`` of each polarization is compared
  with ``16 * EVM_MAX^2``, and the cause is set when either mean is
  greater and cleared otherwise. ``EVM_MAX`` is therefore the RMS error
  limit in units of 4 (0.39 % of the unit amplitude 1024). An
  ``EVM_MAX`` of zero disables the cause.
* Uncorrectable slips: a ``cp_uncorrectable`` pulse sets the cause, which
  stays set until it is cleared by a state change or ``seq_clear``.

``mo_lol`` is the registered OR of the three causes.

The format used for the EVM reference levels is taken from
``cm_pend_format`` on the valid cpr output beat with the ``token`` tag.
After reset it is QPSK.

Reset
-----

While ``rst_n`` is low every cause, count and output is zero and no window
request is answered. The watchdog counter starts from zero when reset ends,
so ``mo_watchdog`` can rise at the earliest ``CLOCKS`` clocks later.

Capture window
--------------

Every request on ``mo_win_req`` is answered with a one-clock
``mo_win_ack`` in the clock after the request is seen, with
``mo_win_err`` high and ``mo_win_rdata`` zero. The request must be
dropped in the clock after the acknowledge. No acknowledge is given in
reset.

Registers
---------

``MON_LOS`` (read and write, reset ``0x0040_0020``):

======== ===== ====== ====================================================
Field    Bits  Reset  Meaning
======== ===== ====== ====================================================
PWR_MIN  15:0  0x20   low-power limit on bits 23:8 of the power readout
CLIP_MAX 31:16 0x40   clip count limit per statistics period
======== ===== ====== ====================================================

``MON_WATCHDOG`` (read and write, reset ``0x0000_1000``):

====== ===== ====== ==================================================
Field  Bits  Reset  Meaning
====== ===== ====== ==================================================
CLOCKS 23:0  4096   clocks without ``adc_valid`` before the watchdog fires
====== ===== ====== ==================================================

``MON_LOL`` (read and write, reset ``0x0006_3003``):

========== ===== ===== ==================================================
Field      Bits  Reset Meaning
========== ===== ===== ==================================================
MISS_MAX   3:0   3     consecutive frame misses for loss of lock
EVM_MAX    15:8  0x30  RMS pilot error limit, units of 4 (18.75 %)
EVM_SHIFT  19:16 6     EVM block of ``2^EVM_SHIFT`` reference beats, 0 to 10
========== ===== ===== ==================================================

``MON_STATUS`` (read only):

========= ===== ======================================================
Field     Bits  Meaning
========= ===== ======================================================
LOS       0     ``mo_los``
LOS_LOW   1     low-power cause
LOS_CLIP  2     clipping cause
WATCHDOG  3     ``mo_watchdog``
LOL       4     ``mo_lol``
LOL_MISS  5     frame-miss cause
LOL_EVM   6     pilot EVM cause
LOL_SLIP  7     uncorrectable-slip cause
MISSES    11:8  consecutive frame misses, saturating at 15
UNCORR    23:16 ``cp_uncorrectable`` pulses since reset, saturating at 255
========= ===== ======================================================

