"""Gaps in adc_valid across the training, a pilot block and a commit."""

import pyuvm

from zmdv import channel, env, framing, regs

from .bench import METRO, TopTest

SEED_GAPS = 2201
TRAINING_MIDDLE = 32
PILOT_BLOCK = framing.TRN_LEN + 10 * framing.BLK_LEN
GAP_CLOCKS = 7


@pyuvm.test()
class GapsInTrainingPilotCommit(TopTest):
    """Random gaps plus forced gaps in the training, in a pilot block and on a commit token."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_GAPS
    FORMAT = framing.QPSK
    CLOCKS = 12 * 2048 * 3

    def make_gaps(self):
        return env.GapPlan(rate=0.05, seed=SEED_GAPS)

    def plan_frame_gaps(self, frame):
        bench = self.bench
        link = bench.link
        for symbol in (TRAINING_MIDDLE, PILOT_BLOCK, PILOT_BLOCK + 1):
            bench.gaps.add(link.beat_of_symbol(frame, symbol, bench.p), GAP_CLOCKS)

    async def body(self):
        bench = self.bench
        for frame in range(1, 10):
            self.plan_frame_gaps(frame)
        await bench.acquire(frames=5)
        await bench.run_frames(1)

        # switch to a reloaded bank 0 with gaps around the token beat
        await bench.load_cd_bank(0)
        offset = bench.counter_offset()
        target = (await bench.frame_index() + 2) & 0xFFFF
        token_beat = bench.link.beat_of_symbol((target - offset) & 0xFFFF, 0, bench.p)
        assert token_beat > bench.adc.beats + 64, "token beat too close to plan gaps around it"
        for beat in (token_beat - 1, token_beat, token_beat + 1):
            bench.gaps.add(beat, GAP_CLOCKS)
        await bench.commit({regs.REG_SH_CD_BANK: 0}, target=target, wait=False)
        bench.log(f"commit to superframe {target}, gaps around ADC beat {token_beat}")
        await bench.run_frames(3.2)
        status = await bench.apb.read_ok(regs.REG_COMMIT_STATUS)
        assert status & regs.COMMIT_DONE, f"commit not done, status 0x{status:08x}"
        value, _ = await bench.status()
        assert value & regs.STATUS_LOCKED, f"lock lost across the gaps, status 0x{value:08x}"
        bench.check_decoder(min_frames=3, max_ber=1e-4)
        bench.check_boundaries()
