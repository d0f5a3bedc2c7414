"""Acquisition with fixed taps, bit-exact boundaries and output SNR."""

import pyuvm

from zmdv import channel, framing

from .bench import METRO, TopTest

SEED_QPSK_METRO = 1101
SEED_16QAM_METRO = 1601

class AcquireBase(TopTest):
    CLOCKS = 9 * 2048 * 3
    RUN_FRAMES = 2

    async def body(self):
        bench = self.bench
        await bench.acquire(frames=4)
        await bench.run_frames(self.RUN_FRAMES + 0.2)
        worst = bench.check_decoder(min_frames=self.RUN_FRAMES - 1)
        bench.report_snr()
        bench.check_boundaries()
        assert worst <= self.MAX_BER, f"BER {worst:.2e} above {self.MAX_BER:.2e}"


@pyuvm.test()
class AcquireQpsk(AcquireBase):
    """Reset to lock in QPSK at 20 dB with CD bank and taps loaded over APB."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_QPSK_METRO
    FORMAT = framing.QPSK
    MAX_BER = 1e-4


@pyuvm.test()
class Acquire16qam(AcquireBase):
    """Reset to lock in 16QAM at 22 dB with CD bank and taps loaded over APB."""

    CHANNEL = channel.ChannelConfig(snr_db=22.0, **METRO)
    SEED = SEED_16QAM_METRO
    FORMAT = framing.QAM16
    MAX_BER = 1e-4
