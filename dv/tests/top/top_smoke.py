"""Smoke test of the P=64 build: acquisition and a short bit-exact run."""

import pyuvm

from zmdv import channel, framing

from .bench import METRO, TopTest

SEED_SMOKE = 6401


@pyuvm.test()
class SmokeAcquire(TopTest):
    """Reset to lock in QPSK at 20 dB and one superframe checked bit for bit."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_SMOKE
    FORMAT = framing.QPSK
    CLOCKS = 14 * 256 * 4

    async def body(self):
        bench = self.bench
        await bench.acquire(frames=8)
        await bench.run_frames(1.2)
        bench.check_decoder(min_frames=1, max_ber=1e-4)
        bench.report_snr()
        bench.check_boundaries()
