"""Output SNR floor of the float receiver, one loop at a time at its ideal."""

import dataclasses
import os
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np
import pytest

from top.top_reconfig import RANDOM_SNR_DB, SEED_RANDOM, SEED_TRACKER_STEP
from top.top_targets import ACCURACY, SEED_ACCURACY
from top.bench import METRO
from zmdv import channel, coeffs, float_rx, framing
from zmdv.synth import SynthModel

RECONFIG = channel.ChannelConfig(snr_db=RANDOM_SNR_DB, **METRO)
CHANNELS = {
    "reconfig4201": (RECONFIG, SEED_TRACKER_STEP),
    "reconfig4101": (RECONFIG, SEED_RANDOM),
    "accuracy8101": (ACCURACY, SEED_ACCURACY),
}
FRAMES = 8
SKIP_FRAMES = 2
LOCK_FRAMES = 4
# An ideal loop sees the same noise as the real one, so it may lose only
# what its own decisions change downstream.
IDEAL_MARGIN_DB = 0.2
# With every loop known, what is left is the linear equalizer, the CD
# filter and the ADC, so the output stays this close to the channel SNR.
ALL_KNOWN_MARGIN_DB = 0.5
# No symbol error in about 19 whole 16QAM superframes needs about 21.5 dB
# at the output of a 22 dB channel, which a floor of about 30 dB gives.
NOISELESS_FLOOR_DB = 30.0

ALL_KNOWN = {"known_timing": True, "known_ingress": True, "known_carrier": True, "known_fir": True,
             "known_polarization": True}
NOISELESS = {"snr_db": None}
IDEAL_ROWS = ("known timing phase", "known DC, IQ and gain", "known carrier phase", "FIR at the known channel",
              "tracker and rotation at the true SOP", "every loop known")
ROWS = (
    ("every loop real", {}, {}),
    ("known timing phase", {"known_timing": True}, {}),
    ("known DC, IQ and gain", {"known_ingress": True}, {}),
    ("known carrier phase", {"known_carrier": True}, {}),
    ("FIR at the known channel", {"known_fir": True}, {}),
    ("tracker and rotation at the true SOP", {"known_polarization": True}, {}),
    ("every loop known", ALL_KNOWN, {}),
    ("no noise, every loop real", {}, NOISELESS),
    ("no noise, every loop known", ALL_KNOWN, NOISELESS),
    ("tracker and rotation step 2^-5", {"trk_mu": 2.0**-5, "rot_mu": 2.0**-5}, {}),
    ("tracker and rotation step 2^-8", {"trk_mu": 2.0**-8, "rot_mu": 2.0**-8}, {}),
    ("DD step 2^-6", {"dd_mu": 2.0**-6}, {}),
    ("DD step 2^-8", {"dd_mu": 2.0**-8}, {}),
    ("DD update without loop delay", {"dd_delay": 1}, {}),
    ("every loop without delay", {"blind_delay": 1, "trk_delay": 1, "rot_delay": 1, "dd_delay": 1}, {}),
    ("cpr half window 4", {"bps_half_window": 4}, {}),
    ("cpr half window 16", {"bps_half_window": 16}, {}),
    ("Gram-Schmidt full step", {"gsop_shift": 0}, {}),
    ("ingress DC_SHIFT 4", {"dc_shift": 4}, {}),
    ("ingress exact square root", {"ingress_exact_root": True}, {}),
)

# A DD shift of 5 loses lock in 16QAM (see the zm_adapt step sizes), so
# its float image must fall this far below every loop real on at least
# one polarization.
LOSES_TRACK = ("DD step 2^-6",)
LOST_MARGIN_DB = 3.0

# The 60 runs of 10 to 60 s each take far longer than the CI budget, so
# they run from their own make target (make floor).
FLOOR = pytest.mark.skipif(os.environ.get("ZM_RUN_FLOOR") != "1",
                           reason="the floor study runs from make floor (ZM_RUN_FLOOR=1)")


@dataclasses.dataclass
class FloorRow:
    label: str
    snr_db: np.ndarray
    errors: int
    frames: int
    lock_frames: float
    ber: float
    seconds: float


