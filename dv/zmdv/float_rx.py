"""Floating-point reference receiver."""

from collections import deque
from dataclasses import dataclass

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import coeffs, framing


@dataclass
class RxConfig:
    """Receiver settings of the float model.

    The ingress and adaptation defaults are the float images of the
    zm_ingress and zm_adapt reset settings at P = 8. The known_* options replace one loop of the blind receiver by the
    truth that the channel generator keeps, and the link must be built with
    keep_truth=True for known_carrier. known_timing moves the ADC sampling
    to the phase where the band-edge detector settles on the known channel
    and holds the interpolator at zero phase, with the loop and the
    synthesizer steering off. known_ingress removes the known DC and IQ
    imbalance and scales to the known signal power in place of the ingress
    estimates. known_carrier derotates by the true carrier phase in place of
    the coarse NCO, the fine loop and the phase search. known_fir loads the
    MMSE taps of the known channel, turns them with the true SOP rotation on
    every beat (unless known_polarization undoes it) and stops the FIR
    adaptation. known_polarization holds the rotation stage at the inverse
    of the true SOP rotation and the tracker at identity.
    """

    p: int = 8
    ntaps: int = 15
    nphases: int = 32
    fmt: int = framing.QPSK
    skew: tuple = (0, 0, 0, 0)
    cd_ps_nm: float = 0.0
    cd_band: float = 0.62
    # ingress DC_SHIFT and GSOP_SHIFT, and the full-step updates after reset
    dc_shift: int = 2
    gsop_shift: int = 2
    gsop_full_updates: int = 4
    ingress_exact_root: bool = False
    tr_kp: float = 0.05
    tr_ki: float = 5e-5
    tr_window: float = 4.0
    tr_enable: bool = True
    taps: np.ndarray = None
    # The steps are the reset shifts of zm_adapt (MU_CMA 6, MU_RDE 8, MU_DD 6, MU_TRK 6). The FIR steps are
    # halved, and the start tap is 1/sqrt(2), because the hardware regressors carry half the unit power.
    cma_mu: float = 2.0**-7
    rde_mu: float = 2.0**-9
    dd_mu: float = 2.0**-7
    trk_mu: float = 2.0**-6
    rot_mu: float = 2.0**-6
    start_tap: float = 2.0**-0.5
    leak: float = 0.0
    # Each loop update is used from this many output beats after the beat whose error it carries. These are
    # the zm_adapt loop latencies at P = 8 plus the zm_mimo stages from where the set is used to the output.
    blind_delay: int = 15 + 12
    trk_delay: int = 10 + 5
    rot_delay: int = 17 + 18
    dd_delay: int = 46 + 12
    adapt_lanes: tuple = None
    # Above P = 8 the rotation stage also steps by its summed past steps, scaled by 2^-rot_rate_shift, and the
    # FIR starts from the low-pass set of start_taps(). None takes the build's rule (P > 8), as zm_adapt does.
    # The sum takes each step rot_rate_blind_weight times until decisions take over the FIR, and once after.
    # rde_boost doubles the RDE step (None: above P = 8).
    rot_rate: bool = None
    rot_rate_shift: int = 6
    rot_rate_blind_weight: int = 2
    rde_boost: bool = None
    lowpass_start: bool = None
    adapt_after: int = 64
    rde_after: int = 1024
    search_after: int = 1024
    singular_ratio: float = 0.3
    bps_half_window: int = 8
    foe_kp: float = 0.3
    foe_ki: float = 0.02
    seed_x: int = framing.SEED_X
    seed_y: int = framing.SEED_Y
    known_timing: bool = False
    known_ingress: bool = False
    known_carrier: bool = False
    known_fir: bool = False
    known_polarization: bool = False


