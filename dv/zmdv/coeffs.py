"""CD coefficients and fixed MIMO taps computed from a known channel."""

import numpy as np

from . import channel


def cd_fir(cd_ps_nm, length, band=0.62, stop_weight=0.1, points=1024):
    """Least-squares CD inverse at T/2 spacing, delay length // 2.

    The fit is exact in the signal band and loosely all-pass outside it, so
    out-of-band noise is not amplified and the coefficients stay below 2.
    """
    freq = np.linspace(-1.0, 1.0, points, endpoint=False)
    weight = np.where(np.abs(freq) <= band, 1.0, stop_weight)
    delay = length // 2
    n = np.arange(length)
    basis = np.exp(-1j * np.pi * freq[:, None] * n[None, :])
    target = np.conj(channel.cd_response(freq, cd_ps_nm)) * np.exp(-1j * np.pi * freq * delay)
    taps, *_ = np.linalg.lstsq(basis * weight[:, None], target * weight, rcond=None)
    return taps


def signal_band(cfg):
    """Highest frequency in cycles per symbol that the received signal occupies."""
    return min(0.95, (1.0 + cfg.rolloff) / 2.0 + abs(cfg.freq_offset) + 0.02)


def cd_coefficients(cd_ps_nm, p, band=0.62):
    """4P frequency-domain coefficients of the overlap-save CD filter, unit gain.

    The inverse response is truncated to 2P + 1 taps, so the circular
    convolution of the 4P-point block with half overlap stays exact. The
    filter delay is P samples.
    """
    nfft = 4 * p
    taps = cd_fir(cd_ps_nm, 2 * p + 1, band)
    padded = np.zeros(nfft, dtype=complex)
    padded[: taps.size] = taps
    return np.fft.fft(padded)


def quantize(values, one, width):
    """Round to integers at scale one and saturate to width bits."""
    limit = (1 << (width - 1)) - 1
    re = np.clip(np.rint(np.real(values) * one), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.rint(np.imag(values) * one), -limit - 1, limit).astype(np.int64)
    return re, im


def pack_iq(re, im, width=12, im_lsb=16):
    """APB words with I in bits width-1:0 and Q from bit im_lsb."""
    mask = (1 << width) - 1
    return [int(r) & mask | ((int(i) & mask) << im_lsb) for r, i in zip(re, im)]


def equalizer_input_response(cfg, freq, p=None):
    """2x2 response [freq, out, in] from the symbols to the equalizer input at freq cycles per symbol.

    With p given, the CD is what the 2P + 1 tap overlap-save filter leaves,
    otherwise the CD is taken as fully removed.
    """
    # the carrier offset shifts the spectrum before cdeq and the equalizer see it
    shifted = freq - cfg.freq_offset
    if p is None:
        residual = channel.ChannelConfig(**{**cfg.__dict__, "cd_ps_nm": 0.0})
        return channel.channel_response(shifted, residual)
    taps = cd_fir(cfg.cd_ps_nm, 2 * p + 1, signal_band(cfg))
    n = np.arange(taps.size) - p
    compensation = np.exp(-1j * np.pi * freq[:, None] * n[None, :]) @ taps
    return channel.channel_response(shifted, cfg) * compensation[:, None, None]


def band_edge_delay(cfg, p=None, nfft=4096):
    """Advance in T/2 samples of the sampling phase where a band-edge timing detector settles."""
    freq = np.fft.fftfreq(nfft, d=0.5)
    response = equalizer_input_response(cfg, freq, p)
    half = nfft // 2
    edge = np.sum(response[:half] * np.conj(response[half:]))
    return -np.angle(edge) / np.pi


