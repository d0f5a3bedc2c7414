"""Transmitter, channel, synthesizer and float receiver against direct NumPy computations."""

import dataclasses

import numpy as np
import pytest

from zmdv import channel, coeffs, float_rx, framing, regs
from zmdv.model import frame as model_frame
from zmdv.synth import SynthModel, word_to_ppm

SEED_CHANNEL = 7001


def rrc_matched(length=129):
    freq = np.fft.fftfreq(4096, d=0.5)
    impulse = np.roll(np.fft.ifft(channel.rrc_response(freq, 0.2)), length // 2)[:length].real
    return impulse / np.sqrt(np.sum(impulse**2) / 2)


def matched_symbols(link, beats, p=8):
    """Matched-filter output at the symbol instants of the first sent superframes."""
    samples = np.concatenate([link.beat(p) for _ in range(beats)], axis=1).astype(float) / link.adc.scale
    fields = samples[0::2] + 1j * samples[1::2]
    taps = rrc_matched()
    delay = link.optical.delay - int(link.adc.time - 2 * p * beats)
    out = []
    for pol in range(2):
        filtered = np.convolve(fields[pol], taps)[taps.size // 2:]
        out.append(filtered[delay::2] / 2)
    return np.array(out)


def test_lfsr_recurrence_and_seed():
    bits = framing.lfsr_bits(framing.SEED_X, 700)
    print("first LFSR bits:", "".join(map(str, bits[:32])))
    seed_bits = [(framing.SEED_X >> (22 - k)) & 1 for k in range(23)]
    assert list(bits[:23]) == seed_bits
    n = np.arange(23, 700)
    assert np.array_equal(bits[n], bits[n - 23] ^ bits[n - 18])


def test_lfsr_matches_model_and_header():
    assert framing.SEED_X == regs.SEED_X and framing.SEED_Y == regs.SEED_Y
    for seed in (framing.SEED_X, framing.SEED_Y, 1):
        assert np.array_equal(framing.lfsr_bits(seed, 638), model_frame.lfsr_bits(seed, 638))


def test_gray_maps():
    bits = np.array([[b >> 3 & 1, b >> 2 & 1, b >> 1 & 1, b & 1] for b in range(16)], dtype=np.uint8)
    symbols = framing.map_bits(bits, framing.QAM16) * np.sqrt(10)
    levels = {(0, 0): 3, (0, 1): 1, (1, 1): -1, (1, 0): -3}
    for row, symbol in zip(bits, symbols):
        assert symbol.real == levels[(row[0], row[1])]
        assert symbol.imag == levels[(row[2], row[3])]
    assert np.isclose(np.mean(np.abs(symbols / np.sqrt(10)) ** 2), 1.0)
    assert np.array_equal(framing.slice_bits(framing.map_bits(bits, framing.QAM16), framing.QAM16), bits)
    qpsk_bits = bits[:4, 2:]
    qpsk = framing.map_bits(qpsk_bits, framing.QPSK) * np.sqrt(2)
    assert np.array_equal(np.sign(qpsk.real), 1 - 2.0 * qpsk_bits[:, 0])
    assert np.array_equal(np.sign(qpsk.imag), 1 - 2.0 * qpsk_bits[:, 1])


@pytest.mark.parametrize("fmt", [framing.QPSK, framing.QAM16])
def test_maxlog_signs_follow_decisions(fmt):
    rng = np.random.default_rng(SEED_CHANNEL)
    points = framing.constellation(fmt)
    rx = rng.choice(points, 2000) + 0.05 * (rng.standard_normal(2000) + 1j * rng.standard_normal(2000))
    llr = framing.maxlog_llr(rx, fmt, 0.01)
    assert np.array_equal((llr < 0).astype(np.uint8), framing.slice_bits(rx, fmt))


@pytest.mark.parametrize("fmt", [framing.QPSK, framing.QAM16])
def test_superframe_layout(fmt):
    frame = framing.Superframe(0, fmt, np.random.default_rng(SEED_CHANNEL))
    assert framing.TRN_POS.size == 64 and framing.PILOT_POS.size == 255
    assert framing.DATA_POS.size == framing.SF_LEN - 64 - 255
    assert np.array_equal(framing.PILOT_POS, 64 + 64 * np.arange(255))
    outer = 3 / np.sqrt(10) if fmt == framing.QAM16 else 1 / np.sqrt(2)
    refs = frame.symbols[:, framing.REF_POS]
    assert np.allclose(np.abs(refs.real), outer) and np.allclose(np.abs(refs.imag), outer)
    signs = model_frame.reference_signs(framing.SEED_X)[0][framing.REF_POS]
    assert np.array_equal(refs[0].real < 0, signs[:, 0] == 1)
    assert np.array_equal(refs[0].imag < 0, signs[:, 1] == 1)
    power = np.mean(np.abs(frame.symbols[:, framing.DATA_POS]) ** 2)
    print(f"format {fmt}: data power {power:.4f}")
    assert abs(power - 1.0) < 0.03
    nbits = framing.bits_per_symbol(fmt)
    remapped = framing.map_bits(frame.bits[0, framing.DATA_POS, :nbits], fmt)
    assert np.allclose(remapped, frame.symbols[0, framing.DATA_POS])


def test_pack_order():
    samples = np.arange(-8, 8, dtype=np.int8)
    word = channel.pack_lane(samples)
    assert word & 0xFF == int(samples[0]) & 0xFF
    assert (word >> 8 * 15) & 0xFF == int(samples[15]) & 0xFF
    assert np.array_equal(channel.unpack_bus(word, 16, 8), samples)
    assert np.array_equal(channel.unpack_lane(word, 16), samples)


def test_awgn_sets_the_snr():
    link = channel.Link(channel.ChannelConfig(snr_db=18.0, adc_rms=40.0), SEED_CHANNEL)
    rx = matched_symbols(link, 2 * 2048)
    sent = link.optical.frames[0].symbols
    error = rx[:, 1000:16000] - sent[:, 1000:16000]
    snr = 10 * np.log10(1.0 / np.mean(np.abs(error) ** 2, axis=1))
    print("matched-filter SNR at 18 dB:", snr)
    assert np.all(np.abs(snr - 18.0) < 0.3)


def test_frequency_offset_rotates_symbols():
    offset = 0.031
    link = channel.Link(channel.ChannelConfig(freq_offset=offset), SEED_CHANNEL)
    rx = matched_symbols(link, 2048)
    sent = link.optical.frames[0].symbols
    ratio = rx[0, 2000:12000] / sent[0, 2000:12000]
    step = np.angle(np.mean(ratio[1:] * np.conj(ratio[:-1]))) / (2 * np.pi)
    print(f"measured rotation {step:.5f} cycles per symbol, set {offset}")
    assert abs(step - offset) < 1e-4


def test_frequency_ramp_is_phase_continuous():
    ramp = (4000, 10000, -0.02)
    link = channel.Link(channel.ChannelConfig(freq_offset=0.02, freq_ramp=ramp), SEED_CHANNEL)
    rx = matched_symbols(link, 2048)
    sent = link.optical.frames[0].symbols
    ratio = rx[0, 1000:15000] / sent[0, 1000:15000]
    step = np.angle(ratio[1:] * np.conj(ratio[:-1])) / (2 * np.pi)
    symbol = np.arange(1000, 14999) + 0.5
    expected = np.interp(symbol, [ramp[0], ramp[1]], [0.02, ramp[2]])
    smooth = np.convolve(step - expected, np.ones(64) / 64, mode="valid")
    print(f"largest departure of the rotation from the ramp {np.max(np.abs(smooth)):.2e} cycles per symbol")
    assert np.max(np.abs(smooth)) < 1e-3
    assert np.max(np.abs(np.diff(np.unwrap(np.angle(ratio))))) < 0.5, "the carrier phase jumps"


def test_cd_is_undone_by_the_bank():
    cd = 700.0
    cfg = channel.ChannelConfig(cd_ps_nm=cd)
    p = 8
    freq = np.fft.fftfreq(4096, d=0.5)
    total = channel.rrc_response(freq, 0.2) * channel.cd_response(freq, cd)
    taps = coeffs.cd_fir(cd, 2 * p + 1, coeffs.signal_band(cfg))
    compensation = np.exp(-1j * np.pi * freq[:, None] * (np.arange(taps.size) - p)[None, :]) @ taps
    residual = total * compensation
    band = np.abs(freq) < 0.6
    error = np.sqrt(np.mean(np.abs(residual[band] - channel.rrc_response(freq[band], 0.2)) ** 2))
    print(f"CD {cd} ps/nm: in-band residual {error:.4f}")
    assert error < 0.02
    words, gain = coeffs.cd_bank(cfg, p)
    re = np.array([(w & 0xFFF) - ((w & 0x800) << 1) for w in words])
    im = np.array([((w >> 16) & 0xFFF) - (((w >> 16) & 0x800) << 1) for w in words])
    assert len(words) == 4 * p
    assert np.all(re**2 + im**2 <= 1024**2 + 2048), "coefficient above 1.0"
    assert 0.5 < gain <= 1.0


def test_skew_delays_one_lane():
    base = channel.Link(channel.ChannelConfig(), SEED_CHANNEL)
    skewed = channel.Link(channel.ChannelConfig(skew=(0.0, 16.0, 0.0, 0.0)), SEED_CHANNEL)
    a = np.concatenate([base.beat(8) for _ in range(200)], axis=1)
    b = np.concatenate([skewed.beat(8) for _ in range(200)], axis=1)
    shift = int(skewed.adc.time - base.adc.time)
    lag = 16 - shift
    assert np.array_equal(b[1, 100 + lag:2000 + lag], a[1, 100:2000])
    assert np.array_equal(b[0, 100 - shift:2000 - shift], a[0, 100:2000])


def test_clock_offset_and_synth():
    link = channel.Link(channel.ChannelConfig(clock_ppm=150.0), SEED_CHANNEL, synth=SynthModel(delay=3))
    assert np.isclose(link.adc.step(), 1.00015, atol=1e-9)
    synth = link.adc.synth
    word = round(150.0 / 200.0 * 32768)
    for clock in range(3):
        synth.clock(clock == 0, word)
        assert synth.ppm() == 0.0
    synth.clock(0, 0)
    assert abs(synth.ppm() - 150.0) < 0.01
    assert abs(link.adc.step() - 1.0) < 1e-7
    # check the word range: +/-200 ppm lies inside it and the rails sit at +/-400 ppm
    assert word_to_ppm(0x8000) == 200.0 and word_to_ppm(0x18000) == -200.0
    assert word_to_ppm(0xFFFF) < 400.0 and word_to_ppm(0x10000) == -400.0


def test_quantizer_saturates_and_zeroes():
    link = channel.Link(channel.ChannelConfig(), SEED_CHANNEL)
    link.adc.mode = "saturate"
    beat = link.beat(8)
    assert set(np.unique(beat)) <= {-128, 127}
    link.adc.mode = "zero"
    assert not np.any(link.beat(8))


def test_samples_do_not_depend_on_look_ahead():
    """Samples served from a pass computed ahead equal those of a pass made at each request."""
    cfg = channel.ChannelConfig(snr_db=20.0, clock_ppm=50.0, cd_ps_nm=500.0, freq_offset=0.05, linewidth_ts=2e-5,
                                skew=(0.0, 3.5, 0.0, -1.25), dc=(2.0, -1.0, 1.0, -2.0))
    links = [channel.Link(cfg, SEED_CHANNEL, synth=SynthModel(delay=64)) for _ in range(2)]
    rng = np.random.default_rng(SEED_CHANNEL)
    out = ([], [])
    recomputed = 0
    for clock in range(3000):
        valid, word = rng.random() < 0.02, int(rng.integers(-3000, 3000))
        for link, samples in zip(links, out):
            link.adc.synth.clock(valid, word)
            if clock % 8 == 0:
                if link is links[1]:
                    link.adc.ahead = None
                    recomputed += 1
                samples.append(link.beats(8, 8))
            if clock == 1000:
                link.adc.mode = "zero"
            elif clock == 1100:
                link.adc.mode = "saturate"
            elif clock == 1150:
                link.adc.mode = "signal"
            elif clock == 1500:
                link.adc.jump(7)
            elif clock == 2000:
                link.adc.time -= 3 * 16 * link.adc.step()
    print(f"{len(out[0])} requests, {recomputed} computed one at a time")
    assert links[0].adc.time == links[1].adc.time
    assert np.array_equal(np.concatenate(out[0]), np.concatenate(out[1]))


@pytest.mark.parametrize("fmt", [framing.QPSK, framing.QAM16])
def test_float_receiver_fixed_taps(fmt):
    cfg = channel.ChannelConfig(
        snr_db=18.0, cd_ps_nm=1000.0, freq_offset=0.08, linewidth_ts=2e-5, dgd=0.25, jones_theta=0.6,
        iq_gain_db=(0.5, -0.3), iq_phase_deg=(3.0, -2.0), dc=(3.0, -2.0, 1.0, 4.0),
    )
    link = channel.Link(cfg, SEED_CHANNEL, fmt, SynthModel(0))
    rx = float_rx.RxConfig(
        p=8, fmt=fmt, cd_ps_nm=cfg.cd_ps_nm, cd_band=coeffs.signal_band(cfg),
        taps=coeffs.mmse_taps(cfg, 15, cfg.snr_db, p=8),
    )
    result = float_rx.measure(link, rx, beats=4 * 2048, skip_frames=2)
    print(f"float receiver, format {fmt}: SNR {result.snr_db} dB, BER {result.ber:.2e}, "
          f"offset {result.freq:.4f} Rs, slips {result.slips}")
    assert np.all(result.snr_db > cfg.snr_db - 1.2)
    assert abs(result.freq - cfg.freq_offset) < 2e-3


ACCURACY_CHANNEL = channel.ChannelConfig(
    snr_db=18.0, cd_ps_nm=1000.0, freq_offset=0.08, linewidth_ts=2e-5, dgd=0.25, jones_theta=0.4,
    jones_phi=0.2, sop_rate=channel.ChannelConfig.sop_rate_from_rad_s(1e6),
)
# channel and seed of the top-level accuracy target
SEED_ACCURACY = 8101


def blind_float(cfg, fmt, seed, frames=6, skip=2, **settings):
    link = channel.Link(cfg, seed, fmt, SynthModel(0))
    rx = float_rx.RxConfig(p=8, fmt=fmt, cd_ps_nm=cfg.cd_ps_nm, cd_band=coeffs.signal_band(cfg), **settings)
    return float_rx.measure_blind(link, rx, beats=frames * 2048, skip_frames=skip)


def check_accuracy_bound(cfg, seed):
    result, blind, _ = blind_float(cfg, framing.QAM16, seed)
    print(f"float receiver, accuracy channel, seed {seed}: output SNR {np.round(result.snr_db, 2)} dB, "
          f"BER {result.ber:.2e}, tracking from superframe {blind.lock_symbol / framing.SF_LEN:.2f}, "
          f"offset {result.freq:.4f} Rs, swap {result.swap}, re-seeds {blind.reseeds}, slips {result.slips}")
    # the coarse estimate comes from the blind output, and the pilot loop pulls in the rest
    assert abs(result.freq - cfg.freq_offset) < 5e-3
    assert blind.lock_symbol < 4 * framing.SF_LEN, "the float receiver tracks within four superframes"
    assert np.all(result.snr_db > cfg.snr_db - 1.2), "float bound more than 1.2 dB below the channel"


def test_float_receiver_accuracy_channel():
    """The float accuracy bound: blind 16QAM on the channel and seed of the accuracy target."""
    check_accuracy_bound(ACCURACY_CHANNEL, SEED_ACCURACY)


def test_float_receiver_accuracy_channel_other_seed():
    check_accuracy_bound(dataclasses.replace(ACCURACY_CHANNEL, jones_theta=0.6, jones_phi=0.3), SEED_CHANNEL)


def test_float_receiver_blind_qpsk_sop():
    cfg = dataclasses.replace(ACCURACY_CHANNEL, snr_db=14.0)
    result, blind, _ = blind_float(cfg, framing.QPSK, SEED_CHANNEL + 1, frames=5, skip=1)
    print(f"float receiver, QPSK at 14 dB with SOP rotation: output SNR {result.snr_db} dB, BER {result.ber:.2e}")
    assert result.ber < 1e-3
    assert np.all(result.snr_db > cfg.snr_db - 1.2)


def test_float_receiver_recovers_a_singular_start():
    """Both outputs start on the X input: the float receiver re-seeds the Y row and tracks both."""
    cfg = dataclasses.replace(ACCURACY_CHANNEL, snr_db=16.0, sop_rate=0.0)
    taps = np.zeros((2, 2, 15), dtype=complex)
    taps[0, 0, 6] = taps[1, 0, 6] = 1.0
    link = channel.Link(cfg, SEED_CHANNEL + 2, framing.QPSK, SynthModel(0))
    rx = float_rx.RxConfig(p=8, fmt=framing.QPSK, cd_ps_nm=cfg.cd_ps_nm, cd_band=coeffs.signal_band(cfg))
    result, blind, _ = float_rx.measure_blind(link, rx, beats=9 * 2048, skip_frames=1, initial_taps=taps)
    print(f"float receiver, singular start: re-seeds {blind.reseeds}, Y shift {blind.yshift}, "
          f"SNR {result.snr_db} dB, BER {result.ber:.2e}")
    assert blind.reseeds >= 1
    assert result.ber < 1e-3