class Ingress:
    """Deskew, DC removal, Gram-Schmidt orthogonalization and AGC with coefficients from block statistics.

    The beats are counted in periods of 2H beats. The statistics are taken over
    the first H beats of a period, on the first min(2P, 16) samples of each
    lane, and the coefficients computed from them are used through the next
    period, so every period holds its coefficients. The output is at unit power
    per polarization, the float image of the AGC target.
    """

    MAX_SKEW = 16
    BLOCK_SAMPLES = 8192
    # the reset gain maps one ADC step to 16 output LSB, where unit power is 2^19 LSB^2
    RESET_GAIN = 16.0 / np.sqrt(2.0**19)
    # lane powers below one ADC LSB^2 and output powers below 2^8 LSB^2 hold the coefficients
    GSOP_MIN = 1.0
    AGC_MIN = 2.0**8 / 2.0**19

    def __init__(self, cfg):
        self.cfg = cfg
        self.history = np.zeros((4, self.MAX_SKEW))
        self.lanes = min(2 * cfg.p, 16)
        self.half = self.BLOCK_SAMPLES // self.lanes
        self.beats = 0
        self.dc = np.zeros(4)
        self.gsop_a = np.ones(2)
        self.gsop_b = np.zeros(2)
        self.gain = np.full(2, self.RESET_GAIN)
        self.gsop_updates = np.zeros(2, dtype=np.int64)
        self.pending = None
        self.clear_sums()

    def clear_sums(self):
        self.sum_dc = np.zeros(4)
        self.sum_i = np.zeros(2)
        self.sum_q = np.zeros(2)
        self.sum_ii = np.zeros(2)
        self.sum_qq = np.zeros(2)
        self.sum_iq = np.zeros(2)
        self.sum_out = np.zeros(2)

    def deskew(self, beat):
        x = np.concatenate([self.history, beat.astype(float)], axis=1)
        self.history = x[:, -self.MAX_SKEW:]
        width = beat.shape[1]
        return np.stack(
            [x[k, self.MAX_SKEW - d: self.MAX_SKEW - d + width] for k, d in enumerate(self.cfg.skew)]
        )

    def ratio_root(self, num, den):
        """Square root of num / den, by (3r + 1) / (r + 3) unless the exact root is asked for."""
        if self.cfg.ingress_exact_root:
            return np.sqrt(num / den)
        return (3 * num + den) / (num + 3 * den)

    def update(self, count):
        """Coefficients for the next period from the sums of the measurement block."""
        cfg = self.cfg
        dc = self.dc + (self.sum_dc / count - self.dc) * 2.0**-cfg.dc_shift

        # orthogonalize on the moments about the block means, with full steps for the first updates after reset
        mean_i, mean_q = self.sum_i / count, self.sum_q / count
        ii = np.maximum(self.sum_ii / count - mean_i**2, 0.0)
        qq = np.maximum(self.sum_qq / count - mean_q**2, 0.0)
        iq = self.sum_iq / count - mean_i * mean_q
        active = (ii >= self.GSOP_MIN) & (qq >= self.GSOP_MIN)
        ii, qq = np.maximum(ii, self.GSOP_MIN), np.maximum(qq, self.GSOP_MIN)
        step = 2.0 ** -np.where(self.gsop_updates < cfg.gsop_full_updates, 0, cfg.gsop_shift)
        balance = 1.0 + (self.ratio_root(ii, qq) - 1.0) * step
        a = np.where(active, np.clip(balance * self.gsop_a, 0.25, 2.0), self.gsop_a)
        b = np.where(active, np.clip(balance * (self.gsop_b - iq / ii * step), -2.0, 2.0), self.gsop_b)
        self.gsop_updates += active

        # scale towards unit power, holding the gain on a quiet input
        out = self.sum_out / count
        scaled = np.clip(self.ratio_root(1.0, np.maximum(out, self.AGC_MIN)) * self.gain, self.RESET_GAIN / 1024,
                         self.RESET_GAIN * 64)
        gain = np.where(out >= self.AGC_MIN, scaled, self.gain)
        return dc, a, b, gain

    def process(self, beat):
        lanes = self.deskew(beat)
        phase = self.beats % (2 * self.half)
        self.beats += 1

        # take the coefficients of the last block at the period start
        if phase == 0 and self.pending is not None:
            self.dc, self.gsop_a, self.gsop_b, self.gain = self.pending
            self.pending = None

        # remove DC and orthogonalize Q against I
        v = lanes - self.dc[:, None]
        i_lane = v[0::2]
        q_lane = self.gsop_a[:, None] * v[1::2] + self.gsop_b[:, None] * v[0::2]
        z = self.gain[:, None] * (i_lane + 1j * q_lane)

        # sum the statistics over the measurement block
        if phase < self.half:
            n = self.lanes
            self.sum_dc += lanes[:, :n].sum(axis=1)
            self.sum_i += np.sum(i_lane[:, :n], axis=1)
            self.sum_q += np.sum(q_lane[:, :n], axis=1)
            self.sum_ii += np.sum(i_lane[:, :n] ** 2, axis=1)
            self.sum_qq += np.sum(q_lane[:, :n] ** 2, axis=1)
            self.sum_iq += np.sum(i_lane[:, :n] * q_lane[:, :n], axis=1)
            self.sum_out += np.sum(np.abs(z[:, :n]) ** 2, axis=1)
            if phase == self.half - 1:
                self.pending = self.update(self.half * n)
                self.clear_sums()
        return z


