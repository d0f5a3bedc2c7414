"""Optical channel, receiver front end and ADC, normalized to the symbol rate."""

from dataclasses import dataclass, field

import numpy as np
from scipy import signal, special, stats

from . import framing

# Reference point for the figures given in physical units.
RS_REF = 25.6e9
WAVELENGTH = 1550e-9
LIGHT_SPEED = 299792458.0

TX_TAPS = 257
INTERP_TAPS = 32
# samples kept before the oldest requested time
DROP_MARGIN = 1024
ADC_BITS = 8
ADC_MIN = -(1 << (ADC_BITS - 1))
ADC_MAX = (1 << (ADC_BITS - 1)) - 1
LANES = ("xi", "xq", "yi", "yq")


@dataclass
class ChannelConfig:
    """Channel conditions. Times are in symbols and frequencies in cycles per symbol."""

    snr_db: float = None
    cd_ps_nm: float = 0.0
    dgd: float = 0.0
    jones_theta: float = 0.0
    jones_phi: float = 0.0
    sop_rate: float = 0.0
    freq_offset: float = 0.0
    linewidth_ts: float = 0.0
    clock_ppm: float = 0.0
    skew: tuple = (0.0, 0.0, 0.0, 0.0)
    iq_gain_db: tuple = (0.0, 0.0)
    iq_phase_deg: tuple = (0.0, 0.0)
    dc: tuple = (0.0, 0.0, 0.0, 0.0)
    rolloff: float = 0.2
    adc_rms: float = 28.0
    initial_phase: float = 0.0
    phase_steps: tuple = ()
    # linear change of the carrier offset (first symbol, last symbol, offset reached), phase continuous
    freq_ramp: tuple = ()

    @staticmethod
    def sop_rate_from_rad_s(rad_s):
        """SOP rotation in rad per symbol from rad/s at the reference symbol rate."""
        return rad_s / RS_REF

    @staticmethod
    def ppm(value):
        return value * 1e-6


def cd_phase(freq, cd_ps_nm):
    """CD phase in rad at freq cycles per symbol (positive ps/nm is normal fiber)."""
    dl = cd_ps_nm * 1e-3
    f_hz = np.asarray(freq) * RS_REF
    return -np.pi * WAVELENGTH**2 * dl * f_hz**2 / LIGHT_SPEED


def cd_response(freq, cd_ps_nm):
    return np.exp(1j * cd_phase(freq, cd_ps_nm))


def rrc_response(freq, rolloff):
    """Root-raised-cosine amplitude at freq cycles per symbol, unit at DC."""
    f = np.abs(np.asarray(freq, dtype=float))
    low = (1.0 - rolloff) / 2.0
    high = (1.0 + rolloff) / 2.0
    out = np.zeros_like(f)
    out[f <= low] = 1.0
    band = (f > low) & (f < high)
    if rolloff > 0:
        out[band] = np.sqrt(0.5 * (1.0 + np.cos(np.pi / rolloff * (f[band] - low))))
    return out


def jones(theta, phi):
    """Unitary polarization rotation."""
    c, s = np.cos(theta), np.sin(theta)
    return np.array([[c, -s * np.exp(-1j * phi)], [s * np.exp(1j * phi), c]])


def channel_response(freq, cfg):
    """2x2 response of pulse shaping, CD, DGD and the static rotation at freq."""
    freq = np.asarray(freq, dtype=float)
    common = rrc_response(freq, cfg.rolloff) * cd_response(freq, cfg.cd_ps_nm)
    delay = np.exp(-1j * np.pi * freq * cfg.dgd)
    rot = jones(cfg.jones_theta, cfg.jones_phi)
    response = np.zeros((freq.size, 2, 2), dtype=complex)
    response[:, 0, :] = (common * delay)[:, None] * rot[0][None, :]
    response[:, 1, :] = (common / delay)[:, None] * rot[1][None, :]
    return response


