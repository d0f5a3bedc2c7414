"""Floating-point reference receiver."""

from dataclasses import dataclass

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import coeffs, framing


@dataclass
class RxConfig:
    """Receiver settings of the float model."""

    p: int = 8
    ntaps: int = 15
    nphases: int = 32
    fmt: int = framing.QPSK
    skew: tuple = (0, 0, 0, 0)
    cd_ps_nm: float = 0.0
    cd_band: float = 0.62
    stat_weight: float = 1.0 / 64
    tr_kp: float = 0.05
    tr_ki: float = 5e-5
    tr_window: float = 4.0
    tr_enable: bool = True
    taps: np.ndarray = None
    cma_mu: float = 1e-3
    adapt_after: int = 64
    rde_after: int = None
    bps_half_window: int = 8
    foe_kp: float = 0.3
    foe_ki: float = 0.02
    seed_x: int = framing.SEED_X
    seed_y: int = framing.SEED_Y


class Ingress:
    """Deskew, DC removal, Gram-Schmidt orthogonalization and AGC per beat."""

    MAX_SKEW = 16

    def __init__(self, cfg):
        self.cfg = cfg
        self.history = np.zeros((4, self.MAX_SKEW))
        self.dc = None
        self.moments = None
        self.power = None
        self.beats = 0

    def process(self, beat):
        x = np.concatenate([self.history, beat.astype(float)], axis=1)
        self.history = x[:, -self.MAX_SKEW:]
        width = beat.shape[1]
        lanes = np.stack(
            [x[k, self.MAX_SKEW - d: self.MAX_SKEW - d + width] for k, d in enumerate(self.cfg.skew)]
        )
        self.beats += 1
        weight = max(self.cfg.stat_weight, 1.0 / self.beats)

        # remove DC
        mean = lanes.mean(axis=1)
        self.dc = mean if self.dc is None else self.dc + weight * (mean - self.dc)
        lanes = lanes - self.dc[:, None]

        # orthogonalize Q against I
        i_lane, q_lane = lanes[0::2], lanes[1::2]
        moments = np.stack(
            [np.mean(i_lane**2, axis=1), np.mean(i_lane * q_lane, axis=1), np.mean(q_lane**2, axis=1)]
        )
        self.moments = moments if self.moments is None else self.moments + weight * (moments - self.moments)
        ii = np.maximum(self.moments[0], 1e-9)
        iq = self.moments[1]
        qq_perp = np.maximum(self.moments[2] - iq**2 / ii, 1e-9)
        q_perp = q_lane - (iq / ii)[:, None] * i_lane
        z = i_lane / np.sqrt(ii)[:, None] + 1j * q_perp / np.sqrt(qq_perp)[:, None]

        # set unit power per polarization
        power = np.mean(np.abs(z) ** 2, axis=1)
        self.power = power if self.power is None else self.power + weight * (power - self.power)
        return z / np.sqrt(np.maximum(self.power, 1e-12))[:, None]


class CdEqualizer:
    """Overlap-save CD compensation, 4P points with half overlap."""

    def __init__(self, cfg):
        self.coefficients = coeffs.cd_coefficients(cfg.cd_ps_nm, cfg.p, cfg.cd_band)
        self.previous = np.zeros((2, 2 * cfg.p), dtype=complex)

    def process(self, z):
        block = np.concatenate([self.previous, z], axis=1)
        self.previous = z
        out = np.fft.ifft(np.fft.fft(block, axis=1) * self.coefficients[None, :], axis=1)
        return out[:, z.shape[1]:]