class KnownIngress(Ingress):
    """Ingress that removes the known DC and IQ imbalance of the link and scales to unit signal power.

    It replaces the DC, orthogonalization and AGC estimates of Ingress and
    keeps its deskew.
    """

    def __init__(self, cfg, link):
        super().__init__(cfg)
        self.link_cfg = link.cfg
        self.scale = link.adc.scale

    def process(self, beat):
        lanes = self.deskew(beat)
        width = beat.shape[1]
        lanes = (lanes - np.asarray(self.link_cfg.dc, dtype=float)[:, None]) / self.scale

        # undo the hybrid gain and phase of each Q lane
        out = np.empty((2, width), dtype=complex)
        for pol in range(2):
            gain = 10.0 ** (self.link_cfg.iq_gain_db[pol] / 20.0)
            angle = np.deg2rad(self.link_cfg.iq_phase_deg[pol])
            re = lanes[2 * pol]
            im = (lanes[2 * pol + 1] / gain - np.sin(angle) * re) / np.cos(angle)
            out[pol] = re + 1j * im
        return out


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
        self.held = False
        # Scale the per-beat gains above P = 8 so that the loop pulls in as fast in symbols as at P = 8, as the
        # per-512-sample loop of zm_tr does. With the gains of P = 8 the loop at P = 64 still moved after four
        # superframes on a channel with 1,000 ps/nm, and the FIR lost one polarization while it followed.
        scale = max(1.0, cfg.p / 8)
        self.kp = cfg.tr_kp * scale
        self.ki = cfg.tr_ki * scale**2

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

    def hold(self, phase):
        """Interpolate at a fixed phase in samples from now on, with the detector and the loop off."""
        self.phase = phase
        self.held = True

    def process(self, z):
        n = z.shape[1]
        self.history = np.concatenate([self.history[:, n:], z], axis=1)
        if not self.cfg.tr_enable:
            return self.history[:, n: 2 * n].copy(), False
        position = n + np.arange(n) + self.phase
        base = np.floor(position).astype(np.int64)
        y = self.cubic(self.history, base, position - base)
        if self.held:
            return y, False

        # detect at the band edge over two beats, windowed to avoid block bias
        pair = np.concatenate([self.previous, y], axis=1) * self.window[None, :]
        self.previous = y
        spectrum = np.fft.fft(pair, axis=1)
        edge = np.sum(spectrum[:, :n] * np.conj(spectrum[:, n:]))
        error = np.imag(edge) / max(np.sum(np.abs(spectrum) ** 2), 1e-12)
        self.errors.append(error)

        # steer the phase and the synthesizer
        self.phase -= self.kp * error
        self.integral += self.ki * error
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
    """2x2 T/2 butterfly FIR with fixed taps."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.ntaps = cfg.ntaps
        self.history = np.zeros((2, cfg.ntaps - 1), dtype=complex)
        self.taps = np.array(cfg.taps, dtype=complex)

    def process(self, z):
        buffer = np.concatenate([self.history, z], axis=1)
        self.history = buffer[:, z.shape[1]:]
        regressor = sliding_window_view(buffer, self.ntaps, axis=1)[:, 0: z.shape[1]: 2, ::-1]
        return np.einsum("oin,ikn->ok", self.taps, regressor)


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


START_CUTOFF = 0.6
START_HALF_WINDOW = 8


def start_taps(ntaps):
    """Reset taps of hxx and hyy above P = 8 (16-bit, 1.0 = 16384), element C + k for the offset k from tap C.

    A Hamming-windowed sinc cut off at the band edge of roll-off 0.2 (0.6 Rs at two samples per symbol),
    with its centre tap set so that the taps sum to 16384, the flat response of the unit tap.
    """
    centre = (ntaps - 1) // 2
    k = np.arange(-centre, centre + 1)
    window = np.where(np.abs(k) < START_HALF_WINDOW, 0.54 + 0.46 * np.cos(np.pi * k / START_HALF_WINDOW), 0.0)
    shape = np.sinc(START_CUTOFF * k) * window
    taps = np.rint(16384 * shape / shape.sum()).astype(np.int64)
    taps[centre] = 16384 - (taps.sum() - taps[centre])
    return taps


def unitary(matrix):
    """Nearest special unitary matrix, so a blind stage keeps neither gain nor common phase."""
    a = 0.5 * (matrix[0, 0] + np.conj(matrix[1, 1]))
    b = 0.5 * (matrix[0, 1] - np.conj(matrix[1, 0]))
    norm = np.sqrt(abs(a) ** 2 + abs(b) ** 2)
    a, b = a / norm, b / norm
    return np.array([[a, b], [-np.conj(b), np.conj(a)]])


SWAP = np.array([[0.0, 1.0], [1.0, 0.0]])


class AdaptiveEqualizer:
    """Rotation stage, 2x2 T/2 butterfly FIR and one-tap tracker, adapted blind or decision directed.

    The FIR runs CMA, then radius-directed updates (16QAM), then takes the
    decision-directed errors of the carrier stage, one update per beat. The
    rotation stage and the tracker follow the CMA error on every beat
    throughout. Every update waits for the loop delay of its loop. Above
    P = 8 the FIR starts from low-pass taps, and each rotation step adds
    the sum of the earlier ones scaled by 2^-rot_rate_shift, which follows a
    constant rotation rate without lag. Until decisions take over the FIR
    that sum takes each step twice, and the RDE step is twice that of
    P = 8.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        n = cfg.ntaps
        self.ntaps = n
        self.history = np.zeros((2, n - 1), dtype=complex)
        self.rotation = np.eye(2, dtype=complex)
        self.tracker = np.eye(2, dtype=complex)
        self.taps = np.zeros((2, 2, n), dtype=complex)
        # start on the tap that meets the symbol instants (even samples)
        self.centre = (n - 1) // 2 - ((n - 1) // 2) % 2
        self.taps[0, 0, self.centre] = cfg.start_tap
        self.taps[1, 1, self.centre] = cfg.start_tap
        lowpass = cfg.p > 8 if cfg.lowpass_start is None else cfg.lowpass_start
        if lowpass:
            # the float start tap lies one tap before C, so an end tap of the table can fall outside
            start = start_taps(n) / 16384
            offsets = np.arange(start.size) - (start.size - 1) // 2
            inside = (self.centre + offsets >= 0) & (self.centre + offsets < n)
            self.taps[0, 0] = 0.0
            self.taps[0, 0, self.centre + offsets[inside]] = cfg.start_tap * start[inside]
            self.taps[1, 1] = self.taps[0, 0]
        self.rot_rate = cfg.p > 8 if cfg.rot_rate is None else cfg.rot_rate
        rde_boost = cfg.p > 8 if cfg.rde_boost is None else cfg.rde_boost
        self.rde_mu = 2 * cfg.rde_mu if rde_boost else cfg.rde_mu
        # sum of the rotation steps applied so far, for the rate path
        self.rot_sum = np.zeros((2, 2), dtype=complex)
        lanes = range(min(cfg.p, 16)) if cfg.adapt_lanes is None else cfg.adapt_lanes
        self.lanes = np.asarray(lanes)
        # below eight lanes every step shrinks with the lanes, to the per-symbol steps of P = 8
        self.step_scale = min(self.lanes.size, 8) / 8
        self.beats = 0
        self.decision_directed = False
        self.records = {}
        # updates in flight, each with the beat from which it is in use
        self.in_flight = deque()
        points = framing.constellation(cfg.fmt)
        self.radius2 = np.mean(np.abs(points) ** 4) / np.mean(np.abs(points) ** 2)
        self.rings2 = np.unique(np.round(np.abs(points) ** 2, 9))
        self.ring_edges = (self.rings2[1:] + self.rings2[:-1]) / 2
        self.reseeds = 0
        self.yshift = 0

    def blind_error(self, u):
        rde = (self.cfg.fmt == framing.QAM16 and self.cfg.rde_after is not None
               and self.beats >= self.cfg.rde_after)
        power = np.abs(u) ** 2
        if rde:
            # decide the ring on the raw power, between fixed edges halfway between rings
            ring = self.rings2[np.searchsorted(self.ring_edges, power, side="right")]
            return u * (power - ring), True
        return u * (power - self.radius2), False

    def process(self, z, first_symbol):
        raw = np.concatenate([self.history, z], axis=1)
        self.history = raw[:, z.shape[1]:]
        windows = sliding_window_view(raw, self.ntaps, axis=1)[:, 0: z.shape[1]: 2, ::-1]
        regressor = np.einsum("ij,jkn->ikn", self.rotation, windows)
        y = np.einsum("oin,ikn->ok", self.taps, regressor)
        u = self.tracker @ y
        self.records[first_symbol] = (regressor, self.tracker.copy())
        self.records.pop(first_symbol - 128 * y.shape[1], None)
        if self.beats >= self.cfg.adapt_after:
            self.adapt_blind(u, y, regressor)
        self.beats += 1
        self.apply_due(self.beats)
        return u

    def schedule(self, delay, kind, update):
        """Hold an update of this beat until the beat that first uses it."""
        self.in_flight.append((self.beats + max(delay, 1), kind, update))

    def apply_due(self, beat):
        """Apply, in order, every update in use from beat or earlier."""
        cfg = self.cfg
        due = sorted((item for item in self.in_flight if item[0] <= beat), key=lambda item: item[0])
        if not due:
            return
        self.in_flight = deque(item for item in self.in_flight if item[0] > beat)
        for _, kind, update in due:
            if kind == "tracker":
                self.tracker = unitary(self.tracker - self.step_scale * cfg.trk_mu * update)
            elif kind == "rotation":
                step = update
                if self.rot_rate:
                    step = update + 2.0**-cfg.rot_rate_shift * self.rot_sum
                    weight = 1 if self.decision_directed else cfg.rot_rate_blind_weight
                    self.rot_sum = self.rot_sum + weight * update
                self.rotation = unitary(self.rotation - self.step_scale * cfg.rot_mu * step @ self.rotation)
            else:
                self.taps = (1.0 - cfg.leak) * self.taps - self.step_scale * update

    def adapt_blind(self, u, y, regressor):
        cfg = self.cfg
        lanes = self.lanes
        error, rde = self.blind_error(u[:, lanes])
        count = error.shape[1]

        # Drive the tracker and rotation from the CMA error in every mode,
        # because with the RDE error they lost track on most 16QAM channels.
        power = np.abs(u[:, lanes]) ** 2
        constant = u[:, lanes] * (power - self.radius2)

        # step the tracker
        if not cfg.known_polarization:
            self.schedule(cfg.trk_delay, "tracker", constant @ y[:, lanes].conj().T / count)

        # step the rotation stage through the tracker and the flat response of the FIR
        if not cfg.known_polarization:
            response = self.tracker @ self.taps.sum(axis=2)
            centre = regressor[:, lanes, self.centre]
            self.schedule(cfg.rot_delay, "rotation", response.conj().T @ constant @ centre.conj().T / count)

        # step the FIR until decisions take over
        if not self.decision_directed and not cfg.known_fir:
            mu = self.rde_mu if rde else cfg.cma_mu
            back = self.tracker.conj().T @ error
            gradient = np.einsum("ok,ikn->oin", back, regressor[:, lanes].conj()) / count
            self.schedule(cfg.blind_delay, "fir", mu * gradient)

    def adapt_decided(self, first_symbol, error):
        """Schedule the FIR update of the beat from first_symbol with its decision errors (2 x P, back at the
        tracker output), to be used from the beat that the DD loop delay names."""
        if self.cfg.known_fir or first_symbol not in self.records:
            return
        regressor, tracker = self.records[first_symbol]
        back = tracker.conj().T @ error[:, self.lanes]
        gradient = np.einsum("ok,ikn->oin", back, regressor[:, self.lanes].conj()) / self.lanes.size
        beat = first_symbol // regressor.shape[1]
        self.in_flight.append((beat + max(self.cfg.dd_delay, 1), "fir", self.cfg.dd_mu * gradient))

    def discard(self):
        """Drop the updates in flight, as a row operation suspends the loops."""
        self.in_flight.clear()

    def singular(self):
        """Compare the determinant of the summed 2x2 response with its row powers."""
        response = self.tracker @ self.taps.sum(axis=2)
        rows = np.linalg.norm(response, axis=1)
        return abs(np.linalg.det(response)) < self.cfg.singular_ratio * rows[0] * rows[1]

    def reseed(self):
        """Rebuild the Y row from the X row under the orthogonality constraint."""
        self.discard()
        flip = self.taps[:, :, ::-1]
        self.taps[1, 1] = np.conj(flip[0, 0])
        self.taps[1, 0] = -np.conj(flip[0, 1])
        self.tracker[1, 0] = -np.conj(self.tracker[0, 1])
        self.tracker[1, 1] = np.conj(self.tracker[0, 0])
        self.reseeds += 1

    def exchange(self):
        self.discard()
        self.taps = self.taps[::-1].copy()
        self.tracker = SWAP @ self.tracker @ SWAP
        self.records = {k: (r, SWAP @ m @ SWAP) for k, (r, m) in self.records.items()}

    def shift_y(self, symbols):
        """Move the Y output earlier by whole symbols (later for a negative count)."""
        self.discard()
        shifted = np.zeros_like(self.taps[1])
        k = 2 * symbols
        if k >= 0:
            shifted[:, : self.ntaps - k] = self.taps[1, :, k:]
        else:
            shifted[:, -k:] = self.taps[1, :, : self.ntaps + k]
        self.taps[1] = shifted
        self.yshift += symbols


