"""Phase recovery stimulus and float reference."""

from dataclasses import dataclass, field

import numpy as np

from zmdv.model import frame, fxp

QAM_LEVELS = np.array([-972, -324, 324, 972])
QPSK_LEVELS = np.array([-724, 724])


def pack(values, width=12):
    """Pack signed lane values, lane 0 in the low bits."""
    mask = (1 << width) - 1
    word = 0
    for k, value in enumerate(values):
        word |= (int(value) & mask) << (k * width)
    return word


def unpack(word, count, width=12):
    """Unpack signed lane values."""
    raw = int(word)
    mask = (1 << width) - 1
    out = np.empty(count, dtype=np.int64)
    for k in range(count):
        value = (raw >> (k * width)) & mask
        out[k] = value - (1 << width) if value >> (width - 1) else value
    return out


def slice_levels(values, fmt):
    """Nearest constellation level per dimension (integer units)."""
    values = np.asarray(values)
    if fmt == frame.FMT_QPSK:
        return np.where(values >= 0, 724, -724)
    mag = np.where(np.abs(values) < 648, 324, 972)
    return np.where(values >= 0, mag, -mag)


@dataclass
class Stream:
    """A frame-aligned beat stream at the cpr input."""

    p: int
    beats: int
    start: int = 16384 - 4096
    snr_db: float = 22.0
    offset_deg: float = 20.0
    linewidth: float = 2e-5
    steps: dict = field(default_factory=dict)
    formats: dict = field(default_factory=dict)
    counts: dict = field(default_factory=dict)
    fmt: int = frame.FMT_16QAM
    seed: int = 1
    corrupt: tuple = ()

    def __post_init__(self):
        rng = np.random.default_rng(self.seed)
        p = self.p
        # the first beat carries a token that sets the format
        self.formats = {0: self.fmt, **self.formats}
        n = self.beats * p
        position = self.start + np.arange(n)
        sf = position // fxp.SF_LEN
        symbol = position % fxp.SF_LEN

        # format of every beat, switched on token beats
        beat_fmt = np.empty(self.beats, dtype=np.int64)
        fmt = self.fmt
        for b in range(self.beats):
            if b in self.formats:
                fmt = self.formats[b]
            beat_fmt[b] = fmt
        self.beat_fmt = beat_fmt
        sym_fmt = np.repeat(beat_fmt, p)

        # transmitted symbols: data, then training and pilots
        self.tx = {}
        for pol, seed in (("x", fxp.SEED_X), ("y", fxp.SEED_Y)):
            qam = QAM_LEVELS[rng.integers(0, 4, (n, 2))]
            qpsk = QPSK_LEVELS[rng.integers(0, 2, (n, 2))]
            data = np.where(sym_fmt[:, None] == frame.FMT_16QAM, qam, qpsk)
            signs, is_ref = frame.reference_signs(seed)
            corner = np.where(sym_fmt == frame.FMT_16QAM, 972, 724)
            ref = np.where(signs[symbol] == 1, -corner[:, None], corner[:, None])
            self.tx[pol] = np.where(is_ref[symbol][:, None], ref, data)

        # replace the training of the listed superframes by random corners
        spoil = np.random.default_rng(self.seed + 1000)
        hit = np.isin(sf, self.corrupt) & (symbol < 64)
        for pol in ("x", "y"):
            signs = spoil.choice([-1, 1], (int(hit.sum()), 2))
            corner = np.where(sym_fmt[hit] == frame.FMT_16QAM, 972, 724)
            self.tx[pol][hit] = signs * corner[:, None]

        # carrier phase: offset, Wiener walk and forced steps
        walk = np.cumsum(rng.normal(0.0, np.sqrt(2 * np.pi * self.linewidth), n))
        phase = np.deg2rad(self.offset_deg) + walk
        for index, degrees in self.steps.items():
            phase[index:] += np.deg2rad(degrees)
        self.phase = phase

        # received symbols with noise, rounded and saturated to 12 bits
        sigma = 1024.0 / np.sqrt(2 * 10 ** (self.snr_db / 10))
        self.rx = {}
        for pol in ("x", "y"):
            clean = (self.tx[pol][:, 0] + 1j * self.tx[pol][:, 1]) * np.exp(1j * phase)
            noisy = clean + sigma * (rng.normal(size=n) + 1j * rng.normal(size=n))
            self.rx[pol] = (
                np.clip(np.round(noisy.real), -2048, 2047).astype(np.int64),
                np.clip(np.round(noisy.imag), -2048, 2047).astype(np.int64),
            )

        # frame tags, with the token on the commit beats
        self.tags = []
        for b in range(self.beats):
            first = position[b * p]
            tag = frame.frame_tag(p, int(sf[b * p]) & 0xFFFF, int(first % fxp.SF_LEN) // p,
                                  fxp.SEED_X, fxp.SEED_Y)
            tag.token = int(b in self.formats or b in self.counts)
            self.tags.append(tag.encode(p))
        self.symbol = symbol

    def beat(self, b):
        """Packed input buses of beat b: xi, xq, yi, yq, tag."""
        lanes = slice(b * self.p, (b + 1) * self.p)
        return (
            pack(self.rx["x"][0][lanes]),
            pack(self.rx["x"][1][lanes]),
            pack(self.rx["y"][0][lanes]),
            pack(self.rx["y"][1][lanes]),
            self.tags[b],
        )

    def pend(self, b):
        """Pending format and count to present with beat b."""
        return self.formats.get(b), self.counts.get(b)


def float_bps(rx_i, rx_q, fmts, counts, nphases, half):
    """Float blind phase search with the unit's window, subset and unwrap rules.

    Returns the estimated phase in radians per symbol (before quadrant
    resolution).
    """
    r = np.asarray(rx_i, dtype=float) + 1j * np.asarray(rx_q, dtype=float)
    theta = np.arange(nphases) * (np.pi / 2) / nphases
    rot = r[None, :] * np.exp(-1j * theta)[:, None]
    dist = np.empty(rot.shape)
    for fmt in (frame.FMT_QPSK, frame.FMT_16QAM):
        sel = fmts == fmt
        if not np.any(sel):
            continue
        part = rot[:, sel]
        near = slice_levels(part.real, fmt) + 1j * slice_levels(part.imag, fmt)
        dist[:, sel] = np.abs(part - near) ** 2
    csum = np.concatenate([np.zeros((nphases, 1)), np.cumsum(dist, axis=1)], axis=1)
    n = r.size
    high = np.minimum(np.arange(n) + half + 1, n)
    low = np.maximum(np.arange(n) - half, 0)
    window = csum[:, high] - csum[:, low]
    index = np.arange(nphases)[:, None]
    allowed = (index * counts[None, :]) % nphases == 0
    window = np.where(allowed, window, np.inf)
    estimate = np.argmin(window, axis=0)
    diff = np.diff(np.concatenate([[0], estimate]))
    jump = np.where(diff > nphases // 2, -1, np.where(diff < -nphases // 2, 1, 0))
    quarter = np.cumsum(jump)
    return (estimate + nphases * quarter) * (np.pi / 2) / nphases


def decide(i_values, q_values, fmts):
    """Per-symbol decisions for the given per-symbol formats."""
    out_i = np.where(fmts == frame.FMT_16QAM, slice_levels(i_values, 1), slice_levels(i_values, 0))
    out_q = np.where(fmts == frame.FMT_16QAM, slice_levels(q_values, 1), slice_levels(q_values, 0))
    return out_i, out_q
