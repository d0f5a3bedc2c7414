"""Acquisition with fixed taps, bit-exact boundaries and output SNR."""

import pyuvm

from zmdv import channel, framing

from .bench import METRO, TopTest

SEEDS_QPSK_METRO = (1101, 1102, 1103)
SEEDS_16QAM_METRO = (1601, 1602, 1603)
SNR_DB = 20.0


class AcquireBase(TopTest):
    """Reset to lock at 20 dB with CD bank and taps loaded over APB, then two superframes of traffic."""

    CLOCKS = 9 * 2048 * 3
    RUN_FRAMES = 2

    async def body(self):
        bench = self.bench
        await bench.acquire(frames=4)
        await bench.run_frames(self.RUN_FRAMES + 0.2)
        bench.check_decoder(min_frames=self.RUN_FRAMES - 1, max_ber=0.0)
        bench.report_snr()
        bench.check_boundaries()


# one test class per named seed, for example AcquireQpsk1101
for _seed, _fmt, _prefix in [(s, framing.QPSK, "AcquireQpsk") for s in SEEDS_QPSK_METRO] + \
        [(s, framing.QAM16, "Acquire16qam") for s in SEEDS_16QAM_METRO]:
    _name = f"{_prefix}{_seed}"
    globals()[_name] = pyuvm.test()(type(_name, (AcquireBase,), {
        "CHANNEL": channel.ChannelConfig(snr_db=SNR_DB, **METRO),
        "SEED": _seed,
        "FORMAT": _fmt,
    }))
