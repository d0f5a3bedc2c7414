"""Carrier traces of the top-level runs: pilots and SNR at the tagged boundaries."""

import cocotb
import numpy as np

from zmdv import framing, regs
from zmdv.model import frame, fxp

# pilots per line of the pilot trajectory
TRAJECTORY_GROUP = 64


def pilot_trajectory(bench, prefix, group=TRAJECTORY_GROUP):
    """Print lane 0 of the pilot beats at one boundary against its reference, per group of pilots.

    Gain is the mean magnitude over the reference's, phase the circular mean
    of the error angle, step the RMS change of that angle from pilot to
    pilot, and EVM the RMS error vector over the reference's magnitude, which
    means something only where the carrier phase has been removed (cp).
    """
    rows = []
    for clock, rec in enumerate(bench.probe.records):
        if not rec.get(f"{prefix}_valid"):
            continue
        tag = frame.Tag.decode(rec[f"{prefix}_tag"], bench.p)
        if not tag.plt:
            continue
        pilots = []
        for pol, ref in ((0, tag.ref_x), (1, tag.ref_y)):
            re = fxp.unpack(rec[f"{prefix}_{'xy'[pol]}i"], bench.p, 12)[0]
            im = fxp.unpack(rec[f"{prefix}_{'xy'[pol]}q"], bench.p, 12)[0]
            want = (1 - 2 * (ref & 1)) + 1j * (1 - 2 * ((ref >> 1) & 1))
            pilots.append((re + 1j * im) / (regs.SYM_ONE * want / abs(want)))
        rows.append((clock, tag.sf, tag.beat, pilots))
    bench.log(f"pilot trajectory at {prefix}_*: {len(rows)} pilots, {group} per line")
    for first in range(0, len(rows) - group + 1, group):
        chunk = np.array([r[3] for r in rows[first:first + group]])
        angle = np.angle(chunk)
        step = np.angle(chunk[1:] * np.conj(chunk[:-1]))
        parts = []
        for pol in range(2):
            parts.append(f"{'XY'[pol]} gain {np.mean(np.abs(chunk[:, pol])):.3f} "
                         f"phase {np.degrees(np.angle(np.mean(np.exp(1j * angle[:, pol])))):+7.1f} "
                         f"step {np.degrees(np.sqrt(np.mean(step[:, pol] ** 2))):5.1f} "
                         f"EVM {100 * np.sqrt(np.mean(np.abs(chunk[:, pol] - 1) ** 2)):5.1f} %")
        clock, sf, beat = rows[first][:3]
        bench.log(f"  clock {clock:6d} sf {sf:3d} beat {beat:4d}: " + ", ".join(parts))



def boundary_snr(bench, prefix, offset):
    """SNR per polarization of the last whole superframe at one tagged boundary, against what was sent.

    The carrier left at the boundary is removed first: a frequency fitted on
    the whole superframe, then one complex gain per 64-symbol block. The
    result is the SNR that an ideal carrier recovery would leave there, so
    the drop from one boundary to the next is the loss of the units between.
    """
    beats = {}
    for rec in bench.probe.records:
        if not rec.get(f"{prefix}_valid"):
            continue
        tag = rec[f"{prefix}_tag"]
        sf = (tag >> regs.TAG_SF) & ((1 << regs.SF_W) - 1)
        beat = (tag >> regs.TAG_BEAT) & ((1 << regs.BEAT_W) - 1)
        beats.setdefault(sf, {})[beat] = [fxp.unpack(rec[f"{prefix}_{b}"], bench.p, 12) for b in ("xi", "xq", "yi", "yq")]
    whole = [sf for sf, frame in beats.items() if len(frame) == bench.beats_per_frame]
    sent_index = None if not whole else (max(whole) - offset) & 0xFFFF
    if sent_index is None or sent_index >= len(bench.link.optical.frames):
        return None
    frame = beats[max(whole)]
    lanes = np.array([np.concatenate([frame[b][k] for b in range(bench.beats_per_frame)]) for k in range(4)])
    rx = np.stack([lanes[0] + 1j * lanes[1], lanes[2] + 1j * lanes[3]]) / regs.SYM_ONE
    tx = bench.link.optical.frames[sent_index].symbols
    snr = []
    for pol in range(2):
        product = rx[pol] * np.conj(tx[pol])
        rate = np.angle(np.sum(product[1:] * np.conj(product[:-1])))
        turned = rx[pol] * np.exp(-1j * rate * np.arange(rx.shape[1]))
        signal = error = 0.0
        for start in range(0, framing.SF_LEN, framing.BLK_LEN):
            part = slice(start, start + framing.BLK_LEN)
            gain = np.vdot(tx[pol, part], turned[part]) / np.vdot(tx[pol, part], tx[pol, part])
            signal += np.sum(np.abs(gain * tx[pol, part]) ** 2)
            error += np.sum(np.abs(turned[part] - gain * tx[pol, part]) ** 2)
        snr.append(10 * np.log10(signal / error))
    return snr


