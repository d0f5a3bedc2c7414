"""Commit tokens through the whole chain, checked by the bound token checker."""

import pyuvm

from zmdv import channel, env, framing, regs

from .bench import METRO, TopTest

SEED_TOKEN = 4401
COMMITS = 3


@pyuvm.test()
class TokenThroughChain(TopTest):
    """Three commits with random gaps in adc_valid, with no lock needed.

    zm_token_chk asserts that each token leaves every unit on the beat it
    entered with, so this test fails on an assertion if one does not.
    """

    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_TOKEN
    FORMAT = framing.QPSK
    CLOCKS = 12 * 2048 * COMMITS
    PROBE = False

    def make_gaps(self):
        return env.GapPlan(rate=0.05, seed=SEED_TOKEN)

    async def body(self):
        bench = self.bench
        await bench.run_frames(0.5)
        formats = [framing.QAM16, framing.QPSK, framing.QAM16]
        for index, fmt in enumerate(formats[:COMMITS]):
            applied = await bench.commit({regs.REG_SH_FORMAT: fmt}, ahead=1, limit_frames=4)
            status = await bench.apb.read_ok(regs.REG_COMMIT_STATUS)
            bench.log(f"commit {index} applied on superframe {applied}, status 0x{status:08x}")
            assert status & regs.COMMIT_DONE, f"commit {index} not done"