def effective_response(cfg, p=None, half_span=32, nfft=4096):
    """2x2 impulse response at T/2 from the symbols to the equalizer input.

    Index [out, in, m] with m = 0 at the symbol instant (middle of the array).
    With p given, the CD is what the 2P + 1 tap overlap-save filter leaves,
    otherwise the CD is taken as fully removed.
    """
    freq = np.fft.fftfreq(nfft, d=0.5)
    response = equalizer_input_response(cfg, freq, p)

    # move to the sampling phase where a band-edge timing detector settles
    delay = band_edge_delay(cfg, p, nfft)
    response = response * np.exp(1j * np.pi * freq * delay)[:, None, None]

    impulse = np.roll(np.fft.ifft(response, axis=0), half_span, axis=0)[: 2 * half_span + 1]
    fir = np.transpose(impulse, (1, 2, 0))
    return fir * np.sqrt(2.0 / np.sum(np.abs(fir[0]) ** 2))


def mmse_taps(cfg, ntaps, snr_db=None, parity=None, p=None, half_span=32):
    """Fixed 2x2 T/2 taps that best invert the channel after CD compensation.

    The equalizer forms y[k] = sum_n w[o, i, n] r_i[2k + c + parity - n], with
    c = (ntaps - 1) // 2, so the centre tap meets the symbol instant when
    parity is 0. The default parity puts the symbol instant on even input
    samples when the newest sample is the last of the beat. Returns w scaled for unit symbol amplitude at unit input
    power per polarization.
    """
    response = effective_response(cfg, p, half_span)
    centre = (ntaps - 1) // 2
    if parity is None:
        parity = centre % 2
    nsym = ntaps + 2 * half_span
    # regressor rows: r_i[2*k0 + centre + parity - n] for n in taps, as a function of symbols
    rows = np.zeros((2 * ntaps, 2 * nsym), dtype=complex)
    k0 = nsym // 2
    for inp in range(2):
        for n in range(ntaps):
            t = 2 * k0 + centre + parity - n
            for src in range(2):
                for k in range(nsym):
                    m = t - 2 * k + half_span
                    if 0 <= m < response.shape[2]:
                        rows[inp * ntaps + n, src * nsym + k] = response[inp, src, m]
    noise = 0.0 if snr_db is None else 2.0 / 10.0 ** (snr_db / 10.0)
    gram = rows @ rows.conj().T + noise * np.eye(2 * ntaps)
    taps = np.zeros((2, 2, ntaps), dtype=complex)
    for out in range(2):
        target = np.zeros(2 * nsym, dtype=complex)
        target[out * nsym + k0] = 1.0
        solution = np.linalg.solve(gram, rows @ target)
        weights = solution.conj()
        taps[out, 0] = weights[:ntaps]
        taps[out, 1] = weights[ntaps:]
    return taps


def cd_bank(cfg, p):
    """CD bank contents for the channel: APB words and the gain left in the signal.

    The set is scaled so that its largest magnitude is 1.0, as a legal bank
    must be, and the gain that this takes out is returned for the taps.
    """
    values = cd_coefficients(cfg.cd_ps_nm, p, signal_band(cfg))
    gain = 1.0 / max(1.0, float(np.max(np.abs(values))))
    re, im = quantize(values * gain, 1024, 12)
    return pack_iq(re, im, 12, 16), gain


def tap_set(cfg, p, ntaps, snr_db=None, parity=0, input_rms=512, cd_gain=1.0):
    """Fixed taps for the tap window: words indexed f * 32 + n and the float taps.

    Filters are hxx, hxy, hyx and hyy in that order. The taps are scaled from
    unit power per polarization at the equalizer input (input_rms per
    component, times cd_gain) to symbols at 1024 for unit amplitude.
    """
    taps = mmse_taps(cfg, ntaps, snr_db, parity, p)
    scale = 1024.0 / (input_rms * np.sqrt(2.0) * cd_gain)
    words = {}
    for f, (row, col) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
        re, im = quantize(taps[row, col] * scale, 16384, 16)
        for n, word in enumerate(pack_iq(re, im, 16, 16)):
            words[f * 32 + n] = word
    return words, taps
