"""Unit checks of zm_sync: search, alignment, swap, Y shift, tags, training check, reset, model replay."""

import cmath
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, ReadOnly

from zmdv import boundary

P = int(os.environ.get("ZM_PARAMS", "P=8").split("=")[1].split(",")[0])
SEED_X = 0x5D2C47
SEED_Y = 0x1B6E93
BEATS_SF = 16384 // P
B = 64 // P
HOLD = -(-68 // P)
TAG_REFX = 36
TAG_REFY = 36 + 2 * P
AMP = 724


def lfsr_bits(seed, n):
    state = seed
    out = []
    for _ in range(n):
        msb = (state >> 22) & 1
        out.append(msb)
        state = ((state << 1) & 0x7FFFFF) | (msb ^ ((state >> 17) & 1))
    return out


BITS = {"x": lfsr_bits(SEED_X, 638), "y": lfsr_bits(SEED_Y, 638)}


def ref_symbol(pol, index):
    bits = BITS[pol]
    return complex(AMP if bits[2 * index] == 0 else -AMP, AMP if bits[2 * index + 1] == 0 else -AMP)


def model_tag_fields(beat):
    """Frame fields of a beat index: trn, plt, sof, refx, refy."""
    trn = beat < B
    plt = (not trn) and beat % B == 0
    refx = refy = 0
    if trn:
        for k in range(P):
            m = beat * P + k
            refx |= (BITS["x"][2 * m] | (BITS["x"][2 * m + 1] << 1)) << (2 * k)
            refy |= (BITS["y"][2 * m] | (BITS["y"][2 * m + 1] << 1)) << (2 * k)
    elif plt:
        p = beat // B - 1
        refx = BITS["x"][128 + 2 * p] | (BITS["x"][129 + 2 * p] << 1)
        refy = BITS["y"][128 + 2 * p] | (BITS["y"][129 + 2 * p] << 1)
    return trn, plt, beat == 0, refx, refy


def pack(values, width=12):
    word = 0
    for lane, v in enumerate(values):
        word |= (int(round(v)) & ((1 << width) - 1)) << (width * lane)
    return word


class Stream:
    """Symbol stream with a training inserted at a position, per output."""

    def __init__(self, rng, length, pos_x, pos_y, ref_x="x", ref_y="y", freq=0.0, noise=0.0):
        self.x, self.y = [], []
        for n in range(length):
            rot = cmath.exp(2j * cmath.pi * freq * n)
            for out, pos, ref in ((self.x, pos_x, ref_x), (self.y, pos_y, ref_y)):
                k = n - pos if pos is not None else -1
                if 0 <= k < 64:
                    s = ref_symbol(ref, k)
                else:
                    s = complex(rng.choice((-AMP, AMP)), rng.choice((-AMP, AMP)))
                s = s * rot + complex(rng.gauss(0, noise), rng.gauss(0, noise))
                out.append(s)


async def reset(dut, seq_state=3):
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    for name in ("mi_valid", "mi_xi", "mi_xq", "mi_yi", "mi_yq", "mi_tag", "mi_shift", "cp_valid",
                 "cp_xi", "cp_xq", "cp_yi", "cp_yq", "cp_tag", "seq_clear"):
        getattr(dut, name).value = 0
    dut.cfg_sync_ctrl.value = 0x3003_0800
    dut.cfg_sync_seed_x.value = SEED_X
    dut.cfg_sync_seed_y.value = SEED_Y
    dut.seq_state.value = seq_state
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


class Mimo:
    """Stand-in for the mimo output: applies the shift and marks beats as mimo does."""

    def __init__(self, dut, stream):
        self.dut = dut
        self.stream = stream
        self.shift = 0
        self.input_beat = 0
        self.mark_pending = False
        self.events = []
        self.beats = 0
        self.tags = []

    async def run(self, beats, valid_rate=1.0, rng=None, on_clock=None):
        dut = self.dut
        for _ in range(beats):
            await FallingEdge(dut.clk)
            valid = rng is None or rng.random() < valid_rate
            dut.mi_valid.value = int(valid)
            mark = False
            if valid:
                start = self.input_beat * P + self.shift
                lanes_x = self.stream.x[start:start + P]
                lanes_y = self.stream.y[start:start + P]
                dut.mi_xi.value = pack([v.real for v in lanes_x])
                dut.mi_xq.value = pack([v.imag for v in lanes_x])
                dut.mi_yi.value = pack([v.real for v in lanes_y])
                dut.mi_yq.value = pack([v.imag for v in lanes_y])
                mark = self.mark_pending
                self.mark_pending = False
                self.input_beat += 1
            dut.mi_tag.value = 4 if mark else 0
            dut.mi_shift.value = self.shift
            await RisingEdge(dut.clk)
            await ReadOnly()
            if valid:
                tag = int(dut.sy_tag.value)
                self.tags.append((self.beats, tag))
                self.beats += 1
            for name in ("sy_corr_valid", "sy_shift_req", "sy_swap_req", "sy_yshift_req", "sy_rebase",
                         "sy_frame_ok", "sy_frame_miss", "sy_quad_valid"):
                if int(getattr(dut, name).value) == 1:
                    self.events.append((name, self.beats - 1, self.snapshot(name)))
            if int(dut.sy_shift_req.value) == 1:
                self.shift = int(dut.sy_shift.value)
                self.mark_pending = True
            if int(dut.sy_swap_req.value) == 1:
                self.mark_pending = True
            if on_clock is not None:
                on_clock(self)
        await FallingEdge(dut.clk)
        dut.mi_valid.value = 0

    def snapshot(self, name):
        dut = self.dut
        if name == "sy_corr_valid":
            return (dut.sy_corr_re.value.to_signed(), dut.sy_corr_im.value.to_signed())
        if name == "sy_shift_req":
            return int(dut.sy_shift.value)
        if name == "sy_yshift_req":
            return dut.sy_yshift.value.to_signed()
        if name == "sy_rebase":
            return (int(dut.sy_tag.value) >> 24) & 0xFFF
        if name == "sy_quad_valid":
            return (int(dut.sy_quad_x.value), int(dut.sy_quad_y.value))
        return None

    def first(self, name):
        for event in self.events:
            if event[0] == name:
                return event
        return None


def check_tags(dut, tags, start, first_index, first_sf):
    """Every tag from list position start must follow the flywheel from first_index."""
    index, sf = first_index, first_sf
    for number, tag in tags[start:]:
        trn, plt, sof, refx, refy = model_tag_fields(index)
        assert (tag >> 3) & 1 == trn, f"beat {number} trn"
        assert (tag >> 4) & 1 == plt, f"beat {number} plt"
        assert (tag >> 5) & 1 == sof, f"beat {number} sof"
        assert (tag >> 8) & 0xFFFF == sf, f"beat {number} sf {(tag >> 8) & 0xFFFF} != {sf}"
        assert (tag >> 24) & 0xFFF == index, f"beat {number} index {(tag >> 24) & 0xFFF} != {index}"
        assert (tag >> TAG_REFX) & ((1 << 2 * P) - 1) == refx, f"beat {number} ref_x"
        assert (tag >> TAG_REFY) & ((1 << 2 * P) - 1) == refy, f"beat {number} ref_y"
        index += 1
        if index == BEATS_SF:
            index = 0
            sf = (sf + 1) & 0xFFFF
        if index == 0 and number != tags[start][0]:
            pass


async def acquire(dut, lane, beat, shift=0, swap=False, gaps=False, freq=0.1, ydelay=0, seed=3):
    rng = random.Random(seed)
    pos = beat * P + lane
    ref_x, ref_y = ("y", "x") if swap else ("x", "y")
    stream = Stream(rng, (beat + 200) * P + 2 * P, pos + shift, pos + shift + ydelay, ref_x, ref_y,
                    freq=freq, noise=30)
    mimo = Mimo(dut, stream)
    mimo.shift = shift
    await mimo.run(beat + 120, valid_rate=0.7 if gaps else 1.0, rng=rng if gaps else None)
    return mimo


@cocotb.test()
async def reset_state(dut):
    """Outputs are quiet after reset and the first beat is superframe 0, beat 0."""
    await reset(dut, seq_state=0)
    for name in ("sy_valid", "sy_shift_req", "sy_swap_req", "sy_yshift_req", "sy_corr_valid", "sy_found",
                 "sy_frame_ok", "sy_frame_miss", "sy_rebase", "sy_quad_valid"):
        assert int(getattr(dut, name).value) == 0, name
    assert int(dut.sy_misses.value) == 0
    rng = random.Random(1)
    mimo = Mimo(dut, Stream(rng, 40 * P, None, None))
    await mimo.run(30)
    dut._log.info("checking %d tags from the first beat after reset", len(mimo.tags))
    check_tags(dut, mimo.tags, 0, 0, 0)


@cocotb.test()
async def find_and_rebase(dut):
    """A training at lane 3 of beat 40 is found, aligned and rebased."""
    await reset(dut)
    mimo = await acquire(dut, 3, 40)
    corr = mimo.first("sy_corr_valid")
    assert corr is not None, "no detection"
    angle = cmath.phase(complex(*corr[2])) / (2 * cmath.pi)
    dut._log.info("detected after beat %d, angle %.4f turn", corr[1], angle)
    assert abs(angle - 0.1) < 0.01
    assert mimo.first("sy_shift_req")[2] == 3
    rebase = mimo.first("sy_rebase")
    assert rebase is not None, "no rebase"
    assert rebase[2] == rebase[1] - 40, f"rebase index {rebase[2]} at beat {rebase[1]}"
    assert mimo.first("sy_swap_req") is None
    assert int(dut.sy_found.value) == 1
    position = [n for n, (number, _) in enumerate(mimo.tags) if number == rebase[1]][0]
    check_tags(dut, mimo.tags, position, rebase[2], (mimo.tags[position - 1][1] >> 8) & 0xFFFF)
    dut._log.info("tags follow the rebased count for %d beats", len(mimo.tags) - position)


@cocotb.test()
async def wrap_with_gaps(dut):
    """An old shift plus the found lane passes P, with random gaps in the stream."""
    await reset(dut)
    mimo = await acquire(dut, P - 2, 37, shift=3, gaps=True, seed=11)
    shift = mimo.first("sy_shift_req")
    assert shift is not None, "no alignment"
    assert shift[2] == (3 + P - 2) % P, f"shift {shift[2]}"
    rebase = mimo.first("sy_rebase")
    assert rebase is not None, "no rebase"
    assert rebase[2] == rebase[1] - 38, f"rebase index {rebase[2]} at beat {rebase[1]}"
    dut._log.info("wrapped alignment rebased beat %d to index %d", rebase[1], rebase[2])


@cocotb.test()
async def swapped_outputs(dut):
    """Crossed references order a row exchange after the rebase."""
    await reset(dut)
    mimo = await acquire(dut, 5, 30, swap=True, freq=-0.2)
    corr = mimo.first("sy_corr_valid")
    assert corr is not None
    angle = cmath.phase(complex(*corr[2])) / (2 * cmath.pi)
    assert abs(angle + 0.2) < 0.01, angle
    rebase = mimo.first("sy_rebase")
    swap = mimo.first("sy_swap_req")
    dut._log.info("events %s state %d", [(e[0], e[1]) for e in mimo.events], (int(dut.sy_status.value) >> 8) & 0xF)
    assert swap is not None and rebase is not None
    assert swap[1] == rebase[1]
    assert int(dut.sy_found.value) == 1
    assert (int(dut.sy_status.value) >> 2) & 1 == 1
    dut._log.info("swap ordered with the rebase at beat %d", rebase[1])


@cocotb.test()
async def y_one_symbol_late(dut):
    """Y one symbol behind X gives a Y row shift and no alignment."""
    await reset(dut)
    mimo = await acquire(dut, 2, 30, ydelay=1)
    yshift = mimo.first("sy_yshift_req")
    assert yshift is not None, "no Y shift"
    assert yshift[2] == 1, f"yshift {yshift[2]}"
    assert mimo.first("sy_corr_valid") is None
    assert mimo.first("sy_shift_req") is None
    assert int(dut.sy_found.value) == 0
    dut._log.info("Y row shift of %d ordered", yshift[2])


@cocotb.test()
async def y_shift_disabled(dut):
    """With YALIGN clear the unit aligns on the winner."""
    await reset(dut)
    dut.cfg_sync_ctrl.value = 0x3002_0800
    mimo = await acquire(dut, 2, 30, ydelay=-2)
    assert mimo.first("sy_yshift_req") is None
    assert mimo.first("sy_rebase") is not None


@cocotb.test()
async def no_training_no_detection(dut):
    """Random data never passes the default threshold."""
    await reset(dut)
    rng = random.Random(9)
    mimo = Mimo(dut, Stream(rng, 300 * P, None, None, noise=30))
    await mimo.run(280)
    assert mimo.events == [], mimo.events[:3]
    assert (int(dut.sy_status.value) >> 8) & 0xF == 1


@cocotb.test()
async def near_zero_no_detection(dut):
    """A few LSB of DC that steps every 40 symbols never passes, though its unit differentials agree."""
    await reset(dut)
    rng = random.Random(5)
    stream = Stream(rng, 0, None, None)
    for out in (stream.x, stream.y):
        for _ in range(300 * P // 40 + 1):
            level = complex(rng.randint(-6, 2), rng.randint(-6, 2))
            out.extend([level] * 40)
    mimo = Mimo(dut, stream)
    await mimo.run(280)
    assert mimo.events == [], mimo.events[:3]
    assert (int(dut.sy_status.value) >> 8) & 0xF == 1


def training_beats(rng, quad_x, quad_y, errors=0, sf=0):
    """cp beats of one training with a quadrant rotation and symbol errors."""
    beats = []
    wrong = set(rng.sample(range(64), errors))
    for beat in range(B):
        trn, plt, sof, refx, refy = model_tag_fields(beat)
        tag = (1 << 3) | (int(sof) << 5) | (sf << 8) | (beat << 24) | (refx << TAG_REFX) | (refy << TAG_REFY)
        xs, ys = [], []
        for k in range(P):
            m = beat * P + k
            sx = ref_symbol("x", m) * (1j ** quad_x)
            sy = ref_symbol("y", m) * (1j ** quad_y)
            if m in wrong:
                sx *= 1j
            xs.append(sx)
            ys.append(sy)
        beats.append((tag, xs, ys))
    return beats


async def drive_cp(dut, beats):
    for tag, xs, ys in beats:
        await FallingEdge(dut.clk)
        dut.cp_valid.value = 1
        dut.cp_tag.value = tag
        dut.cp_xi.value = pack([v.real for v in xs])
        dut.cp_xq.value = pack([v.imag for v in xs])
        dut.cp_yi.value = pack([v.real for v in ys])
        dut.cp_yq.value = pack([v.imag for v in ys])
    await FallingEdge(dut.clk)
    dut.cp_valid.value = 0
    pulses = {"ok": 0, "miss": 0, "quad": None}
    for _ in range(12):
        await RisingEdge(dut.clk)
        await ReadOnly()
        pulses["ok"] += int(dut.sy_frame_ok.value)
        pulses["miss"] += int(dut.sy_frame_miss.value)
        if int(dut.sy_quad_valid.value):
            pulses["quad"] = (int(dut.sy_quad_x.value), int(dut.sy_quad_y.value))
    return pulses


@cocotb.test()
async def training_check(dut):
    """Quadrants come from every passing check, misses are counted."""
    await reset(dut)
    rng = random.Random(4)
    await acquire(dut, 1, 20)
    assert int(dut.sy_found.value) == 1
    result = await drive_cp(dut, training_beats(rng, 3, 1, errors=10))
    dut._log.info("first check: %s", result)
    assert result == {"ok": 1, "miss": 0, "quad": (3, 1)}
    result = await drive_cp(dut, training_beats(rng, 0, 0, errors=17))
    dut._log.info("second check with 17 errors: %s", result)
    assert result == {"ok": 0, "miss": 1, "quad": None}
    result = await drive_cp(dut, training_beats(rng, 2, 2, errors=16))
    dut._log.info("third check with 16 errors: %s", result)
    assert result == {"ok": 1, "miss": 0, "quad": (2, 2)}
    assert int(dut.sy_misses.value) == 1
    if B > 1:
        broken = training_beats(rng, 0, 0)
        del broken[1]
        result = await drive_cp(dut, broken)
        assert result == {"ok": 0, "miss": 0, "quad": None}, result


@cocotb.test()
async def reset_mid_search(dut):
    """A reset during the hold window clears the search; the first beat after it is counted."""
    await reset(dut)
    rng = random.Random(5)
    stream = Stream(rng, 200 * P, 30 * P + 1, 30 * P + 1, noise=30)
    mimo = Mimo(dut, stream)

    def hit_reset(model):
        if (int(dut.sy_status.value) >> 8) & 0xF == 2 and not getattr(model, "done", False):
            model.done = True
            model.reset_at = model.beats

    mimo.done = False
    await mimo.run(75, on_clock=hit_reset)
    assert mimo.done, "hold window never opened"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    for name in ("sy_valid", "sy_found", "sy_corr_valid", "sy_shift_req"):
        assert int(getattr(dut, name).value) == 0, name
    assert (int(dut.sy_status.value) >> 8) & 0xF == 0
    dut.rst_n.value = 1
    dut.mi_valid.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.sy_valid.value) == 1, "beat in the first clock after reset was lost"
    first = int(dut.sy_tag.value)
    assert (first >> 24) & 0xFFF == 0 and (first >> 8) & 0xFFFF == 0
    mimo.tags = []
    mimo.beats = 0
    await mimo.run(20)
    check_tags(dut, mimo.tags, 0, 1, 0)
    dut._log.info("beat in the first clock after reset tagged superframe 0 beat 0")


@cocotb.test()
async def clear_keeps_counter(dut):
    """seq_clear drops the frame but the flywheel keeps counting."""
    await reset(dut)
    mimo = await acquire(dut, 3, 25)
    assert int(dut.sy_found.value) == 1
    last = mimo.tags[-1][1]
    await FallingEdge(dut.clk)
    dut.seq_clear.value = 1
    await FallingEdge(dut.clk)
    dut.seq_clear.value = 0
    assert int(dut.sy_found.value) == 0
    index = (last >> 24) & 0xFFF
    sf = (last >> 8) & 0xFFFF
    mimo.tags = []
    await mimo.run(10)
    index += 1
    if index == BEATS_SF:
        index, sf = 0, sf + 1
    check_tags(dut, mimo.tags, 0, index, sf)


def insert_training(stream, pos, rng, freq=0.0, noise=30.0):
    """Overwrite 64 symbols of both outputs from pos with their own trainings."""
    for out, ref in ((stream.x, "x"), (stream.y, "y")):
        for k in range(64):
            n = pos + k
            rot = cmath.exp(2j * cmath.pi * freq * n)
            out[n] = ref_symbol(ref, k) * rot + complex(rng.gauss(0, noise), rng.gauss(0, noise))


async def replay_search(dut, stream, beats, frame_at, seed, valid_rate=1.0):
    """Run a search from beat frame_at and compare every output event with the model."""
    probe = boundary.Probe(dut, ["sync"], P).start()
    rng = random.Random(seed)
    mimo = Mimo(dut, stream)
    gaps = rng if valid_rate < 1.0 else None
    await mimo.run(frame_at, valid_rate=valid_rate, rng=gaps)
    dut.seq_state.value = 3
    await mimo.run(beats - frame_at, valid_rate=valid_rate, rng=gaps)
    await RisingEdge(dut.clk)
    probe.stop()
    mismatch, summary = boundary.check("sync", probe.records[1:], P)
    dut._log.info("events compared with the model: %s", summary)
    assert mismatch is None, str(mismatch)
    assert summary["corr"] > 0, "no detection was compared"
    return mimo


@cocotb.test()
async def search_warmup_against_model(dut):
    """A training inside the warm-up of a search is skipped, and the next one is found, as in the model."""
    await reset(dut, seq_state=2)
    rng = random.Random(31)
    early = P + 3
    late = 90 * P + 3
    stream = Stream(rng, 200 * P, early, early, freq=0.03, noise=30)
    insert_training(stream, late, rng, freq=0.03)
    mimo = await replay_search(dut, stream, (late + 64) // P + 2 * HOLD + 30, 2, 31)
    shift = mimo.first("sy_shift_req")
    assert shift is not None and shift[2] == late % P, f"aligned on {shift}, not on the training at {late}"
    dut._log.info("training at symbol %d skipped in the warm-up, training at %d found", early, late)


@cocotb.test()
async def search_gaps_against_model(dut):
    """Detection, alignment and rebase with gaps and a Y row shift equal the model."""
    await reset(dut, seq_state=2)
    rng = random.Random(32)
    first = 40 * P + 6
    second = 200 * P + 1
    stream = Stream(rng, 340 * P, first, first + 1, freq=-0.11, noise=30)
    insert_training(stream, second, rng, freq=-0.11)
    await replay_search(dut, stream, int(((second + 64) // P + 2 * HOLD + 30) / 0.8), 1, 32, valid_rate=0.8)


@cocotb.test()
async def window_energy(dut):
    """Every window energy from the running sums equals the sum of its 63 magnitudes, with gaps."""
    await reset(dut)
    dut.cfg_sync_ctrl.value = 0x3003_0FFF
    rng = random.Random(33)
    beats = 120
    # uniform symbols, then full-scale corners, whose windows come near the largest energy
    symbols = [[complex(rng.randint(-2048, 2047), rng.randint(-2048, 2047)) if n < P * beats // 2 else
                complex(rng.choice((-2048, 2047)), rng.choice((-2048, 2047))) for n in range(P * beats)]
               for _ in range(2)]
    mags = []
    for out in symbols:
        q = [(int(s.real) >> 4, int(s.imag) >> 4) for s in out]
        row = []
        for n, (qi, qq) in enumerate(q):
            pi, pq = q[n - 1] if n > 0 else (0, 0)
            dr = (qi * pi + qq * pq) >> 6
            di = (qq * pi - qi * pq) >> 6
            row.append(max(abs(dr), abs(di)) + (min(abs(dr), abs(di)) >> 1))
        mags.append(row)
    valid_at = []
    energy = {}
    clock = 0
    sent = 0
    while sent < beats or clock < valid_at[-1] + 12:
        await FallingEdge(dut.clk)
        valid = sent < beats and rng.random() < 0.7
        dut.mi_valid.value = int(valid)
        if valid:
            for part, out in enumerate(symbols):
                lanes = out[sent * P:(sent + 1) * P]
                getattr(dut, ("mi_xi", "mi_yi")[part]).value = pack([v.real for v in lanes])
                getattr(dut, ("mi_xq", "mi_yq")[part]).value = pack([v.imag for v in lanes])
            valid_at.append(clock)
            sent += 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        energy[clock] = [int(dut.u_corr.cr_a_c9[pol].value) for pol in range(2)]
        clock += 1
    await FallingEdge(dut.clk)
    dut.mi_valid.value = 0
    warm = (62 + P - 1) // P + 1
    checked = 0
    for beat, at in enumerate(valid_at):
        if beat < warm:
            continue
        for pol in range(2):
            word = energy[at + 8][pol]
            for lane in range(P):
                last = beat * P + lane
                want = sum(mags[pol][last - 62:last + 1])
                have = (word >> (16 * lane)) & 0xFFFF
                assert have == want, f"beat {beat} pol {pol} lane {lane}: energy {have}, sum {want}"
                checked += 1
    assert (int(dut.sy_status.value) >> 8) & 0xF == 1, "the search did not stay in SEARCH"
    dut._log.info("%d window energies equal their sums, largest %d", checked,
                  max(sum(row[k - 62:k + 1]) for row in mags for k in range(62, len(row))))


def exact_sum(out, first, ref):
    """Full precision sum of a window from the packed symbols, as the spec defines it."""
    bits = BITS[ref]
    quad = [{(0, 0): 0, (1, 0): 1, (1, 1): 2, (0, 1): 3}[(bits[2 * k], bits[2 * k + 1])] for k in range(64)]
    total = 0j
    for k in range(1, 64):
        now, before = out[first + k], out[first + k - 1]
        a = complex(int(round(now.real)) >> 4, int(round(now.imag)) >> 4)
        b = complex(int(round(before.real)) >> 4, int(round(before.imag)) >> 4)
        prod = a * b.conjugate()
        total += complex(int(prod.real) >> 6, int(prod.imag) >> 6) * (-1j) ** ((quad[k] - quad[k - 1]) % 4)
    return total


@cocotb.test()
async def coarse_tie_goes_to_xx(dut):
    """Equal coarse sums on both outputs pick XX, though YY is louder, and report the XX sum."""
    await reset(dut, seq_state=2)
    rng = random.Random(34)
    pos = 30 * P + 5
    stream = Stream(rng, 120 * P, pos, pos, freq=0.07, noise=3)
    stream.x = [v * 0.4 for v in stream.x]
    mimo = await replay_search(dut, stream, (pos + 64) // P + 2 * HOLD + 30, 2, 34)
    corr = mimo.first("sy_corr_valid")
    c_xx = exact_sum(stream.x, pos, "x")
    c_yy = exact_sum(stream.y, pos, "y")
    dut._log.info("C of XX %s, of YY %s, reported %s", c_xx, c_yy, corr[2])
    assert abs(c_yy) > 2 * abs(c_xx)
    assert complex(*corr[2]) == c_xx, f"reported {corr[2]}, XX sum {c_xx}"
    assert mimo.first("sy_swap_req") is None and mimo.first("sy_shift_req")[2] == pos % P