class TimingRecovery:
    """Cubic Farrow interpolator steered by a Godard detector and a PI loop."""

    def __init__(self, cfg, synth=None):
        self.cfg = cfg
        self.synth = synth
        n = 2 * cfg.p
        self.history = np.zeros((2, 3 * n), dtype=complex)
        self.phase = 0.0
        self.integral = 0.0
        self.slips = 0
        self.errors = []
        self.previous = np.zeros((2, n), dtype=complex)
        self.window = 0.5 - 0.5 * np.cos(2 * np.pi * np.arange(2 * n) / (2 * n))

    @staticmethod
    def cubic(samples, base, frac):
        """Lagrange cubic through samples base-1 .. base+2."""
        s0, s1, s2, s3 = (samples[:, base + k] for k in (-1, 0, 1, 2))
        f = frac[None, :]
        c0 = -f * (f - 1) * (f - 2) / 6
        c1 = (f + 1) * (f - 1) * (f - 2) / 2
        c2 = -(f + 1) * f * (f - 2) / 2
        c3 = (f + 1) * f * (f - 1) / 6
        return c0 * s0 + c1 * s1 + c2 * s2 + c3 * s3

    def process(self, z):
        n = z.shape[1]
        self.history = np.concatenate([self.history[:, n:], z], axis=1)
        if not self.cfg.tr_enable:
            return self.history[:, n: 2 * n].copy(), False
        position = n + np.arange(n) + self.phase
        base = np.floor(position).astype(np.int64)
        y = self.cubic(self.history, base, position - base)

        # detect at the band edge over two beats, windowed to avoid block bias
        pair = np.concatenate([self.previous, y], axis=1) * self.window[None, :]
        self.previous = y
        spectrum = np.fft.fft(pair, axis=1)
        edge = np.sum(spectrum[:, :n] * np.conj(spectrum[:, n:]))
        error = np.imag(edge) / max(np.sum(np.abs(spectrum) ** 2), 1e-12)
        self.errors.append(error)

        # steer the phase and the synthesizer
        self.phase -= self.cfg.tr_kp * error
        self.integral += self.cfg.tr_ki * error
        if self.synth is not None:
            self.synth.force(self.integral * 1e6 / n)
        else:
            self.phase += self.integral
        slip = False
        if abs(self.phase) > self.cfg.tr_window:
            self.phase -= 2.0 * np.sign(self.phase)
            self.slips += 1
            slip = True
        return y, slip