def lane_evm(bench, prefix, beats=2048):
    """Print the decision-directed QPSK EVM of each lane over the last valid beats at one boundary."""
    rows = [rec for rec in bench.probe.records if rec.get(f"{prefix}_valid")][-beats:]
    if not rows:
        bench.log(f"lane EVM at {prefix}_*: no valid beat")
        return
    parts = []
    for pol in range(2):
        re = np.array([fxp.unpack(rec[f"{prefix}_{'xy'[pol]}i"], bench.p, 12) for rec in rows])
        im = np.array([fxp.unpack(rec[f"{prefix}_{'xy'[pol]}q"], bench.p, 12) for rec in rows])
        z = (re + 1j * im) / regs.SYM_ONE
        nearest = (np.sign(z.real) + 1j * np.sign(z.imag)) / np.sqrt(2.0)
        evm = 100 * np.sqrt(np.mean(np.abs(z - nearest) ** 2, axis=0))
        parts.append(f"{'XY'[pol]} " + " ".join(f"{value:.0f}" for value in evm))
    bench.log(f"lane EVM at {prefix}_* over {len(rows)} beats, in %, lane 0 first: " + "; ".join(parts))


SEQ_NAMES = ("IDLE", "WAIT", "CMA", "FRAME", "FOE", "CPR", "RDE", "DD", "LOCKED")


def state_name(state):
    return SEQ_NAMES[state] if state < len(SEQ_NAMES) else str(state)


class StateTimes:
    """Clock and ADC beat of every sequencer state entry, taken from seq_state as it changes."""

    def __init__(self, bench):
        self.bench = bench
        self.entries = []
        self.task = cocotb.start_soon(self.watch())

    def note(self):
        adc = self.bench.adc
        self.entries.append((adc.clocks, adc.beats, int(self.bench.dut.seq_state.value)))

    async def watch(self):
        self.note()
        while True:
            await self.bench.dut.seq_state.value_change
            self.note()

    def report(self):
        """Log every entry in ADC beats and superframes from the last start out of IDLE, and each stay."""
        self.task.cancel()
        bench = self.bench
        starts = [k for k, (_, _, state) in enumerate(self.entries)
                  if state != 0 and (k == 0 or self.entries[k - 1][2] == 0)]
        if not starts:
            bench.log("sequencer state times: the sequencer never left IDLE")
            return []
        first = starts[-1]
        start = self.entries[first][1]
        rows = []
        for k in range(first, len(self.entries)):
            clock, beat, state = self.entries[k]
            stay = self.entries[k + 1][1] - beat if k + 1 < len(self.entries) else bench.adc.beats - beat
            frames = (beat - start) / bench.beats_per_frame
            rows.append((state_name(state), clock, beat - start, frames, stay))
            bench.log(f"sequencer {state_name(state)} entered at clock {clock}, beat {beat - start} "
                      f"({frames:.2f} superframes), held {stay} beats")
        return rows
