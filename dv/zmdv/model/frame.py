"""Framing, stream formats, Gray maps and LLR packing."""

from dataclasses import dataclass, field as dc_field
from functools import lru_cache

import numpy as np

from . import fxp

# sample-domain sideband
SB_TOK = 0
SB_SLIP = 1
SB_LANE = 2
SB_LANE_W = 6
SB_W = 8

# symbol-domain tag
TAG_TOK = 0
TAG_SLIP = 1
TAG_MARK = 2
TAG_TRN = 3
TAG_PLT = 4
TAG_SOF = 5
TAG_MOVED = 6
TAG_SF = 8
TAG_BEAT = TAG_SF + fxp.SF_W
TAG_REFX = TAG_BEAT + fxp.BEAT_W

# constellation levels at ZM_SYM_ONE
QAM_INNER = 324
QAM_OUTER = 972
QPSK_LEVEL = 724
FMT_QPSK = 0
FMT_16QAM = 1

# LFSR bits per superframe and polarization
LFSR_BITS = 2 * fxp.TRN_LEN + 2 * fxp.BLOCKS


def tag_w(p):
    """ZM_TAG_W for a build."""
    return TAG_REFX + 4 * p


@lru_cache(maxsize=None)
def lfsr_bits(seed, count=LFSR_BITS):
    """Output bits b0, b1, ... of the x^23 + x^18 + 1 LFSR started from seed."""
    mask = (1 << fxp.LFSR_W) - 1
    state = seed & mask
    bits = np.zeros(count, dtype=np.int64)
    for k in range(count):
        top = (state >> (fxp.LFSR_W - 1)) & 1
        feedback = top ^ ((state >> (fxp.LFSR_TAP - 1)) & 1)
        bits[k] = top
        state = ((state << 1) | feedback) & mask
    bits.setflags(write=False)
    return bits


def lfsr_step(state, steps):
    """LFSR state after steps steps (the zm_lfsr lfsr_next output)."""
    mask = (1 << fxp.LFSR_W) - 1
    for _ in range(steps):
        top = (state >> (fxp.LFSR_W - 1)) & 1
        feedback = top ^ ((state >> (fxp.LFSR_TAP - 1)) & 1)
        state = ((state << 1) | feedback) & mask
    return state


@lru_cache(maxsize=None)
def reference_signs(seed):
    """Sign bits (I, Q) of every reference symbol of a superframe.

    Returns an array of shape (SF_LEN, 2) with 1 for a negative component,
    and a boolean array that is true at training and pilot positions.
    """
    bits = lfsr_bits(seed)
    signs = np.zeros((fxp.SF_LEN, 2), dtype=np.int64)
    is_ref = np.zeros(fxp.SF_LEN, dtype=bool)
    signs[: fxp.TRN_LEN] = bits[: 2 * fxp.TRN_LEN].reshape(-1, 2)
    is_ref[: fxp.TRN_LEN] = True
    pilots = fxp.TRN_LEN + fxp.BLK_LEN * np.arange(fxp.BLOCKS)
    signs[pilots] = bits[2 * fxp.TRN_LEN :].reshape(-1, 2)
    is_ref[pilots] = True
    signs.setflags(write=False)
    is_ref.setflags(write=False)
    return signs, is_ref


def symbol_kind(n):
    """'trn', 'plt' or 'data' for superframe symbol n."""
    if n < fxp.TRN_LEN:
        return "trn"
    if (n - fxp.TRN_LEN) % fxp.BLK_LEN == 0:
        return "plt"
    return "data"


def corner_level(fmt):
    """Magnitude of the reference corner components for a format."""
    return QAM_OUTER if fmt == FMT_16QAM else QPSK_LEVEL


def reference_symbols(seed, fmt, start, count):
    """Reference symbol components (I, Q) for symbols start..start+count-1."""
    signs, is_ref = reference_signs(seed)
    level = corner_level(fmt)
    index = np.arange(start, start + count)
    re = np.where(signs[index, 0] == 1, -level, level)
    im = np.where(signs[index, 1] == 1, -level, level)
    return re, im, is_ref[index]