class CarrierStage:
    """Coarse NCO, pilot fine loop and phase search, one frame-aligned 64-symbol block at a time."""

    def __init__(self, cfg, frame_start, freq):
        self.cfg = cfg
        self.frame_start = frame_start
        self.freq = freq
        self.phase = 0.0
        self.step = 0.0
        self.last_angle = np.zeros(2)
        self.quadrant = np.zeros(2)
        self.refs = reference_frame(cfg)
        self.points = framing.constellation(cfg.fmt)
        self.angles = np.arange(cfg.nphases) * (np.pi / 2) / cfg.nphases
        self.next = frame_start

    def ready(self, available):
        return self.next + framing.BLK_LEN + self.cfg.bps_half_window <= available

    def block(self, stream):
        """Recover the next block; return its first symbol, the output and the error back at the tracker output."""
        half = self.cfg.bps_half_window
        start = self.next
        index = np.arange(start - half, start + framing.BLK_LEN + half)
        local = index - start
        theta = 2 * np.pi * self.freq * (index - self.frame_start) + self.phase + self.step * local
        v = stream[:, index] * np.exp(-1j * theta)[None, :]
        position = (start - self.frame_start) % framing.SF_LEN
        kind = framing.KIND[position: position + framing.BLK_LEN]
        refs = self.refs[:, position: position + framing.BLK_LEN]

        # close the fine loop on the reference that opens the block
        centre = v[:, half: half + framing.BLK_LEN]
        error = np.angle(np.sum(centre[:, 0] * np.conj(refs[:, 0])))
        self.step += self.cfg.foe_ki * error / framing.BLK_LEN
        self.phase += self.cfg.foe_kp * error + self.step * framing.BLK_LEN

        # search the phase and unwrap it from the previous block
        rotated = v[..., None] * np.exp(-1j * self.angles)
        decided = self.points[np.argmin(np.abs(rotated[..., None] - self.points), axis=-1)]
        distance = np.abs(rotated - decided) ** 2
        cumulative = np.cumsum(np.concatenate([np.zeros((2, 1, self.angles.size)), distance], axis=1), axis=1)
        summed = cumulative[:, 2 * half + 1:] - cumulative[:, : -2 * half - 1]
        best = self.angles[np.argmin(summed, axis=2)]
        unwrapped = np.unwrap(np.concatenate([self.last_angle[:, None], best * 4], axis=1), axis=1)
        unwrapped = unwrapped[:, 1:] / 4
        self.last_angle = unwrapped[:, -1] * 4
        out = centre * np.exp(-1j * unwrapped)

        # correct the quadrant on every reference
        total = theta[None, half: half + framing.BLK_LEN] + unwrapped
        for pol in range(2):
            for k in range(framing.BLK_LEN):
                if kind[k] != 2:
                    self.quadrant[pol] = np.round(np.angle(out[pol, k] * np.exp(-1j * self.quadrant[pol] * np.pi / 2)
                                                           * np.conj(refs[pol, k])) / (np.pi / 2)) + self.quadrant[pol]
                out[pol, k] *= np.exp(-1j * self.quadrant[pol] * np.pi / 2)
                total[pol, k] += self.quadrant[pol] * np.pi / 2

        # decide data and training, use the known symbol on pilots
        decided = self.points[np.argmin(np.abs(out[..., None] - self.points), axis=-1)]
        pilots = kind == 1
        decided[:, pilots] = refs[:, pilots]
        back = (out - decided) * np.exp(1j * total)
        self.total = total
        self.next += framing.BLK_LEN
        return start, out, back