def fir_from_response(cfg, ntaps=TX_TAPS, nfft=4096):
    """2x2 FIR at T/2 spacing (index [out, in, tap]) centred on tap ntaps // 2."""
    freq = np.fft.fftfreq(nfft, d=0.5)
    response = channel_response(freq, cfg)
    impulse = np.fft.ifft(response, axis=0)
    impulse = np.roll(impulse, ntaps // 2, axis=0)[:ntaps]
    window = signal.windows.kaiser(ntaps, 8.0)
    fir = impulse * window[:, None, None]
    return np.transpose(fir, (1, 2, 0))


def ramp_cycles(grid, start, ramp, delay):
    """Carrier phase in cycles at grid samples for an offset that moves linearly from start Rs.

    ramp is (first symbol, last symbol, final offset), with symbols counted
    over all superframes at the pulse peak, as the phase steps are. The
    offset is start before the first symbol and the final offset after the
    last one, and the phase is its integral, so it never jumps.
    """
    first, last, final = ramp
    t = np.asarray(grid, dtype=float) / 2.0
    t0 = first + delay / 2.0
    t1 = last + delay / 2.0
    inside = np.clip(t, t0, t1) - t0
    slope = (final - start) / (t1 - t0)
    cycles = start * np.minimum(t, t0) + start * inside + 0.5 * slope * inside**2
    return cycles + final * np.maximum(t - t1, 0.0)


def sop_matrix(angle):
    """Time-varying rotation about a fixed axis of the Poincare sphere."""
    c, s = np.cos(angle), np.sin(angle)
    return c, s


class OpticalChannel:
    """Produces the received field of both polarizations on the transmitter's T/2 grid."""

    def __init__(self, cfg, transmitter, rng, keep_phase=False):
        self.cfg = cfg
        self.tx = transmitter
        self.rng = rng
        # carrier phase of every grid sample, kept only for the ideal receiver options
        self.phase_record = [] if keep_phase else None
        self.fir = fir_from_response(cfg)
        # normalize to unit average power per polarization at T/2
        self.fir *= np.sqrt(2.0 / np.sum(np.abs(self.fir[0]) ** 2))
        self.delay = TX_TAPS // 2
        self.history = np.zeros((2, TX_TAPS - 1), dtype=complex)
        self.grid_start = 0
        self.phase_noise = 0.0
        self.frames = []

    def next_block(self):
        """Field of the next superframe, 2 x 32768 complex samples at T/2."""
        frame = self.tx.next_frame()
        self.frames.append(frame)
        upsampled = np.zeros((2, 2 * framing.SF_LEN), dtype=complex)
        upsampled[:, 0::2] = frame.symbols
        padded = np.concatenate([self.history, upsampled], axis=1)
        self.history = padded[:, -(TX_TAPS - 1):]
        out = np.zeros_like(upsampled)
        for row in range(2):
            for col in range(2):
                out[row] += signal.oaconvolve(padded[col], self.fir[row, col], mode="valid")
        n = self.grid_start + np.arange(out.shape[1])
        self.grid_start += out.shape[1]
        cfg = self.cfg

        # rotate the polarization over time
        if cfg.sop_rate:
            c, s = sop_matrix(cfg.sop_rate * n / 2.0)
            out = np.stack([c * out[0] - s * out[1], s * out[0] + c * out[1]])

        # apply carrier offset and laser phase noise
        if cfg.freq_ramp:
            phase = cfg.initial_phase + 2.0 * np.pi * ramp_cycles(n, cfg.freq_offset, cfg.freq_ramp, self.delay)
        else:
            phase = cfg.initial_phase + 2.0 * np.pi * cfg.freq_offset * n / 2.0
        for symbol, step in cfg.phase_steps:
            phase = phase + np.where(n >= 2 * symbol + self.delay, step, 0.0)
        if cfg.linewidth_ts:
            steps = self.rng.normal(0.0, np.sqrt(np.pi * cfg.linewidth_ts), n.size)
            walk = self.phase_noise + np.cumsum(steps)
            self.phase_noise = walk[-1]
            phase = phase + walk
        if self.phase_record is not None:
            self.phase_record.append(np.broadcast_to(phase, n.shape).copy())
        out = out * np.exp(1j * phase)[None, :]

        # apply hybrid IQ imbalance
        lanes = np.empty((4, out.shape[1]))
        for pol in range(2):
            gain = 10.0 ** (cfg.iq_gain_db[pol] / 20.0)
            angle = np.deg2rad(cfg.iq_phase_deg[pol])
            re, im = out[pol].real, out[pol].imag
            lanes[2 * pol] = re
            lanes[2 * pol + 1] = gain * (np.cos(angle) * im + np.sin(angle) * re)
        return lanes

    def carrier_phase(self, grid):
        """True carrier phase in rad (offset, steps and Wiener walk) at integer grid samples."""
        if self.phase_record is None:
            raise ValueError("the link was built without keep_truth=True, so the channel keeps no carrier phase")
        if len(self.phase_record) > 1:
            self.phase_record[:] = [np.concatenate(self.phase_record)]
        record = self.phase_record[0] if self.phase_record else np.zeros(0)
        grid = np.asarray(grid, dtype=np.int64)
        if grid.size and (grid.min() < 0 or grid.max() >= record.size):
            raise ValueError("grid sample outside the superframes sent so far")
        return record[grid]

    def sop_rotation(self, grid):
        """True polarization rotation (2 x 2, real) applied at grid sample grid."""
        c, s = sop_matrix(self.cfg.sop_rate * grid / 2.0)
        return np.array([[c, -s], [s, c]])


INTERP_PHASES = 1024
# samples per lane computed ahead of a request, and normal draws made at once
AHEAD_SAMPLES = 1024
NOISE_DRAWS = 1 << 16


def _interp_table():
    """Kaiser-windowed sinc weights for INTERP_PHASES + 1 fractional positions."""
    frac = np.arange(INTERP_PHASES + 1) / INTERP_PHASES
    k = np.arange(INTERP_TAPS) - (INTERP_TAPS // 2 - 1)
    x = k[None, :] - frac[:, None]
    half = INTERP_TAPS / 2.0
    window = np.i0(8.0 * np.sqrt(np.clip(1.0 - (x / half) ** 2, 0.0, None))) / np.i0(8.0)
    return np.sinc(x) * window


INTERP_TABLE = _interp_table()
INTERP_OFFSETS = np.arange(INTERP_TAPS) - (INTERP_TAPS // 2 - 1)


class AdcSampler:
    """Samples the four lanes with skew and clock offset, adds noise and quantizes.

    A request is served from samples computed ahead in one NumPy pass, at
    the step in force when the pass was made. The pass is made again from
    the request's own time whenever anything that sets the samples has
    changed since, so the codes are exactly those of a computation made at
    the request.
    """

    def __init__(self, cfg, optical, rng, synth=None):
        self.cfg = cfg
        self.optical = optical
        self.rng = rng
        self.synth = synth
        self.buffer = np.zeros((4, 0))
        self.buffer_start = 0
        self.time = float(INTERP_TAPS + max(abs(s) for s in cfg.skew) + 4)
        self.scale = cfg.adc_rms / np.sqrt(0.5)
        self.noise_std = 0.0
        if cfg.snr_db is not None:
            self.noise_std = np.sqrt(1.0 / 10.0 ** (cfg.snr_db / 10.0))
        self.mode = "signal"
        self.samples_out = 0
        # normal draws of the noise, and how many of them requests have used
        self.noise = np.zeros(0)
        self.noise_start = 0
        self.noise_used = 0
        self.ahead = None

    def step(self):
        """Sample spacing in grid samples for the current synthesizer setting."""
        synth_ppm = self.synth.ppm() if self.synth is not None else 0.0
        return (1.0 + self.cfg.clock_ppm * 1e-6) / (1.0 + synth_ppm * 1e-6)

    def _ensure(self, first, last):
        while self.buffer_start + self.buffer.shape[1] <= last + INTERP_TAPS:
            self.buffer = np.concatenate([self.buffer, self.optical.next_block()], axis=1)
        # Keep every sample that the first time of this request and a rewind
        # by the driver's flush can still reach; the end of the request would
        # drop the start of its own window.
        drop = int(first) - INTERP_TAPS - DROP_MARGIN - self.buffer_start
        if drop > 65536:
            self.buffer = self.buffer[:, drop:]
            self.buffer_start += drop

    def _normals(self, first, count):
        """Normal draws first to first + count of the noise stream, drawing more as needed."""
        end = first + count - self.noise_start
        if end > self.noise.size:
            keep = self.noise[self.noise_used - self.noise_start:]
            fresh = self.rng.standard_normal(max(NOISE_DRAWS, end - self.noise.size))
            self.noise = np.concatenate([keep, fresh])
            self.noise_start = self.noise_used
        offset = first - self.noise_start
        return self.noise[offset: offset + count]

    def jump(self, samples):
        """Step the sampling time by samples T/2 periods, as a clock glitch would."""
        self.time += samples

    def _key(self, count, step):
        cfg = self.cfg
        return (count, step, self.mode, self.noise_std, self.scale, tuple(cfg.skew), tuple(cfg.dc))

    def _compute_ahead(self, count, step):
        """Codes of the next requests of count samples at step, as many as the optical buffer holds."""
        skew = self.cfg.skew
        span = step * np.arange(count)
        # Chain the start times as successive requests would, so every time
        # is the same floating-point value.
        starts = [self.time]
        ends = []
        while True:
            end = starts[-1] + span[-1]
            ends.append(end)
            last = int(end) + int(max(skew)) + 2
            if len(starts) == 1:
                self._ensure(starts[0] - max(abs(s) for s in skew), last)
            elif self.buffer_start + self.buffer.shape[1] <= last + INTERP_TAPS:
                ends.pop()
                starts.pop()
                break
            if len(starts) * count >= AHEAD_SAMPLES:
                break
            starts.append(end + step)
        chunks = len(starts)
        times = (np.asarray(starts)[:, None] + span[None, :]).reshape(-1)
        t = times[None, :] - np.asarray(skew, dtype=float)[:, None] - self.buffer_start
        base = np.floor(t).astype(np.int64)
        phase = np.rint((t - base) * INTERP_PHASES).astype(np.int64)
        # gather whole windows of taps, which is several times faster than indexing each tap
        windows = np.lib.stride_tricks.sliding_window_view(self.buffer, INTERP_TAPS, axis=1)
        lanes = np.arange(4)[:, None]
        out = np.einsum("lnk,lnk->ln", windows[lanes, base + INTERP_OFFSETS[0]], INTERP_TABLE[phase])

        # add the noise of each request in the order it is drawn
        noise = self._normals(self.noise_used, chunks * 4 * count).reshape(chunks, 4, count)
        out += self.noise_std * noise.transpose(1, 0, 2).reshape(4, -1)
        codes = np.rint(out * self.scale + np.asarray(self.cfg.dc)[:, None])
        if self.mode == "saturate":
            codes = np.where(out >= 0, ADC_MAX, ADC_MIN)
        codes = np.clip(codes, ADC_MIN, ADC_MAX).astype(np.int8)
        self.ahead = {
            "key": self._key(count, step),
            "starts": starts,
            "next_times": [end + step for end in ends],
            "noise": [self.noise_used + k * 4 * count for k in range(chunks)],
            "codes": codes,
            "taken": 0,
        }

    def sample(self, count):
        """Next count samples of every lane as int8 (4 x count)."""
        step = self.step()
        self.samples_out += count
        if self.mode == "zero":
            self.time = self.time + step * (count - 1) + step
            return np.zeros((4, count), dtype=np.int8)
        ahead = self.ahead
        taken = ahead["taken"] if ahead is not None else 0
        if (ahead is None or taken >= len(ahead["starts"]) or ahead["key"] != self._key(count, step)
                or ahead["starts"][taken] != self.time or ahead["noise"][taken] != self.noise_used):
            self._compute_ahead(count, step)
            ahead = self.ahead
            taken = 0
        ahead["taken"] = taken + 1
        self.time = ahead["next_times"][taken]
        self.noise_used += 4 * count
        return ahead["codes"][:, taken * count: (taken + 1) * count]


def pack_lane(samples):
    """Pack int8 samples of one lane (oldest first) into an integer, sample 0 in the low bits."""
    return int.from_bytes(np.ascontiguousarray(samples, dtype=np.int8).tobytes(), "little")


def unpack_lane(value, count, width=8):
    """Signed elements of a packed bus, element 0 in the low bits."""
    mask = (1 << width) - 1
    out = np.empty(count, dtype=np.int64)
    for k in range(count):
        element = (value >> (k * width)) & mask
        out[k] = element - (1 << width) if element >> (width - 1) else element
    return out


def unpack_bus(value, count, width):
    """Vectorized unpack of a packed signed bus."""
    nbytes = (count * width + 7) // 8
    raw = np.frombuffer(int(value).to_bytes(nbytes, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[: count * width].reshape(count, width)
    weights = 1 << np.arange(width, dtype=np.int64)
    unsigned = bits.astype(np.int64) @ weights
    return np.where(unsigned >= (1 << (width - 1)), unsigned - (1 << width), unsigned)


def unpack_many(values, count, width):
    """Vectorized unpack of many packed signed buses: array (len(values) x count)."""
    nbytes = (count * width + 7) // 8
    raw = np.frombuffer(b"".join(int(v).to_bytes(nbytes, "little") for v in values), dtype=np.uint8)
    bits = np.unpackbits(raw.reshape(len(values), nbytes), axis=1, bitorder="little")
    bits = bits[:, : count * width].reshape(len(values), count, width)
    unsigned = bits.astype(np.int64) @ (1 << np.arange(width, dtype=np.int64))
    return np.where(unsigned >= 1 << (width - 1), unsigned - (1 << width), unsigned)


@dataclass
class Link:
    """Transmitter, channel and ADC put together."""

    cfg: ChannelConfig
    seed: int
    fmt: int = framing.QPSK
    synth: object = None
    # keep the carrier phase of every sample for the ideal receiver options
    keep_truth: bool = False
    rng: np.random.Generator = field(init=False)

    def __post_init__(self):
        self.rng = np.random.default_rng(self.seed)
        self.tx = framing.Transmitter(np.random.default_rng(self.seed + 1), self.fmt)
        self.optical = OpticalChannel(self.cfg, self.tx, np.random.default_rng(self.seed + 2), self.keep_truth)
        self.adc = AdcSampler(self.cfg, self.optical, np.random.default_rng(self.seed + 3), self.synth)

    def beat(self, p):
        """One ADC beat of 2P samples per lane: int8 array (4 x 2P)."""
        return self.adc.sample(2 * p)

    def beats(self, p, count):
        """count ADC beats at the synthesizer setting now in force: int8 array (count x 4 x 2P)."""
        samples = self.adc.sample(2 * p * count)
        return samples.reshape(4, count, 2 * p).transpose(1, 0, 2)

    def beat_of_symbol(self, frame, symbol, p):
        """ADC beat that holds the given symbol of a sent superframe, for a static clock."""
        grid = 2 * (frame * framing.SF_LEN + symbol) + self.optical.delay
        first = INTERP_TAPS + max(abs(s) for s in self.cfg.skew) + 4
        return int((grid - first) / (1.0 + self.cfg.clock_ppm * 1e-6)) // (2 * p)

    def symbol_grid(self, symbol):
        """Grid sample of the pulse peak of a sent symbol, counted over all superframes."""
        return 2 * np.asarray(symbol) + self.optical.delay

    def sampling_phase(self):
        """Offset in grid samples from the next ADC sample time to the nearest grid sample."""
        return float(np.rint(self.adc.time) - self.adc.time)


def awgn_ber(fmt, snr_db):
    """Bit error ratio of Gray-mapped QPSK or square 16QAM in white noise.

    snr_db is the symbol energy over the complex noise power, as the output
    SNR is measured. For 16QAM with levels 1 and 3 per dimension the sign bit
    fails at distance 1 or 3 and the level bit at 1, 3 or, outside 5, not at
    all, which gives (3 Q(d) + 2 Q(3d) - Q(5d)) / 4 with d = sqrt(snr / 5).
    """
    snr = 10.0 ** (np.asarray(snr_db, dtype=float) / 10.0)

    def q(x):
        return 0.5 * special.erfc(x / np.sqrt(2.0))

    if fmt == framing.QPSK:
        return q(np.sqrt(snr))
    d = np.sqrt(snr / 5.0)
    return (3 * q(d) + 2 * q(3 * d) - q(5 * d)) / 4


def error_bound(fmt, snr_db, nbits, tail=1e-3):
    """Largest bit error count that white noise at snr_db exceeds with probability at most tail."""
    mean = float(np.sum(awgn_ber(fmt, snr_db) * nbits))
    return int(stats.poisson.isf(tail, mean)) if mean > 0 else 0