@dataclass
class Tag:
    """Decoded symbol-domain tag."""

    token: int = 0
    slip: int = 0
    mark: int = 0
    trn: int = 0
    plt: int = 0
    sof: int = 0
    moved: int = 0
    sf: int = 0
    beat: int = 0
    ref_x: int = 0
    ref_y: int = 0

    FLAGS = (
        ("token", TAG_TOK),
        ("slip", TAG_SLIP),
        ("mark", TAG_MARK),
        ("trn", TAG_TRN),
        ("plt", TAG_PLT),
        ("sof", TAG_SOF),
        ("moved", TAG_MOVED),
    )

    @classmethod
    def decode(cls, word, p):
        word = int(word)
        tag = cls()
        for name, bit in cls.FLAGS:
            setattr(tag, name, (word >> bit) & 1)
        tag.sf = fxp.field(word, TAG_SF, fxp.SF_W)
        tag.beat = fxp.field(word, TAG_BEAT, fxp.BEAT_W)
        tag.ref_x = fxp.field(word, TAG_REFX, 2 * p)
        tag.ref_y = fxp.field(word, TAG_REFX + 2 * p, 2 * p)
        return tag

    def encode(self, p):
        word = 0
        for name, bit in self.FLAGS:
            word |= (getattr(self, name) & 1) << bit
        word |= (self.sf & ((1 << fxp.SF_W) - 1)) << TAG_SF
        word |= (self.beat & ((1 << fxp.BEAT_W) - 1)) << TAG_BEAT
        word |= (self.ref_x & ((1 << (2 * p)) - 1)) << TAG_REFX
        word |= (self.ref_y & ((1 << (2 * p)) - 1)) << (TAG_REFX + 2 * p)
        return word

    def fields(self):
        return {name: getattr(self, name) for name, _ in self.FLAGS} | {
            "sf": self.sf,
            "beat": self.beat,
            "ref_x": self.ref_x,
            "ref_y": self.ref_y,
        }


def frame_tag(p, sf, beat, seed_x, seed_y):
    """Frame fields that the sync tag stage adds to aligned beat `beat`."""
    first = beat * p
    tag = Tag(sf=sf, beat=beat)
    tag.sof = int(beat == 0)
    tag.trn = int(first < fxp.TRN_LEN)
    tag.plt = int(first >= fxp.TRN_LEN and (first - fxp.TRN_LEN) % fxp.BLK_LEN == 0)
    if tag.trn or tag.plt:
        lanes = p if tag.trn else 1
        for name, seed in (("ref_x", seed_x), ("ref_y", seed_y)):
            signs, _ = reference_signs(seed)
            bits = signs[first : first + lanes].reshape(-1)
            word = sum(int(bit) << k for k, bit in enumerate(bits))
            setattr(tag, name, word)
    return tag


def sideband(token=0, slip=0, lane=0):
    """Pack a sample-domain sideband."""
    return (token & 1) | ((slip & 1) << SB_SLIP) | ((lane & ((1 << SB_LANE_W) - 1)) << SB_LANE)


def sb_fields(word):
    """Decode a sample-domain sideband."""
    word = int(word)
    return {
        "token": word & 1,
        "slip": (word >> SB_SLIP) & 1,
        "lane": fxp.field(word, SB_LANE, SB_LANE_W),
    }


@dataclass
class Beat:
    """One valid beat: lanes of xi, xq, yi, yq and the sideband or tag word."""

    data: np.ndarray
    side: int = 0
    extra: dict = dc_field(default_factory=dict)

    @property
    def xi(self):
        return self.data[0]

    @property
    def xq(self):
        return self.data[1]

    @property
    def yi(self):
        return self.data[2]

    @property
    def yq(self):
        return self.data[3]

    @classmethod
    def from_lanes(cls, xi, xq, yi, yq, side=0, **extra):
        return cls(np.stack([fxp.i64(xi), fxp.i64(xq), fxp.i64(yi), fxp.i64(yq)]), int(side), extra)

    @classmethod
    def from_bus(cls, xi, xq, yi, yq, side, count, width):
        data = np.stack([fxp.unpack(bus, count, width) for bus in (xi, xq, yi, yq)])
        return cls(data, int(side))

    def to_bus(self, width):
        return tuple(fxp.pack(row, width) for row in self.data)


BUS_NAMES = ("xi", "xq", "yi", "yq")


def gray_bits_16qam(level):
    """Bits (sign, magnitude) of a 16QAM component level in units of +/-1, +/-3."""
    level = np.asarray(level)
    sign = (level < 0).astype(np.int64)
    inner = (np.abs(level) == 1).astype(np.int64)
    return sign, inner


def llr_index(p, pol, lane, bit):
    """LSB of one LLR in llr_data."""
    return ((pol * p + lane) * 4 + bit) * fxp.LLR_W


def pack_llr(llr):
    """Pack LLRs of shape (2, P, 4) into the llr_data word."""
    return fxp.pack(np.asarray(llr).reshape(-1), fxp.LLR_W)


def unpack_llr(word, p):
    """Unpack llr_data into an int64 array of shape (2, P, 4)."""
    return fxp.unpack(word, 2 * p * 4, fxp.LLR_W).reshape(2, p, 4)
