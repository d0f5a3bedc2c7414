"""Bit-exact equalizer beside the float receiver"""

from dataclasses import dataclass, field

import numpy as np

from zmdv import channel, coeffs, float_rx, framing
from zmdv.model import adapt, frame, fxp
from zmdv.model.mimo import MimoModel
from zmdv.synth import SynthModel

# the ingress AGC delivers half the unit power to zm_mimo
INPUT_SCALE = 1024 / np.sqrt(2.0)
OUTPUT_ONE = 1024.0
ACC_ONE = float(1 << 22)
RESET_MU = 0x6686
CTRL_ADAPT = 0x3

# each decision beat waits this many beats at least, so the carrier stage can start in the past
DECISION_LAG = 12
GAIN_WINDOW = 64
SAMPLE_EVERY = 16
# compare from the first beat whose power window holds only adapted output
COMPARE_FROM = 4 * GAIN_WINDOW

# departure limits of each compared quantity
LIMITS = {
    "tracker gain": 0.03,
    "tracker phase": 0.05,
    "rotation gain": 0.03,
    "rotation phase": 0.05,
    "tap energy dB": 0.5,
    "output gain X dB": 0.5,
    "output gain Y dB": 0.5,
}


def matrix_measures(matrix):
    """Gain sqrt|det| and common phase arg(det)/2 of a 2x2 matrix."""
    det = np.linalg.det(matrix)
    return float(np.sqrt(abs(det))), float(np.angle(det) / 2)


def accumulator_matrix(re, im):
    """[a b; -conj b conj a] from the accumulators of a and b."""
    a, b = (np.asarray(re) + 1j * np.asarray(im)) / ACC_ONE
    return np.array([[a, b], [-np.conj(b), np.conj(a)]])