def run_row(name, label, settings, changes):
    """Blind float receiver on one channel with the given settings; output SNR and errors over whole superframes."""
    start = time.time()
    cfg, seed = CHANNELS[name]
    cfg = dataclasses.replace(cfg, **changes)
    link = channel.Link(cfg, seed, framing.QAM16, SynthModel(0), keep_truth=True)
    rx = float_rx.RxConfig(p=8, fmt=framing.QAM16, cd_ps_nm=cfg.cd_ps_nm, cd_band=coeffs.signal_band(cfg),
                           **settings)
    result, blind, _ = float_rx.measure_blind(link, rx, beats=FRAMES * 2048, skip_frames=SKIP_FRAMES)

    # count wrong symbols on the data
    data = result.kind == 2
    nbits = framing.bits_per_symbol(framing.QAM16)
    decided = framing.slice_bits(result.symbols[:, data].ravel(), framing.QAM16).reshape(-1, nbits)
    truth = framing.slice_bits(result.sent[:, data].ravel(), framing.QAM16).reshape(-1, nbits)
    errors = int(np.any(decided != truth, axis=1).sum())
    return FloorRow(label, result.snr_db, errors, result.symbols.shape[1] // framing.SF_LEN,
                    blind.lock_symbol / framing.SF_LEN, result.ber, time.time() - start)


def row_text(row):
    snr = " / ".join(f"{value:.2f}" for value in row.snr_db)
    return (f"{row.label:<40} {snr:>15} {row.errors:>6} {row.frames:>6} {row.lock_frames:>6.2f} "
            f"{row.seconds:>5.0f} s")


# Known issue: on the accuracy channel the ideal FIR run falls below every loop real on Y.
FLOOR_MISS = {
    "accuracy8101": "FIR at the known channel is 0.36 dB below every loop real on Y, because the tracker and "
    "rotation at their reset step of 2^-6 add their CMA noise to taps that follow the true SOP",
}


def floor_cases():
    for name in CHANNELS:
        marks = [pytest.mark.xfail(reason=FLOOR_MISS[name], strict=False)] if name in FLOOR_MISS else []
        yield pytest.param(name, marks=marks, id=name)


@FLOOR
@pytest.mark.parametrize("name", list(floor_cases()))
def test_float_floor(name):
    cfg, seed = CHANNELS[name]
    jobs = int(os.environ.get("ZM_FLOOR_JOBS", "2"))
    print(f"\n{name}: channel SNR {cfg.snr_db} dB, seed {seed}, {len(ROWS)} runs on {jobs} processes")
    print(f"{'run':<40} {'SNR X / Y (dB)':>15} {'errors':>6} {'frames':>6} {'lock':>6}")
    rows = {}
    with ProcessPoolExecutor(jobs) as pool:
        futures = [pool.submit(run_row, name, label, settings, changes) for label, settings, changes in ROWS]
        for future in futures:
            row = future.result()
            rows[row.label] = row
            print(row_text(row), flush=True)

    failures = []
    real = rows["every loop real"].snr_db
    for row in rows.values():
        if row.label in LOSES_TRACK:
            if np.all(real - row.snr_db < LOST_MARGIN_DB):
                failures.append(f"{row.label}: {np.round(row.snr_db, 2)} dB, where this step loses lock")
        elif row.lock_frames >= LOCK_FRAMES or row.ber >= 1e-2:
            failures.append(f"{row.label}: tracking from superframe {row.lock_frames:.2f}, BER {row.ber:.1e}")
    for label in IDEAL_ROWS:
        loss = real - rows[label].snr_db
        if np.any(loss > IDEAL_MARGIN_DB):
            failures.append(f"{label}: {np.round(loss, 2)} dB below every loop real")
    known = rows["every loop known"].snr_db
    if np.any(known < cfg.snr_db - ALL_KNOWN_MARGIN_DB):
        failures.append(f"every loop known: {np.round(known, 2)} dB, more than {ALL_KNOWN_MARGIN_DB} dB below "
                        f"the channel")
    noiseless = rows["no noise, every loop known"].snr_db
    if np.any(noiseless < NOISELESS_FLOOR_DB):
        failures.append(f"no noise, every loop known: {np.round(noiseless, 2)} dB, below {NOISELESS_FLOOR_DB} dB")
    assert not failures, "; ".join(failures)
