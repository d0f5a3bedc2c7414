"""Stated targets at P=8: accuracy, acquisition over seeded channels and cycle slips."""

import dataclasses

import numpy as np
import pyuvm

from zmdv import channel, framing, regs

from .bench import TopTest

SEED_ACCURACY = 8101
SEEDS_ACQUISITION = tuple(8200 + k for k in range(20))
SEED_SLIPS = 8301
SLIP_SYMBOLS = 1_000_000

ACCURACY = channel.ChannelConfig(
    snr_db=18.0,
    linewidth_ts=2e-5,
    freq_offset=0.08,
    cd_ps_nm=1000.0,
    dgd=0.25,
    jones_theta=0.4,
    jones_phi=0.2,
    sop_rate=channel.ChannelConfig.sop_rate_from_rad_s(1e6),
)


@pyuvm.test()
class AccuracyTarget(TopTest):
    """16QAM at 18 dB: output SNR within 0.4 dB of the float model and 1.2 dB of the channel."""

    CHANNEL = ACCURACY
    SEED = SEED_ACCURACY
    FORMAT = framing.QAM16
    CLOCKS = 12 * 2048 * 3
    PROBE = False

    async def body(self):
        bench = self.bench
        await bench.check_id()
        await bench.park()
        await bench.load_cd_bank(1)
        await bench.commit({regs.REG_SH_CD_BANK: 1, regs.REG_SH_FORMAT: self.FORMAT}, ahead=2)
        await bench.enable(adapt=True)
        await bench.wait_lock(frames=4)
        await bench.run_frames(2.2)
        dut_snr = bench.output_snr()

        # The float model has no polarization tracker, so its bound is taken on the
        # same channel without SOP rotation, with taps computed from the channel.
        ref_snr = bench.float_reference(4, dataclasses.replace(bench.cfg, sop_rate=0.0))
        bench.log(f"output SNR X/Y: DUT {dut_snr}, float model {ref_snr}, channel {bench.cfg.snr_db} dB")
        assert dut_snr is not None, "no whole superframe at the cpr output"
        assert np.all(dut_snr >= ref_snr - 0.4), "more than 0.4 dB below the float model"
        assert np.all(dut_snr >= bench.cfg.snr_db - 1.2), "more than 1.2 dB below the channel SNR"


class SeededAcquisition(TopTest):
    """One of the 20 seeded channels for the acquisition target, locking with adaptation on."""

    FORMAT = framing.QAM16
    CLOCKS = 8 * 2048 * 3
    PROBE = False

    async def body(self):
        bench = self.bench
        await bench.check_id()
        await bench.park()
        await bench.load_cd_bank(1)
        await bench.commit({regs.REG_SH_CD_BANK: 1, regs.REG_SH_FORMAT: self.FORMAT}, ahead=2)
        await bench.enable(adapt=True)
        await bench.wait_lock(frames=4)


def seeded_channel(seed):
    rng = np.random.default_rng(seed)
    return channel.ChannelConfig(
        snr_db=18.0,
        linewidth_ts=2e-5,
        freq_offset=float(rng.uniform(-0.2, 0.2)),
        cd_ps_nm=float(rng.uniform(-700.0, 700.0)),
        dgd=float(rng.uniform(0.0, 0.25)),
        jones_theta=float(rng.uniform(0.0, np.pi)),
        jones_phi=float(rng.uniform(0.0, 2 * np.pi)),
        clock_ppm=float(rng.uniform(-50.0, 50.0)),
    )


for _seed in SEEDS_ACQUISITION:
    _name = f"AcquireSeed{_seed}"
    globals()[_name] = pyuvm.test()(
        type(_name, (SeededAcquisition,), {"CHANNEL": seeded_channel(_seed), "SEED": _seed})
    )


@pyuvm.test()
class CycleSlips(TopTest):
    """No uncorrected cycle slip in 10^6 symbols per polarization at 16 dB."""

    CHANNEL = dataclasses.replace(ACCURACY, snr_db=16.0)
    SEED = SEED_SLIPS
    FORMAT = framing.QAM16
    CLOCKS = 2 * (SLIP_SYMBOLS // 8 + 6 * 2048) * 3
    PROBE = False

    async def body(self):
        bench = self.bench
        await bench.check_id()
        await bench.park()
        await bench.load_cd_bank(1)
        await bench.commit({regs.REG_SH_CD_BANK: 1, regs.REG_SH_FORMAT: self.FORMAT}, ahead=2)
        await bench.enable(adapt=True)
        await bench.wait_lock(frames=4)
        await bench.run_frames(SLIP_SYMBOLS / framing.SF_LEN + 1.2)
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        restarts = cause >> 16
        bench.check_decoder(min_frames=int(SLIP_SYMBOLS / framing.SF_LEN))
        worst = self.worst_block_error()
        bench.log(f"{restarts} restarts, worst data block symbol error ratio {worst:.3f}")
        assert worst < 0.25, "a block with a rotated constellation left the receiver"

    def worst_block_error(self):
        """Largest fraction of wrong hard decisions in any 63-symbol data block."""
        bench = self.bench
        worst = 0.0
        for index, frame in enumerate(bench.decoder.frames):
            if frame["beats"] != bench.beats_per_frame:
                continue
            sent, _ = bench.decoder.compare(bench.link.optical.frames, index)
            llrs = bench.decoder.frame_llrs(index)
            nbits = framing.bits_per_symbol(frame["format"])
            hard = (llrs[:, :, :nbits] < 0).astype(np.uint8)
            truth = bench.link.optical.frames[sent].bits[:, :, :nbits]
            wrong = np.any(hard != truth, axis=2)
            blocks = wrong[:, framing.TRN_LEN:].reshape(2, -1, framing.BLK_LEN)[:, :, 1:]
            worst = max(worst, float(blocks.mean(axis=2).max()))
        return worst