class ModelEqualizer:
    """zm_mimo and zm_adapt models in a closed loop, driven one beat per clock."""

    def __init__(self, cfg, beats):
        self.cfg = cfg
        self.p = cfg.p
        self.mimo = MimoModel(cfg.p, cfg.ntaps, cfg.nphases)
        self.adapt = adapt.AdaptModel(cfg.p, cfg.ntaps, cfg.nphases)
        self.loads = {}
        self.requests = {}
        self.taken = {"stream": 0, "reg": 0, "taps": 0, "trk": 0, "rot": 0}
        self.state = adapt.SEQ_WAIT
        self.stream = np.zeros((2, beats * cfg.p), dtype=complex)
        self.beats = 0
        self.clock_count = 0
        self.carrier = None
        self.carrier_start = None
        self.recovered = np.zeros((2, beats * cfg.p), dtype=complex)

        # decision inputs: the zero-error symbol until the carrier stage runs
        level = adapt.QAM_INNER if cfg.fmt == framing.QAM16 else adapt.REF_LEVEL[adapt.QPSK]
        self.cp_z = np.full((2, beats * cfg.p), level * (1 + 1j))
        self.cp_theta = np.zeros((2, beats * cfg.p), dtype=np.int64)
        self.cp_ready = 0
        self.cp_fed = 0

    def new(self, model, stream):
        events = model.expect[stream]
        start = self.taken[stream]
        self.taken[stream] = len(events)
        return events[start:]

    def request(self, kind, value=0):
        self.requests[kind] = value

    def start_carrier(self, frame_start, freq):
        """Start decisions on the first superframe of this output whose decision beats are not yet fed."""
        fed = (self.cp_fed + 1) * self.p
        first = frame_start + framing.SF_LEN * max(0, -(-(fed - frame_start) // framing.SF_LEN))
        self.carrier = float_rx.CarrierStage(self.cfg, first, freq)
        self.carrier_start = first

    def decision_fields(self):
        """cp_pre and fo_phase inputs of the next decision beat, or None when none is ready."""
        p = self.p
        if self.carrier is None:
            self.cp_ready = max(self.cp_ready, (self.beats - DECISION_LAG) * p)
        else:
            self.cp_ready = max(self.cp_ready, min(self.carrier_start, (self.beats - DECISION_LAG) * p))
            while self.carrier.ready(self.beats * p):
                start, out, back = self.carrier.block(self.stream)
                stop = start + framing.BLK_LEN
                self.recovered[:, start:stop] = out
                self.cp_z[:, start:stop] = out * OUTPUT_ONE
                turns = np.round(self.carrier.total * 1024 / (2 * np.pi)).astype(np.int64)
                self.cp_theta[:, start:stop] = turns % 1024
                self.cp_ready = stop
        n = self.cp_fed
        if (n + 1) * p > self.cp_ready:
            return None
        self.cp_fed += 1
        z = self.cp_z[:, n * p: (n + 1) * p]
        # the token on the first beat commits the format
        token = frame.Tag(token=int(n == 0)).encode(p)
        rec = {"cp_pre_valid": 1, "cp_pre_tag": token, "fo_valid": 1, "fo_phase": 0}
        for pol, name in enumerate("xy"):
            rec[f"cp_pre_{name}i"] = fxp.pack(np.clip(np.round(z[pol].real), -2048, 2047).astype(np.int64), fxp.SW)
            rec[f"cp_pre_{name}q"] = fxp.pack(np.clip(np.round(z[pol].imag), -2048, 2047).astype(np.int64), fxp.SW)
            rec[f"cp_pre_phase_{name}"] = fxp.pack(self.cp_theta[pol, n * p: (n + 1) * p] % 1024, fxp.PHASE_W)
        return rec

    def step(self, z):
        """One clock with the timing recovery output z (2 x 2P, unit power) on the mimo input."""
        t = self.clock_count
        samples = []
        for pol in range(2):
            scaled = z[pol] * INPUT_SCALE
            samples += [np.clip(np.round(scaled.real), -2048, 2047).astype(np.int64),
                        np.clip(np.round(scaled.imag), -2048, 2047).astype(np.int64)]
        rec = {"_clock": t, "tr_valid": 1, "tr_sb": 0, "cm_pend_taps": self.cfg.ntaps, "sy_shift": 0,
               "sy_shift_req": 0}
        rec.update({f"tr_{bus}": fxp.pack(samples[k], fxp.SW) for k, bus in enumerate(("xi", "xq", "yi", "yq"))})
        rec.update(self.loads)
        self.mimo.clock(rec)

        # hand the new mimo beat to adapt
        rec = {"_clock": t, "cfg_ctrl": CTRL_ADAPT, "cfg_adapt_ctrl": adapt.RST_ADAPT_CTRL,
               "cfg_adapt_thr": adapt.RST_ADAPT_THR, "cm_pend_taps": self.cfg.ntaps, "cm_pend_mu": RESET_MU,
               "cm_pend_format": int(self.cfg.fmt == framing.QAM16), "seq_state": self.state, "mi_valid": 0,
               "mi_reg_valid": 0, "cp_pre_valid": 0, "fo_valid": 0, "seq_clear": 0,
               "seq_reseed": int("reseed" in self.requests), "sy_swap_req": int("swap" in self.requests),
               "sy_yshift_req": int("yshift" in self.requests), "sy_yshift": self.requests.get("yshift", 0) & 7,
               "ad_win_req": 0}
        self.requests = {}
        for event in self.new(self.mimo, "stream"):
            rec.update({"mi_valid": 1, "mi_tag": frame.Tag(token=int(self.beats == 0)).encode(self.p)})
            rec.update({f"mi_{bus}": fxp.pack(event[bus], fxp.SW) for bus in ("xi", "xq", "yi", "yq")})
            p = self.p
            self.stream[:, self.beats * p: (self.beats + 1) * p] = (
                np.stack([event["xi"] + 1j * event["xq"], event["yi"] + 1j * event["yq"]]) / OUTPUT_ONE)
            self.beats += 1
        for event in self.new(self.mimo, "reg"):
            rec["mi_reg_valid"] = 1
            rec.update({f"mi_reg_{bus}": fxp.pack(event[f"reg_{bus}"], fxp.SW) for bus in ("xi", "xq", "yi", "yq")})
        decision = self.decision_fields()
        if decision is not None:
            rec.update(decision)
        self.adapt.clock(rec)

        # loads reach mimo in the next clock
        self.loads = {}
        for stream, prefix in (("taps", "ad_taps"), ("trk", "ad_trk"), ("rot", "ad_rot")):
            for event in self.new(self.adapt, stream):
                self.loads[f"{prefix}_load"] = 1
                self.loads[f"{prefix}_re"] = fxp.pack(event[f"{stream}_re"], fxp.TAP_W)
                self.loads[f"{prefix}_im"] = fxp.pack(event[f"{stream}_im"], fxp.TAP_W)
                if stream == "taps":
                    self.loads["ad_taps_mark"] = event["mark"]
        self.clock_count += 1

    def matrices(self):
        a = self.adapt
        taps = (a.taps_re + 1j * a.taps_im) / ACC_ONE
        return accumulator_matrix(a.trk_re, a.trk_im), accumulator_matrix(a.rot_re, a.rot_im), taps


@dataclass
class Trajectory:
    beats: list = field(default_factory=list)
    float_values: dict = field(default_factory=dict)
    model_values: dict = field(default_factory=dict)
    float_tracking: int = None
    model_tracking: int = None
    float_snr: np.ndarray = None
    model_snr: np.ndarray = None

    def add(self, name, beat_value_float, beat_value_model):
        self.float_values.setdefault(name, []).append(beat_value_float)
        self.model_values.setdefault(name, []).append(beat_value_model)

    def departure(self, name, after=0):
        """First sampled beat at or after `after` where the model is off the float by more than the limit, and the
        largest difference from there on."""
        beats = np.array(self.beats)
        diff = np.abs(np.array(self.model_values[name]) - np.array(self.float_values[name]))
        keep = beats >= after
        over = np.nonzero(keep & (diff > LIMITS[name]))[0]
        first = int(beats[over[0]]) if over.size else None
        worst = float(diff[keep].max()) if keep.any() else 0.0
        return first, worst


def output_power_db(stream, beat, p, window=GAIN_WINDOW):
    first = max(0, (beat - window) * p)
    part = stream[:, first: beat * p]
    return 10 * np.log10(np.maximum(np.mean(np.abs(part) ** 2, axis=1), 1e-12))


def snr_of(link, cfg, recovered, start, stop, skip_frames=1):
    """Data SNR per polarization of whole recovered superframes after skip_frames."""
    sf = framing.SF_LEN
    first = start + skip_frames * sf
    count = (stop - first) // sf
    if count < 1:
        return None
    symbols = recovered[:, first: first + count * sf]
    kind = np.tile(framing.KIND, count)
    sent, _ = float_rx._find_sent(link, symbols)
    sent = sent[:, : symbols.shape[1]]
    data = kind == 2
    error = symbols[:, data] - sent[:, data]
    return 10 * np.log10(np.mean(np.abs(sent[:, data]) ** 2, axis=1) / np.mean(np.abs(error) ** 2, axis=1))


def run(channel_cfg, seed, fmt, frames, log=print, skip_frames=1, **rx):
    """Float receiver and bit-exact equalizer on the same timing recovery output; sampled trajectories.

    rx overrides fields of the float receiver configuration, such as p and
    the beats of its RDE change and frame search.
    """
    link = channel.Link(channel_cfg, seed, fmt, SynthModel(0))
    # the float defaults are the images of the reset start tap and of the steps of RESET_MU
    settings = dict(p=8, fmt=fmt, cd_ps_nm=channel_cfg.cd_ps_nm, cd_band=coeffs.signal_band(channel_cfg))
    settings.update(rx)
    cfg = float_rx.RxConfig(**settings)
    beats = frames * framing.SF_LEN // cfg.p
    receiver = float_rx.BlindReceiver(link, cfg, beats)
    model = ModelEqualizer(cfg, beats)
    trajectory = Trajectory()
    rde_from = cfg.rde_after if fmt == framing.QAM16 else None
    for beat in range(beats):
        # sequencer of the model, following the modes of the float receiver
        if model.carrier is not None and model.cp_fed * cfg.p > model.carrier_start:
            model.state = adapt.SEQ_DD
        elif rde_from is not None and beat >= rde_from:
            # FOE keeps the FIR on the blind RDE error at every P, where above P = 8 RDE would take decisions
            model.state = adapt.SEQ_FOE
        elif beat >= cfg.adapt_after:
            model.state = adapt.SEQ_CMA

        z = receiver.step()
        model.step(z)
        for kind, value in receiver.events:
            if kind == "track":
                trajectory.float_tracking = beat
                offset, swap, corr = float_rx.frame_search(
                    model.stream[:, (receiver.search_at) * cfg.p: model.beats * cfg.p], cfg, search_len=receiver.window)
                model.start_carrier(receiver.search_at * cfg.p + offset, np.angle(corr) / (2 * np.pi))
                trajectory.model_tracking = model.carrier_start // cfg.p
                log(f"beat {beat}: float tracks from symbol {value}, model from symbol {model.carrier_start}")
            else:
                model.request(kind, value)
                log(f"beat {beat}: float {kind} {value}, the same requested of the model")

        if beat % SAMPLE_EVERY or beat < COMPARE_FROM:
            continue
        trajectory.beats.append(beat)
        equalizer = receiver.equalizer
        trk, rot, taps = model.matrices()
        for name, f_matrix, m_matrix in (("tracker", equalizer.tracker, trk), ("rotation", equalizer.rotation, rot)):
            f_gain, f_phase = matrix_measures(f_matrix)
            m_gain, m_phase = matrix_measures(m_matrix)
            trajectory.add(f"{name} gain", f_gain, m_gain)
            trajectory.add(f"{name} phase", f_phase, m_phase)
        f_energy = np.sum(np.abs(equalizer.taps) ** 2)
        m_energy = np.sum(np.abs(taps) ** 2) * (INPUT_SCALE / OUTPUT_ONE) ** 2
        trajectory.add("tap energy dB", 10 * np.log10(f_energy), 10 * np.log10(m_energy))
        f_power = output_power_db(receiver.stream, receiver.count, cfg.p)
        m_power = output_power_db(model.stream, model.beats, cfg.p)
        trajectory.add("output gain X dB", f_power[0], m_power[0])
        trajectory.add("output gain Y dB", f_power[1], m_power[1])
        if beat % (framing.SF_LEN // cfg.p // 4) == 0:
            log(f"beat {beat} ({beat * cfg.p / framing.SF_LEN:.2f} SF), model state {model.state}: "
                + ", ".join(f"{name} {trajectory.float_values[name][-1]:+.3f}/{trajectory.model_values[name][-1]:+.3f}"
                            for name in LIMITS))

    if receiver.carrier is not None:
        trajectory.float_snr = snr_of(link, cfg, receiver.recovered, receiver.carrier.frame_start,
                                      receiver.carrier.next, skip_frames)
    if model.carrier is not None:
        trajectory.model_snr = snr_of(link, cfg, model.recovered, model.carrier.frame_start, model.carrier.next,
                                      skip_frames)
    return trajectory


def report(trajectory, settled, log=print):
    """Print each quantity's first departure over the run and after `settled`; return the first one of the run."""
    rows = []
    for name in LIMITS:
        first, worst = trajectory.departure(name)
        late, late_worst = trajectory.departure(name, after=settled)
        rows.append((first if first is not None else 1 << 30, name, first, worst, late, late_worst))
    rows.sort()
    log(f"departures from the float trajectory, over the run and from beat {settled} on")
    log(f"{'quantity':<18} {'limit':>6} {'leaves at beat':>15} {'superframe':>10} {'largest':>8} "
        f"{'after: leaves at':>17} {'largest':>8}")
    for _, name, first, worst, late, late_worst in rows:
        where = "stays" if first is None else str(first)
        superframe = "" if first is None else f"{first * 8 / framing.SF_LEN:.2f}"
        late_where = "stays" if late is None else str(late)
        log(f"{name:<18} {LIMITS[name]:>6} {where:>15} {superframe:>10} {worst:>8.3f} {late_where:>17} {late_worst:>8.3f}")
    first = rows[0]
    return (first[1], first[2]) if first[2] is not None else (None, None)