class Mimo:
    """2x2 T/2 butterfly FIR, fixed or blindly adapted."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.ntaps = cfg.ntaps
        self.history = np.zeros((2, cfg.ntaps - 1), dtype=complex)
        self.adaptive = cfg.taps is None
        if self.adaptive:
            self.taps = np.zeros((2, 2, cfg.ntaps), dtype=complex)
            # start on the tap that meets the symbol instants (even samples)
            centre = (cfg.ntaps - 1) // 2
            centre -= centre % 2
            self.taps[0, 0, centre] = 1.0
            self.taps[1, 1, centre] = 1.0
        else:
            self.taps = np.array(cfg.taps, dtype=complex)
        self.beats = 0
        points = framing.constellation(cfg.fmt)
        self.radius2 = np.mean(np.abs(points) ** 4) / np.mean(np.abs(points) ** 2)
        self.rings = np.unique(np.round(np.abs(points), 9))

    def process(self, z):
        buffer = np.concatenate([self.history, z], axis=1)
        self.history = buffer[:, z.shape[1]:]
        regressor = sliding_window_view(buffer, self.ntaps, axis=1)[:, 0: z.shape[1]: 2, ::-1]
        y = np.einsum("oin,ikn->ok", self.taps, regressor)
        if self.adaptive and self.beats >= self.cfg.adapt_after:
            self._adapt(y, regressor)
        self.beats += 1
        return y

    def _adapt(self, y, regressor):
        cfg = self.cfg
        rde = cfg.rde_after is not None and self.beats >= cfg.rde_after and cfg.fmt == framing.QAM16
        if rde:
            magnitude = np.abs(y)
            ring = self.rings[np.argmin(np.abs(magnitude[..., None] - self.rings), axis=-1)]
            error = y * (magnitude**2 - ring**2)
        else:
            error = y * (np.abs(y) ** 2 - self.radius2)
        gradient = np.einsum("ok,ikn->oin", error, np.conj(regressor)) / y.shape[1]
        self.taps -= cfg.cma_mu * gradient


def receive_samples(link, cfg, beats):
    """Run the sample-domain stages and the equalizer over beats ADC beats.

    Returns the equalizer output (2 x beats*P) and the timing slips.
    """
    ingress = Ingress(cfg)
    cdeq = CdEqualizer(cfg)
    timing = TimingRecovery(cfg, link.adc.synth)
    mimo = Mimo(cfg)
    out = np.empty((2, beats * cfg.p), dtype=complex)
    slips = []
    for b in range(beats):
        z = ingress.process(link.beat(cfg.p))
        z = cdeq.process(z)
        z, slip = timing.process(z)
        if slip:
            slips.append(b)
        out[:, b * cfg.p: (b + 1) * cfg.p] = mimo.process(z)
    return out, slips, timing, mimo


def differential(x):
    return x[..., 1:] * np.conj(x[..., :-1])


def frame_search(symbols, cfg, search_len=None):
    """Find superframe start, polarization swap and correlation sum on the training.

    Returns (offset, swap, corr) with corr the complex sum of the matching
    reference differential, whose angle is 2 pi times the frequency offset.
    """
    ref = np.stack(
        [framing.reference_symbols(cfg.seed_x, framing.QPSK)[: framing.TRN_LEN],
         framing.reference_symbols(cfg.seed_y, framing.QPSK)[: framing.TRN_LEN]]
    )
    ref_diff = differential(ref)
    data = symbols if search_len is None else symbols[:, :search_len]
    rx_diff = differential(data)
    best = (-1.0, 0, False, 0j)
    for swap in (False, True):
        total = 0
        for pol in range(2):
            r = ref_diff[pol ^ int(swap)]
            total = total + np.correlate(rx_diff[pol], r, mode="valid")
        scale = np.sqrt(np.convolve(np.abs(rx_diff[0]) ** 2 + np.abs(rx_diff[1]) ** 2,
                                    np.ones(r.size), mode="valid")) + 1e-12
        metric = np.abs(total) / scale
        index = int(np.argmax(metric))
        if metric[index] > best[0]:
            best = (metric[index], index, swap, total[index])
    return best[1], best[2], best[3]


def reference_frame(cfg):
    """Training and pilot symbols of one superframe, zero at data positions."""
    refs = np.zeros((2, framing.SF_LEN), dtype=complex)
    for pol, seed in enumerate((cfg.seed_x, cfg.seed_y)):
        refs[pol, framing.REF_POS] = framing.reference_symbols(seed, cfg.fmt)
    return refs


def carrier_recovery(symbols, cfg, freq, refs, kind):
    """Derotate by the coarse estimate, run the pilot fine loop and the phase search."""
    n = symbols.shape[1]
    index = np.arange(n)
    out = symbols * np.exp(-2j * np.pi * freq * index)[None, :]

    # close the fine loop on each block's reference symbol
    phase = 0.0
    step = 0.0
    corrected = np.empty_like(out)
    for start in range(0, n, framing.BLK_LEN):
        stop = min(start + framing.BLK_LEN, n)
        local = np.arange(stop - start)
        rotation = np.exp(-1j * (phase + step * local))
        corrected[:, start:stop] = out[:, start:stop] * rotation[None, :]
        position = start
        if kind[position] != 2:
            error = np.angle(np.sum(corrected[:, position] * np.conj(refs[:, position])))
            step += cfg.foe_ki * error / framing.BLK_LEN
            phase += cfg.foe_kp * error
        phase += step * (stop - start)
    return blind_phase_search(corrected, cfg, refs, kind)


def blind_phase_search(x, cfg, refs, kind):
    """Blind phase search with reference-aided quadrant correction."""
    points = framing.constellation(cfg.fmt)
    angles = np.arange(cfg.nphases) * (np.pi / 2) / cfg.nphases
    out = np.empty_like(x)
    for pol in range(2):
        rotated = x[pol][:, None] * np.exp(-1j * angles)[None, :]
        decided = points[np.argmin(np.abs(rotated[..., None] - points), axis=-1)]
        distance = np.abs(rotated - decided) ** 2
        window = np.ones(2 * cfg.bps_half_window + 1)
        summed = np.apply_along_axis(lambda c: np.convolve(c, window, mode="same"), 0, distance)
        best = angles[np.argmin(summed, axis=1)]
        # unwrap quarter turns
        unwrapped = np.unwrap(best * 4) / 4
        y = x[pol] * np.exp(-1j * unwrapped)
        # correct the quadrant from the latest reference
        quadrant = np.zeros(y.size)
        current = 0.0
        for position in range(y.size):
            if kind[position] != 2:
                current = np.round(np.angle(y[position] * np.conj(refs[pol, position])) / (np.pi / 2))
            quadrant[position] = current
        out[pol] = y * np.exp(-1j * quadrant * np.pi / 2)
    return out


@dataclass
class RxResult:
    symbols: np.ndarray
    sent: np.ndarray
    kind: np.ndarray
    snr_db: np.ndarray
    ber: float
    offset: int
    swap: bool
    freq: float
    slips: list


def measure(link, cfg, beats, skip_frames=1):
    """Receive beats beats and compare the frames after skip_frames with what was sent."""
    equalized, slips, _, _ = receive_samples(link, cfg, beats)
    sf = framing.SF_LEN
    settled = (skip_frames - 1) * sf
    offset, swap, corr = frame_search(equalized[:, settled:], cfg, search_len=sf + framing.TRN_LEN + 1)
    freq = np.angle(corr) / (2 * np.pi)
    if swap:
        equalized = equalized[::-1]
    start = settled + offset
    nframes = (equalized.shape[1] - start) // sf
    if nframes < 2:
        raise ValueError("record too short for a settling superframe and one whole superframe")
    rx = equalized[:, start: start + nframes * sf]

    # run the carrier loops from the frame that was found, measure after it
    kind = np.tile(framing.KIND, nframes)
    refs = np.tile(reference_frame(cfg), (1, nframes))
    symbols = carrier_recovery(rx, cfg, freq, refs, kind)[:, sf:]
    kind = kind[sf:]
    sent, first = _find_sent(link, symbols)
    sent = sent[:, : symbols.shape[1]]
    data = kind == 2
    error = symbols[:, data] - sent[:, data]
    snr = 10 * np.log10(np.mean(np.abs(sent[:, data]) ** 2, axis=1) / np.mean(np.abs(error) ** 2, axis=1))
    decided = framing.slice_bits(symbols[:, data].ravel(), cfg.fmt)
    truth = framing.slice_bits(sent[:, data].ravel(), cfg.fmt)
    ber = float(np.mean(decided != truth))
    return RxResult(symbols, sent, kind, snr, ber, offset, swap, freq, slips)


def _find_sent(link, symbols):
    """Transmitted symbols of the frames that line up with the received record."""
    sent = np.concatenate([f.symbols for f in link.optical.frames], axis=1)
    sf = framing.SF_LEN
    probe = symbols[0, framing.TRN_LEN + 1: framing.TRN_LEN + 1 + 2048]
    best, first = -1.0, 0
    for frame in range(len(link.optical.frames)):
        candidate = sent[0, frame * sf + framing.TRN_LEN + 1: frame * sf + framing.TRN_LEN + 1 + 2048]
        if candidate.size < probe.size:
            break
        score = abs(np.vdot(candidate, probe))
        if score > best:
            best, first = score, frame
    return sent[:, first * sf:], first
