"""Bit-exact model of zm_cdeq, written from the unit specification."""

import numpy as np

DW = 16
SW = 12
CW = 12
CD_ONE = 1024
TW_ONE = 16384
TW_SHIFT = 14
COEF_SHIFT = 11
FRAME_SHIFT = 3
TABLE_POINTS = 256


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def rnd1(value):
    return (value + 1) >> 1


def twiddle_table():
    t = np.arange(TABLE_POINTS // 2)
    cos = np.floor(TW_ONE * np.cos(2 * np.pi * t / TABLE_POINTS) + 0.5).astype(np.int64)
    sin = np.floor(TW_ONE * np.sin(2 * np.pi * t / TABLE_POINTS) + 0.5).astype(np.int64)
    return cos, sin


COS, SIN = twiddle_table()


def cmul(ar, ai, wr, wi, shift):
    half = 1 << (shift - 1)
    re = (ar * wr - ai * wi + half) >> shift
    im = (ar * wi + ai * wr + half) >> shift
    return sat(re, DW), sat(im, DW)


def bit_reverse(points):
    bits = points.bit_length() - 1
    return np.array([int(format(p, f"0{bits}b")[::-1], 2) for p in range(points)])


def fft_forward(re, im):
    """Radix-2 DIF over the last axis, natural in, bit-reversed out, halving every stage."""
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    points = re.shape[-1]
    lead = re.shape[:-1]
    span = points // 2
    while span >= 1:
        shape = lead + (points // (2 * span), 2, span)
        vr = re.reshape(shape)
        vi = im.reshape(shape)
        ar, br = vr[..., 0, :], vr[..., 1, :]
        ai, bi = vi[..., 0, :], vi[..., 1, :]
        index = np.arange(span) * (TABLE_POINTS // 2 // span)
        top_r, top_i = sat(rnd1(ar + br), DW), sat(rnd1(ai + bi), DW)
        dr, di = sat(rnd1(ar - br), DW), sat(rnd1(ai - bi), DW)
        bot_r, bot_i = cmul(dr, di, COS[index], -SIN[index], TW_SHIFT)
        re = np.stack([top_r, bot_r], axis=-2).reshape(lead + (points,))
        im = np.stack([top_i, bot_i], axis=-2).reshape(lead + (points,))
        span //= 2
    return re, im


def fft_inverse(re, im):
    """Radix-2 DIT over the last axis, bit-reversed in, natural out, no 1/N."""
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    points = re.shape[-1]
    lead = re.shape[:-1]
    span, stage = 1, 0
    while span < points:
        shape = lead + (points // (2 * span), 2, span)
        vr = re.reshape(shape)
        vi = im.reshape(shape)
        ar, br = vr[..., 0, :], vr[..., 1, :]
        ai, bi = vi[..., 0, :], vi[..., 1, :]
        index = np.arange(span) * (TABLE_POINTS // 2 // span)
        tr, ti = cmul(br, bi, COS[index], SIN[index], TW_SHIFT)
        sums = [ar + tr, ai + ti, ar - tr, ai - ti]
        if stage >= 2 and stage % 2 == 0:
            sums = [rnd1(v) for v in sums]
        top_r, top_i, bot_r, bot_i = [sat(v, DW) for v in sums]
        re = np.stack([top_r, bot_r], axis=-2).reshape(lead + (points,))
        im = np.stack([top_i, bot_i], axis=-2).reshape(lead + (points,))
        span *= 2
        stage += 1
    return re, im


def halvings(points):
    stages = points.bit_length() - 1
    return (stages - 1) // 2


def output_scale(value, points):
    shift = halvings(points) - 2
    if shift < 0:
        value = rnd1(value)
    else:
        value = value << shift
    return sat(value, SW)


def latency(p):
    stages = (4 * p).bit_length() - 1
    return 8 * stages + 5


class CdeqModel:
    """Beat-level model: one row per valid beat, both polarizations.

    The coefficients are given per beat (natural bin order), which is how a
    bank switch and any bank write reach the model.
    """

    def __init__(self, p):
        self.p = p
        self.points = 4 * p
        self.rev = bit_reverse(self.points)
        self.history = np.zeros((4, 2 * p), dtype=np.int64)

    def run(self, beats, coef_re, coef_im):
        """beats: (count, 4, 2P) of xi, xq, yi, yq; coef_re, coef_im: (count, 4P)."""
        beats = np.asarray(beats, dtype=np.int64)
        previous = np.concatenate([self.history[None], beats[:-1]], axis=0)
        frames = np.concatenate([previous, beats], axis=2) << FRAME_SHIFT
        self.history = beats[-1].copy()
        hr = np.asarray(coef_re, dtype=np.int64)[:, self.rev]
        hi = np.asarray(coef_im, dtype=np.int64)[:, self.rev]
        out = np.zeros_like(beats)
        for pol in range(2):
            fr, fi = fft_forward(frames[:, 2 * pol], frames[:, 2 * pol + 1])
            ur, ui = cmul(fr, fi, hr, hi, COEF_SHIFT)
            zr, zi = fft_inverse(ur, ui)
            out[:, 2 * pol] = output_scale(zr[:, 2 * self.p :], self.points)
            out[:, 2 * pol + 1] = output_scale(zi[:, 2 * self.p :], self.points)
        return out


def float_overlap_save(beats, coef, p):
    """Double-precision overlap-save with the same coefficients (complex, 1.0 = 1.0)."""
    x = beats[:, 0] + 1j * beats[:, 1], beats[:, 2] + 1j * beats[:, 3]
    out = []
    for pol in x:
        previous = np.concatenate([np.zeros((1, 2 * p)), pol[:-1]], axis=0)
        frames = np.concatenate([previous, pol], axis=1)
        out.append(np.fft.ifft(np.fft.fft(frames, axis=1) * coef, axis=1)[:, 2 * p :])
    return out


def direct_convolution(beats, taps, p):
    """Linear convolution of the sample stream with a response of 2P + 1 taps."""
    out = []
    for pol in range(2):
        stream = (beats[:, 2 * pol] + 1j * beats[:, 2 * pol + 1]).reshape(-1)
        full = np.convolve(stream, taps)[: stream.size]
        out.append(full.reshape(-1, 2 * p))
    return out
