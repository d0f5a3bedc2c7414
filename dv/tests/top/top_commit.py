"""Format change committed under traffic."""

import pyuvm

from zmdv import channel, framing, regs

from .bench import FORMAT_UNITS, METRO, TopTest

SEED_FORMAT_CHANGE = 3301


@pyuvm.test()
class FormatChangeUnderTraffic(TopTest):
    """QPSK to 16QAM at 22 dB; the change takes effect on symbol 0 of the programmed superframe."""

    CHANNEL = channel.ChannelConfig(snr_db=22.0, **METRO)
    SEED = SEED_FORMAT_CHANGE
    FORMAT = framing.QPSK
    CLOCKS = 12 * 2048 * 3
    PROBE_UNITS = FORMAT_UNITS

    async def body(self):
        bench = self.bench
        await bench.acquire(frames=4)
        await bench.run_frames(1.2)

        # find which sent superframe the receiver counts as which index
        offset = bench.counter_offset()
        bench.log(f"receiver superframe index = sent index + {offset}")

        # schedule the sender beyond what the channel has already generated
        sent_target = len(bench.link.optical.frames) + 1
        dut_target = (sent_target + offset) & 0xFFFF
        bench.link.tx.set_format_from(sent_target, framing.QAM16)
        current = await bench.frame_index()
        ahead = (dut_target - current) & 0xFFFF
        assert 0 < ahead < 8, f"target superframe {dut_target} is {ahead} ahead of {current}"
        applied = await bench.commit({regs.REG_SH_FORMAT: framing.QAM16}, target=dut_target, limit_frames=ahead + 3)
        assert applied == dut_target, f"commit applied on superframe {applied}, programmed {dut_target}"
        status = await bench.apb.read_ok(regs.REG_COMMIT_STATUS)
        assert not status & (regs.COMMIT_DEFERRED | regs.COMMIT_OFFBOUND | regs.COMMIT_UNLOCKED), \
            f"commit deferred, off its boundary or applied unlocked, status 0x{status:08x}"
        await bench.run_frames(2.2)

        # the first 16QAM output superframe is the programmed one, and nothing is lost
        formats = [(k, f["format"]) for k, f in enumerate(bench.decoder.frames)]
        first = next((k for k, fmt in formats if fmt == framing.QAM16), None)
        assert first is not None, "no 16QAM superframe on the output"
        sent, ber = bench.decoder.compare(bench.link.optical.frames, first)
        bench.log(f"first 16QAM output superframe {first} is sent superframe {sent} (programmed {sent_target}), BER {ber:.2e}")
        assert sent == sent_target, f"format changed on sent superframe {sent}, programmed {sent_target}"
        bench.check_decoder(min_frames=3, max_ber=0.0)
        value, _ = await bench.status()
        assert value & regs.STATUS_LOCKED, "lock lost across the format change"
        bench.check_boundaries()
