"""zm_ingress model: deskew, DC removal, Gram-Schmidt, AGC and block statistics."""

import numpy as np

from . import frame, fxp
from .base import UnitModel

SKEW_MAX = 16
BLOCK_SAMPLES = 8192
LATENCY = 7
LANES = ("xi", "xq", "yi", "yq")
ADC_MIN = -128
ADC_MAX = 127
GEAR_UPDATES = 4
MEAN_FRAC = 4


def clamp(value, low, high):
    return max(low, min(high, int(value)))


def ratio(num, den):
    """num / den with 14 fraction bits through the 16-bit reciprocal."""
    num, den = int(num), int(den)
    lead = den.bit_length() - 1 if den > 0 else 0
    if lead >= 15:
        dn = den >> (lead - 15)
        nn = num >> (lead - 15)
    else:
        dn = den << (15 - lead)
        nn = num << (15 - lead)
    n16 = clamp(nn, -(1 << 17), (1 << 17) - 1) >> 2
    recip = 65535 if dn == 0 else min(65535, (1 << 31) // dn)
    return (n16 * recip) >> 15


class IngressModel(UnitModel):
    NAME = "ingress"
    INPUTS = (
        "adc_valid", "adc_xi", "adc_xq", "adc_yi", "adc_yq", "cm_tok", "cm_tok_lane",
        "cfg_ing_skew", "cfg_ing_dc", "cfg_ing_gsop", "cfg_ing_agc",
    )
    OUTPUTS = {
        "stream": ("ig_valid", ("ig_xi", "ig_xq", "ig_yi", "ig_yq", "ig_sb")),
        "stat": ("ig_stat_valid", ("ig_power_x", "ig_power_y", "ig_clip_x", "ig_clip_y")),
    }
    LATENCY = LATENCY

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.stat_lanes = min(2 * p, 16)
        self.half = BLOCK_SAMPLES // self.stat_lanes
        self.q = fxp.clog2(BLOCK_SAMPLES)
        self.reset()

    def reset(self):
        self.time = 0
        self.history = np.zeros((4, SKEW_MAX), dtype=np.int64)
        self.count = 0
        self.dc = [0, 0, 0, 0]
        self.gs_a = [16384, 16384]
        self.gs_b = [0, 0]
        self.gain = [1024, 1024]
        self.gs_updates = [0, 0]
        self.next_coefficients = None
        self.held = None
        self.clear_sums()

    def clear_sums(self):
        self.s_dc = [0, 0, 0, 0]
        self.s_raw = [0, 0]
        self.s_i = [0, 0]
        self.s_q = [0, 0]
        self.s_ii = [0, 0]
        self.s_qq = [0, 0]
        self.s_iq = [0, 0]
        self.s_out = [0, 0]
        self.clips = [0, 0]

    def datapath(self, raw, skew):
        """Deskew, DC removal, Gram-Schmidt and AGC of one beat."""
        width = 2 * self.p
        joined = np.concatenate([self.history, raw], axis=1)
        self.history = joined[:, -SKEW_MAX:]
        d = np.stack([joined[lane, SKEW_MAX - skew[lane]: SKEW_MAX - skew[lane] + width] for lane in range(4)])
        dcr = np.array([(dc + 8) >> 4 for dc in self.dc], dtype=np.int64)[:, None]
        v = 16 * d - dcr
        g = np.empty_like(v)
        out = np.empty_like(v)
        for pol in range(2):
            vi, vq = v[2 * pol], v[2 * pol + 1]
            g[2 * pol] = vi
            g[2 * pol + 1] = fxp.sat((self.gs_a[pol] * vq + self.gs_b[pol] * vi + 8192) >> 14, 13)
            for row in (2 * pol, 2 * pol + 1):
                out[row] = fxp.sat((self.gain[pol] * g[row] + 512) >> 10, fxp.SW)
        return d, g, out

    def accumulate(self, d, g, out):
        ns = self.stat_lanes
        for lane in range(4):
            self.s_dc[lane] += int(d[lane, :ns].sum())
        for pol in range(2):
            i, q = 2 * pol, 2 * pol + 1
            self.s_raw[pol] += int((d[i, :ns] ** 2 + d[q, :ns] ** 2).sum())
            self.s_i[pol] += int(g[i, :ns].sum())
            self.s_q[pol] += int(g[q, :ns].sum())
            self.s_ii[pol] += int((g[i, :ns] ** 2).sum())
            self.s_qq[pol] += int((g[q, :ns] ** 2).sum())
            self.s_iq[pol] += int((g[i, :ns] * g[q, :ns]).sum())
            self.s_out[pol] += int((out[i, :ns] ** 2 + out[q, :ns] ** 2).sum())
            self.clips[pol] += int(((d[i] == ADC_MIN) | (d[i] == ADC_MAX)).sum())
            self.clips[pol] += int(((d[q] == ADC_MIN) | (d[q] == ADC_MAX)).sum())

    def update(self, rec):
        """Coefficients for the next period from the sums of the measurement block."""
        q = self.q
        dc_cfg = rec["cfg_ing_dc"]
        shift = fxp.field(dc_cfg, 0, 4)
        for lane in range(4):
            if fxp.field(dc_cfg, 8, 1):
                mean = self.s_dc[lane] >> (q - 8)
                self.dc[lane] = self.dc[lane] + ((mean - self.dc[lane]) >> shift)
            else:
                self.dc[lane] = 0
        gsop = rec["cfg_ing_gsop"]
        agc = rec["cfg_ing_agc"]
        for pol in range(2):
            # second moments about the block means, so a DC residual is no imbalance
            mean_i, mean_q = self.s_i[pol] >> (q - MEAN_FRAC), self.s_q[pol] >> (q - MEAN_FRAC)
            m_ii = max(0, (self.s_ii[pol] >> q) - ((mean_i * mean_i) >> (2 * MEAN_FRAC)))
            m_qq = max(0, (self.s_qq[pol] >> q) - ((mean_q * mean_q) >> (2 * MEAN_FRAC)))
            m_iq = (self.s_iq[pol] >> q) - ((mean_i * mean_q) >> (2 * MEAN_FRAC))
            m_out = self.s_out[pol] >> q
            if not fxp.field(gsop, 0, 1):
                self.gs_a[pol], self.gs_b[pol] = 16384, 0
                self.gs_updates[pol] = 0
            elif m_ii >= (1 << fxp.field(gsop, 8, 4)) and m_qq >= (1 << fxp.field(gsop, 8, 4)):
                # full steps while the gear count runs, then steps of 2^-GSOP_SHIFT
                step = fxp.field(gsop, 12, 4) if self.gs_updates[pol] >= GEAR_UPDATES else 0
                self.gs_updates[pol] = min(GEAR_UPDATES, self.gs_updates[pol] + 1)
                e = clamp(ratio(-m_iq, m_ii), -32768, 32767) >> step
                c = 16384 + ((clamp(ratio(3 * m_ii + m_qq, m_ii + 3 * m_qq), 0, 65535) - 16384) >> step)
                a, b = self.gs_a[pol], self.gs_b[pol]
                self.gs_a[pol] = clamp((c * a) >> 14, 4096, 32767)
                self.gs_b[pol] = clamp((c * clamp(b + e, -32768, 32767)) >> 14, -32768, 32767)
            target = 2 * fxp.field(agc, 16, 11) ** 2
            if not fxp.field(agc, 0, 1):
                self.gain[pol] = 1024
            elif m_out >= (1 << fxp.field(agc, 4, 4)):
                c = clamp(ratio(3 * target + m_out, target + 3 * m_out), 0, 65535)
                self.gain[pol] = clamp((c * self.gain[pol]) >> 14, 1, 65535)

    def clock(self, rec):
        # the token and lane of a beat come one clock after it
        if self.held is not None:
            side = frame.sideband(token=rec["cm_tok"], lane=rec["cm_tok_lane"])
            self.emit("stream", self.sample_event(frame.Beat(self.held, side)))
            self.held = None
        if rec["adc_valid"]:
            raw = np.stack([fxp.unpack(rec[f"adc_{lane}"], 2 * self.p, fxp.ADC_W) for lane in LANES])
            skew_cfg = rec["cfg_ing_skew"]
            skew = [min(SKEW_MAX, fxp.field(skew_cfg, 8 * lane, 5)) for lane in range(4)]
            position = self.count % (2 * self.half)
            if position == 0 and self.next_coefficients is not None:
                self.dc, self.gs_a, self.gs_b, self.gain = self.next_coefficients
                self.next_coefficients = None
            d, g, out = self.datapath(raw, skew)
            self.held = out
            if position < self.half:
                self.accumulate(d, g, out)
            if position == self.half - 1:
                self.publish()
                current = (self.dc, self.gs_a, self.gs_b, self.gain)
                self.dc, self.gs_a, self.gs_b, self.gain = (list(c) for c in current)
                self.update(rec)
                self.next_coefficients = (self.dc, self.gs_a, self.gs_b, self.gain)
                self.dc, self.gs_a, self.gs_b, self.gain = current
                self.clear_sums()
            self.count += 1
        self.time += 1

    def publish(self):
        q = self.q
        self.emit("stat", {
            "power_x": (self.s_raw[0] >> (q - 8)) & 0xFFFFFFFF,
            "power_y": (self.s_raw[1] >> (q - 8)) & 0xFFFFFFFF,
            "clip_x": min(self.clips[0], 0xFFFF),
            "clip_y": min(self.clips[1], 0xFFFF),
        })

    def observe(self, stream, rec):
        if stream == "stream":
            return self.sample_event(self.sample_beat(rec, "ig", "ig_sb"))
        return {
            "power_x": rec["ig_power_x"],
            "power_y": rec["ig_power_y"],
            "clip_x": rec["ig_clip_x"],
            "clip_y": rec["ig_clip_y"],
        }