class KnownCarrierStage(CarrierStage):
    """Carrier stage that derotates by the true carrier phase of the channel.

    It replaces the coarse NCO, the pilot fine loop and the phase search of
    CarrierStage. true_phase gives the phase in rad of stream symbols. The
    phase that the equalizer itself leaves on each output is measured on the
    training of the first block and then followed by a slow first-order loop
    on the references. The quadrant is corrected on every reference as in
    CarrierStage.
    """

    OFFSET_GAIN = 1.0 / 32

    def __init__(self, cfg, frame_start, freq, true_phase):
        super().__init__(cfg, frame_start, freq)
        self.true_phase = true_phase
        self.offset = None

    def block(self, stream):
        start = self.next
        index = np.arange(start, start + framing.BLK_LEN)
        position = (start - self.frame_start) % framing.SF_LEN
        kind = framing.KIND[position: position + framing.BLK_LEN]
        refs = self.refs[:, position: position + framing.BLK_LEN]
        known = kind != 2
        total = np.tile(self.true_phase(index), (2, 1))

        # take the equalizer's own phase from the first training
        if self.offset is None:
            rough = stream[:, index] * np.exp(-1j * total)
            self.offset = np.angle(np.sum(rough[:, known] * np.conj(refs[:, known]), axis=1))
        total += self.offset[:, None]
        out = stream[:, index] * np.exp(-1j * total)

        # correct the quadrant on every reference
        for pol in range(2):
            for k in range(framing.BLK_LEN):
                if known[k]:
                    turns = np.angle(out[pol, k] * np.exp(-1j * self.quadrant[pol] * np.pi / 2) * np.conj(refs[pol, k]))
                    self.quadrant[pol] += np.round(turns / (np.pi / 2))
                out[pol, k] *= np.exp(-1j * self.quadrant[pol] * np.pi / 2)
                total[pol, k] += self.quadrant[pol] * np.pi / 2

        # follow the equalizer phase slowly on the references
        error = np.angle(np.sum(out[:, known] * np.conj(refs[:, known]), axis=1))
        self.offset += self.OFFSET_GAIN * error

        # decide data and training, use the known symbol on pilots
        decided = self.points[np.argmin(np.abs(out[..., None] - self.points), axis=-1)]
        pilots = kind == 1
        decided[:, pilots] = refs[:, pilots]
        back = (out - decided) * np.exp(1j * total)
        self.total = total
        self.next += framing.BLK_LEN
        return start, out, back


