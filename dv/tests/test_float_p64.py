"""Float receiver at the default build on the accuracy channel."""

import numpy as np
import pytest

from top.top_targets import (ACCURACY_MARGIN_DB, FLOAT_P64_FRAMES, FLOAT_P64_RDE_AFTER, FLOAT_P64_SEARCH_AFTER,
                             SEEDS_ACCURACY_BUILD, build_accuracy_channel)
from zmdv import channel, coeffs, float_rx, framing
from zmdv.synth import SynthModel

P = 64
FRAMES = FLOAT_P64_FRAMES
SKIP_FRAMES = 2
RDE_AFTER = FLOAT_P64_RDE_AFTER
SEARCH_AFTER = FLOAT_P64_SEARCH_AFTER

# reset taps above P = 8 for 15 and 7 taps, from the zm_adapt specification (Coefficients)
START_15 = (50, -178, 0, 670, -732, -1327, 4790, 9838, 4790, -1327, -732, 670, 0, -178, 50)
START_7 = (-784, -1421, 5130, 10534, 5130, -1421, -784)
# rows that a restart loads under an active count of 5, 3 and 1
START_5 = (-1297, 4682, 9614, 4682, -1297)
START_3 = (4042, 8300, 4042)
START_1 = (16384,)


@pytest.mark.parametrize("seed", SEEDS_ACCURACY_BUILD)
def test_float_accuracy_p64(seed):
    cfg = build_accuracy_channel(seed)
    link = channel.Link(cfg, seed, framing.QAM16, SynthModel(0))
    rx = float_rx.RxConfig(p=P, ntaps=15, nphases=32, fmt=framing.QAM16, cd_ps_nm=cfg.cd_ps_nm,
                           cd_band=coeffs.signal_band(cfg), rde_after=RDE_AFTER, search_after=SEARCH_AFTER)
    result, blind, _ = float_rx.measure_blind(link, rx, beats=FRAMES * framing.SF_LEN // P, skip_frames=SKIP_FRAMES)
    print(f"\nseed {seed} at P={P}: output SNR X/Y {result.snr_db[0]:.2f}/{result.snr_db[1]:.2f} dB, "
          f"BER {result.ber:.2e}, tracking from superframe {blind.lock_symbol / framing.SF_LEN:.2f}")
    assert result.ber < 1e-2, f"the float receiver lost track (BER {result.ber:.2e})"
    assert np.all(result.snr_db >= cfg.snr_db - ACCURACY_MARGIN_DB), \
        f"more than {ACCURACY_MARGIN_DB} dB below the channel SNR"


def test_start_taps():
    assert tuple(float_rx.start_taps(15)) == START_15
    assert tuple(float_rx.start_taps(7)) == START_7
    assert tuple(float_rx.start_taps(5)) == START_5
    assert tuple(float_rx.start_taps(3)) == START_3
    assert tuple(float_rx.start_taps(1)) == START_1


@pytest.mark.parametrize("p", (4, 8, 16, 64))
def test_rules_by_build(p):
    """Up to P = 8 the equalizer starts on the unit tap without the rate path, above it on the low-pass taps."""
    equalizer = float_rx.AdaptiveEqualizer(float_rx.RxConfig(p=p))
    nonzero = np.count_nonzero(equalizer.taps[0, 0])
    if p <= 8:
        assert nonzero == 1 and not equalizer.rot_rate
    else:
        assert nonzero > 1 and equalizer.rot_rate
    # the float start tap lies one tap before C, so the first tap of the table falls outside the filter
    assert np.isclose(equalizer.taps[0, 0].sum(), float_rx.RxConfig().start_tap, rtol=0.01)
    assert np.allclose(equalizer.taps[1, 1], equalizer.taps[0, 0])
