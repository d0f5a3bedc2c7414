"""Clock-level reference of zm_mimo, written from doc/units/mimo.rst."""

ONE = 16384


def sat12(v):
    return max(-2048, min(2047, v))


def rnd(v):
    return (v + 8192) >> 14


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def mat_apply(m, x, y):
    """m is four complex elements m00, m01, m10, m11."""
    px0, px1 = cmul(m[0], x), cmul(m[1], y)
    py0, py1 = cmul(m[2], x), cmul(m[3], y)
    xo = (sat12(rnd(px0[0] + px1[0])), sat12(rnd(px0[1] + px1[1])))
    yo = (sat12(rnd(py0[0] + py1[0])), sat12(rnd(py0[1] + py1[1])))
    return xo, yo


def geometry(p, ntaps):
    c = (ntaps - 1) // 2
    d = (4 * p - 4 + c) // (2 * p)
    return c, d


def mask_of(count, ntaps):
    c = (ntaps - 1) // 2
    return [abs(n - c) <= count // 2 for n in range(ntaps)]


class MimoModel:
    """Feed the per-clock inputs in order, collect the expected output per clock."""

    def __init__(self, p, ntaps):
        self.p, self.ntaps = p, ntaps
        self.c, self.d = geometry(p, ntaps)
        ident = [(ONE, 0), (0, 0), (0, 0), (ONE, 0)]
        unit = [[(0, 0)] * ntaps for _ in range(4)]
        unit[0][self.c] = (ONE, 0)
        unit[3][self.c] = (ONE, 0)
        self.rot = list(ident)
        self.taps = [list(row) for row in unit]
        self.trk = list(ident)
        self.mask = [True] * ntaps
        self.shift = 0
        self.pending = None
        self.mark_pend = False
        self.tok_carry = False
        self.stream_x = []
        self.stream_y = []
        self.sbs = []
        self.inputs = []
        self.expected = {}

    def sample(self, stream, i):
        return stream[i] if 0 <= i < len(stream) else (0, 0)

    def clock(self, t, inp):
        """inp: dict with valid, x, y (lists of complex), sb, shift_req, shift, pend_taps,
        rot/taps/trk loads (None or set), taps_mark."""
        self.inputs.append(inp)
        # stage events at clock t, in pipeline order
        events = []
        if t - 13 >= 0 and self.inputs[t - 13].get("_beat") is not None:
            events.append(("trk", self.inputs[t - 13]["_beat"]))
        if t - 6 >= 0 and self.inputs[t - 6].get("_beat") is not None:
            events.append(("fir", self.inputs[t - 6]["_beat"]))
        # shift request is seen in this clock by the alignment stage
        if inp["shift_req"]:
            self.pending = inp["shift"]
        if t - 5 >= 0 and self.inputs[t - 5].get("_beat") is not None:
            events.append(("align", self.inputs[t - 5]["_beat"]))
        if inp["valid"]:
            rx, ry = [], []
            for xs, ys in zip(inp["x"], inp["y"]):
                a, b = mat_apply(self.rot, xs, ys)
                rx.append(a)
                ry.append(b)
            beat = {"n": len(self.sbs), "t": t}
            self.stream_x += rx
            self.stream_y += ry
            self.sbs.append(inp["sb"])
            inp["_beat"] = beat
        for kind, beat in events:
            getattr(self, "_" + kind)(beat, inp)
        # loads take effect for the next clock
        if inp.get("rot") is not None:
            self.rot = inp["rot"]
        if inp.get("taps") is not None:
            self.taps = [list(r) for r in inp["taps"]]
            if inp.get("taps_mark"):
                self.mark_pend = True
        if inp.get("trk") is not None:
            self.trk = inp["trk"]

    def _align(self, beat, inp):
        p = self.p
        mark = False
        if self.pending is not None:
            self.shift = self.pending
            self.pending = None
            mark = True
        s = self.shift
        base = beat["n"] - self.d
        sb = self.sbs[base] if base >= 0 else 0
        tok_b = sb & 1
        lane = (sb >> 2) & 0x3F
        slip = (sb >> 1) & 1
        tok = self.tok_carry or (tok_b and lane <= s)
        moved = self.tok_carry or (tok_b and s > lane)
        self.tok_carry = bool(tok_b and lane > s)
        beat.update(shift=s, c0=2 * p * base + 2 * s, tok=bool(tok), moved=bool(moved), slip=bool(slip), mark=mark)

    def _fir(self, beat, inp):
        # the first look-ahead beats after reset are dropped before the FIR
        if beat["n"] < self.d:
            return
        if self.mark_pend:
            beat["mark"] = True
            self.mark_pend = False
        if beat["tok"]:
            self.mask = mask_of(inp["pend_taps"], self.ntaps)
        c, ntaps = self.c, self.ntaps
        fir = []
        regs = []
        for k in range(self.p):
            cs = beat["c0"] + 2 * k
            sx = [self.sample(self.stream_x, cs + c - n) for n in range(ntaps)]
            sy = [self.sample(self.stream_y, cs + c - n) for n in range(ntaps)]
            regs.append((sx, sy))
            outs = []
            for fa, fb in ((0, 1), (2, 3)):
                acc = [0, 0]
                for n in range(ntaps):
                    if not self.mask[n]:
                        continue
                    pa = cmul(self.taps[fa][n], sx[n])
                    pb = cmul(self.taps[fb][n], sy[n])
                    acc[0] += pa[0] + pb[0]
                    acc[1] += pa[1] + pb[1]
                outs.append((sat12(rnd(acc[0])), sat12(rnd(acc[1]))))
            fir.append(outs)
        beat["fir"] = fir
        beat["regs"] = regs
        self.expected.setdefault(beat["t"] + 6, {})["reg"] = regs

    def _trk(self, beat, inp):
        if beat["n"] < self.d:
            return
        out = [mat_apply(self.trk, xo, yo) for xo, yo in beat["fir"]]
        self.expected.setdefault(beat["t"] + 18, {})["out"] = (out, beat)