@dataclass
class BlindResult:
    symbols: np.ndarray
    offset: int
    swap: bool
    freq: float
    reseeds: int
    yshift: int
    slips: list
    lock_symbol: int


def training_match(symbols, pol, start, seed, reach=0):
    """Best normalized match of one output with its own training, and the lag in symbols where it is found."""
    ref = differential(framing.reference_symbols(seed, framing.QPSK)[: framing.TRN_LEN])
    best = (0.0, 0)
    for lag in range(-reach, reach + 1):
        first = start + lag
        if first < 0 or first + framing.TRN_LEN > symbols.shape[1]:
            continue
        rx = differential(symbols[pol, first: first + framing.TRN_LEN])
        score = abs(np.vdot(ref, rx)) / (np.linalg.norm(ref) * np.linalg.norm(rx) + 1e-12)
        if score > best[0]:
            best = (score, lag)
    return best


class BlindReceiver:
    """Blind acquisition and decision-directed tracking, one ADC beat per call of step().

    The FIR adapts blind until the frame search, which runs on the tracker
    output after cfg.search_after beats. A singular response re-seeds the Y
    row and the search waits another cfg.search_after beats. A Y output whose
    own training lies whole symbols away is shifted back. The carrier
    stage and the decision-directed FIR update start on the next superframe.
    """

    def __init__(self, link, cfg, beats, initial_taps=None):
        self.link = link
        self.cfg = cfg
        self.ingress = Ingress(cfg)
        self.cdeq = CdEqualizer(cfg)
        self.timing = TimingRecovery(cfg, link.adc.synth)
        self.equalizer = AdaptiveEqualizer(cfg)
        if initial_taps is not None:
            self.equalizer.taps = np.array(initial_taps, dtype=complex)
        if cfg.known_fir:
            # Design a noiseless channel at the ADC quantization noise, because the zero-forcing taps of a
            # band-limited signal at T/2 are singular.
            design_snr = link.cfg.snr_db
            if design_snr is None:
                design_snr = 10 * np.log10(24 * link.cfg.adc_rms**2)
            parity = self.equalizer.centre - (cfg.ntaps - 1) // 2
            self.equalizer.taps = coeffs.mmse_taps(link.cfg, cfg.ntaps, design_snr, parity, cfg.p)
        if cfg.known_timing:
            if link.adc.synth is None:
                raise ValueError("known_timing steers the sampling synthesizer, and the link has none")
            link.adc.synth.force(link.cfg.clock_ppm)
            link.adc.jump(link.sampling_phase() + coeffs.band_edge_delay(link.cfg, cfg.p))
            self.timing.hold(0.0)
        if cfg.known_ingress:
            self.ingress = KnownIngress(cfg, link)
        p = cfg.p
        self.stream = np.zeros((2, beats * p), dtype=complex)
        self.recovered = np.zeros((2, beats * p), dtype=complex)
        self.slips = []
        self.search_at = cfg.search_after
        self.window = framing.SF_LEN + framing.TRN_LEN + 1
        self.carrier = None
        self.found = (0, False, 0j)
        self.count = 0
        # row operations of the last beat, for a model run beside this one
        self.events = []
        # ADC time of every beat, and the decision errors of the stream with the first beat still to update from
        self.beat_times = []
        self.decision_errors = np.zeros((2, beats * p), dtype=complex)
        self.decided_beat = None
        # SOP rotation that the known taps now undo, from the design at angle zero
        self.fir_rotation = np.eye(2)

    def front_end(self):
        """Timing recovery output of the next ADC beat (2 x 2P samples at unit power)."""
        self.beat_times.append(self.link.adc.time)
        z = self.ingress.process(self.link.beat(self.cfg.p))
        z = self.cdeq.process(z)
        z, slip = self.timing.process(z)
        if slip:
            self.slips.append(self.count)
        return z

    def step(self, z=None):
        """Equalize one beat, search the frame when due and run the carrier stage on every block that is ready."""
        cfg = self.cfg
        p = cfg.p
        b = self.count
        self.events = []
        if z is None:
            z = self.front_end()
        if cfg.known_polarization:
            self.equalizer.rotation = self.link.optical.sop_rotation(self.input_grid(b * p)).T

        # turn the known taps on with the SOP rotation since the last beat, unless the rotation stage undoes it
        if cfg.known_fir and not cfg.known_polarization:
            rotation = self.link.optical.sop_rotation(self.input_grid(b * p))
            change = self.fir_rotation @ rotation.T
            self.equalizer.taps = np.einsum("oin,ij->ojn", self.equalizer.taps, change)
            self.fir_rotation = rotation
        self.stream[:, b * p: (b + 1) * p] = self.equalizer.process(z, b * p)
        self.count += 1
        done = self.count * p

        # search the frame once the blind stage has settled
        if self.carrier is None and self.count == self.search_at + self.window // p + 1:
            self.search(done)

        # recover every block whose window has arrived, feed its errors back
        while self.carrier is not None and self.carrier.ready(done):
            start, out, back = self.carrier.block(self.stream)
            self.recovered[:, start: start + framing.BLK_LEN] = out
            self.decision_errors[:, start: start + framing.BLK_LEN] = back
            if self.decided_beat is None:
                self.decided_beat = -(-start // p)

            # update the FIR from every whole beat of decisions
            while (self.decided_beat + 1) * p <= self.carrier.next:
                first = self.decided_beat * p
                self.equalizer.adapt_decided(first, self.decision_errors[:, first: first + p])
                self.decided_beat += 1
        return z

    def input_grid(self, symbol):
        """Channel grid sample, within a few samples, that reaches the equalizer centre tap for a stream symbol."""
        p = self.cfg.p
        if len(self.beat_times) <= symbol // p:
            raise ValueError("the ideal options need the beats from front_end()")
        latency = 3 * p + self.equalizer.centre
        return self.beat_times[symbol // p] + 2 * (symbol % p) - latency

    def stream_phase(self, frame_start):
        """True carrier phase of stream symbols, given that frame_start holds the first symbol of a sent superframe."""
        sent = (self.input_grid(frame_start) - self.link.optical.delay) / 2
        first = int(np.rint(sent / framing.SF_LEN)) * framing.SF_LEN

        def phase(index):
            return self.link.optical.carrier_phase(self.link.symbol_grid(first + index - frame_start))
        return phase

    def search(self, done):
        cfg = self.cfg
        p = cfg.p
        equalizer = self.equalizer
        if equalizer.singular():
            equalizer.reseed()
            self.events.append(("reseed", 0))
            self.search_at = self.count + cfg.search_after
            return
        first = self.search_at * p
        offset, swap, corr = frame_search(self.stream[:, first: done], cfg, search_len=self.window)
        if swap:
            equalizer.exchange()
            self.events.append(("swap", 0))
            self.stream[:, :done] = self.stream[::-1, :done]
        frame_start = first + offset

        _, lag = training_match(self.stream, 1, frame_start, cfg.seed_y, reach=2)
        if lag:
            equalizer.shift_y(lag)
            self.events.append(("yshift", lag))
            self.search_at = self.count + cfg.search_after // 4
            return
        self.found = (offset, swap, corr)
        # start on the first superframe whose regressors are still held
        held = done - 64 * p
        next_frame = frame_start + framing.SF_LEN * max(0, -(-(held - frame_start) // framing.SF_LEN))
        if cfg.known_carrier:
            self.carrier = KnownCarrierStage(cfg, next_frame, np.angle(corr) / (2 * np.pi), self.stream_phase(frame_start))
        else:
            self.carrier = CarrierStage(cfg, next_frame, np.angle(corr) / (2 * np.pi))
        equalizer.decision_directed = True
        self.events.append(("track", next_frame))

    def result(self):
        carrier = self.carrier
        if carrier is None:
            raise ValueError("no frame found within the record")
        first = carrier.frame_start
        last = carrier.next - (carrier.next - first) % framing.SF_LEN
        found = self.found
        return BlindResult(self.recovered[:, first:last], found[0], found[1], np.angle(found[2]) / (2 * np.pi),
                           self.equalizer.reseeds, self.equalizer.yshift, self.slips, first)


def receive_blind(link, cfg, beats, initial_taps=None):
    """Blind acquisition and decision-directed tracking over beats ADC beats."""
    receiver = BlindReceiver(link, cfg, beats, initial_taps)
    for _ in range(beats):
        receiver.step()
    return receiver.result(), receiver.equalizer


def measure_blind(link, cfg, beats, skip_frames=1, initial_taps=None):
    """Blind receiver over beats beats; SNR and BER of the whole superframes after skip_frames of tracking."""
    result, equalizer = receive_blind(link, cfg, beats, initial_taps)
    sf = framing.SF_LEN
    symbols = result.symbols[:, skip_frames * sf:]
    if symbols.shape[1] < sf:
        raise ValueError("record too short for the settling superframes and one whole superframe")
    kind = np.tile(framing.KIND, symbols.shape[1] // sf)
    sent, _ = _find_sent(link, symbols)
    sent = sent[:, : symbols.shape[1]]
    data = kind == 2
    error = symbols[:, data] - sent[:, data]
    snr = 10 * np.log10(np.mean(np.abs(sent[:, data]) ** 2, axis=1) / np.mean(np.abs(error) ** 2, axis=1))
    decided = framing.slice_bits(symbols[:, data].ravel(), cfg.fmt)
    truth = framing.slice_bits(sent[:, data].ravel(), cfg.fmt)
    ber = float(np.mean(decided != truth))
    rx = RxResult(symbols, sent, kind, snr, ber, result.offset, result.swap, result.freq, result.slips)
    return rx, result, equalizer
