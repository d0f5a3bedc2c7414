"""Acquisition with fixed taps, bit-exact boundaries and output SNR."""

import pyuvm

from zmdv import channel, framing

from .bench import ACQUISITION_UNITS, METRO, UNITS, TopTest
from .trace import StateTimes, boundary_snr

SEEDS_QPSK_METRO = (1101, 1102, 1103)
SEEDS_16QAM_METRO = (1601, 1602, 1603)
SNR_DB = 20.0
# output SNR the design may lose to the float model, from the accuracy target
FLOAT_LOSS_DB = 0.4
ERROR_TAIL = 1e-3
# seeds that replay more than the acquisition units
REPLAY = {1101: UNITS, 1601: ACQUISITION_UNITS + ("mon",)}


class AcquireBase(TopTest):
    """Reset to lock at 20 dB with CD bank and taps loaded over APB, then two superframes of traffic."""

    CLOCKS = 9 * 2048 * 3
    RUN_FRAMES = 2

    async def body(self):
        bench = self.bench
        times = StateTimes(bench)
        try:
            await bench.acquire(frames=4)
        finally:
            times.report()
        await bench.run_frames(self.RUN_FRAMES + 0.2)
        _, float_snr = bench.report_snr()

        # print the SNR that each tagged boundary leaves with an ideal carrier recovery
        offset = bench.counter_offset()
        for prefix, where in (("sy", "mimo output (sync tags)"), ("fo", "foe output"), ("cp", "cpr output")):
            snr = boundary_snr(bench, prefix, offset)
            text = "no whole superframe" if snr is None else f"{snr[0]:.2f} / {snr[1]:.2f} dB"
            bench.log(f"SNR at the {where} with an ideal carrier recovery: {text}")
        bench.check_decoder(min_frames=self.RUN_FRAMES - 1, max_ber=self.ber_limit(float_snr))
        bench.check_boundaries()

    def ber_limit(self, float_snr):
        """Zero in QPSK. In 16QAM, the white-noise error count at the float SNR less the allowed loss.

        16QAM at 20 dB makes a few symbol errors per superframe from the
        noise alone, so the limit comes from the float receiver on the same
        channel and seed, not from the design: the theory BER at its output
        SNR less the 0.4 dB the design may lose to it, and the count that this
        mean exceeds with probability 1e-3.
        """
        if self.FORMAT == framing.QPSK:
            return 0.0
        assert float_snr is not None, "no float reference SNR for the 16QAM error limit"
        bits = len(framing.DATA_POS) * framing.bits_per_symbol(self.FORMAT)
        snr = [s - FLOAT_LOSS_DB for s in float_snr]
        limit = channel.error_bound(self.FORMAT, snr, bits, tail=ERROR_TAIL)
        mean = float(sum(channel.awgn_ber(self.FORMAT, s) * bits for s in snr))
        self.bench.log(f"16QAM error limit: {limit} bit errors per superframe (white-noise mean {mean:.1f} "
                       f"at {snr[0]:.2f}/{snr[1]:.2f} dB, tail {ERROR_TAIL:g})")
        return limit / (2 * bits)


# one test class per named seed, for example AcquireQpsk1101
for _seed, _fmt, _prefix in [(s, framing.QPSK, "AcquireQpsk") for s in SEEDS_QPSK_METRO] + \
        [(s, framing.QAM16, "Acquire16qam") for s in SEEDS_16QAM_METRO]:
    _name = f"{_prefix}{_seed}"
    globals()[_name] = pyuvm.test()(type(_name, (AcquireBase,), {
        "CHANNEL": channel.ChannelConfig(snr_db=SNR_DB, **METRO),
        "SEED": _seed,
        "FORMAT": _fmt,
        "PROBE_UNITS": REPLAY.get(_seed, ACQUISITION_UNITS),
    }))
