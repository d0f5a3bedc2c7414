"""Bit-exact zm_mimo and zm_adapt models against the float receiver on the accuracy channel"""

import numpy as np
import pytest

from adapt import trajectory
from top.top_targets import ACCURACY_MARGIN_DB, SEEDS_ACCURACY_BUILD, build_accuracy_channel
from zmdv import channel, framing

ACCURACY_CHANNEL = channel.ChannelConfig(
    snr_db=18.0, cd_ps_nm=1000.0, freq_offset=0.08, linewidth_ts=2e-5, dgd=0.25, jones_theta=0.4,
    jones_phi=0.2, sop_rate=channel.ChannelConfig.sop_rate_from_rad_s(1e6),
)
SEED_ACCURACY = 8101
FRAMES = 5
# the model may trail the float output SNR by this much, as the accuracy target allows
SNR_MARGIN_DB = 0.4


def test_adapt_trajectory_accuracy_channel():
    run = trajectory.run(ACCURACY_CHANNEL, SEED_ACCURACY, framing.QAM16, FRAMES)
    assert run.model_tracking is not None, "the model equalizer never started decision-directed tracking"

    # bound the departure from one superframe after the model tracks
    settled = run.model_tracking + framing.SF_LEN // 8
    name, beat = trajectory.report(run, settled)
    print(f"first quantity off the float trajectory: {name} at beat {beat}")
    print(f"float tracking from beat {run.float_tracking}, model from beat {run.model_tracking}")
    print(f"output SNR X/Y: float {run.float_snr} dB, bit-exact equalizer {run.model_snr} dB")
    for quantity in trajectory.LIMITS:
        first, worst = run.departure(quantity, after=settled)
        assert first is None, f"{quantity} leaves the float trajectory at beat {first} (largest {worst:.3f})"
    assert run.model_snr is not None and run.float_snr is not None
    assert all(run.model_snr >= run.float_snr - SNR_MARGIN_DB), "output SNR more than 0.4 dB below the float"


# the default build: RDE after one superframe and the frame search after two, as in the float P = 64 case
P64 = {"p": 64, "ntaps": 15, "nphases": 32, "rde_after": 256, "search_after": 512}
P64_FRAMES = 8


@pytest.mark.parametrize("seed", SEEDS_ACCURACY_BUILD)
def test_adapt_trajectory_p64(seed):
    """The bit-exact models at P = 64, with the rate path and the low-pass start taps, on the accuracy channel."""
    cfg = build_accuracy_channel(seed)
    run = trajectory.run(cfg, seed, framing.QAM16, P64_FRAMES, skip_frames=2, **P64)
    assert run.model_tracking is not None, "the model equalizer never started decision-directed tracking"
    print(f"seed {seed} at P=64: output SNR X/Y float {run.float_snr} dB, bit-exact equalizer {run.model_snr} dB")
    assert run.model_snr is not None and run.float_snr is not None
    assert np.all(run.model_snr >= cfg.snr_db - ACCURACY_MARGIN_DB), \
        f"more than {ACCURACY_MARGIN_DB} dB below the channel SNR"
