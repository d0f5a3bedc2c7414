"""adapt model: window, pushes, row operations and the singularity detector."""

import numpy as np

from model_drive import run
from zmdv.model import adapt

NTAPS = 15


def idle(**extra):
    rec = {"mi_valid": 0, "mi_tag": 0, "cm_pend_taps": NTAPS, "cfg_ctrl": 0, "cfg_adapt_ctrl": 0x20,
           "seq_clear": 0, "seq_reseed": 0, "sy_swap_req": 0, "ad_win_req": 0, "ad_win_we": 0,
           "ad_win_addr": 0, "ad_win_wdata": 0}
    rec.update(extra)
    return rec


def window_access(records, write, index, data=0, hold=2):
    for k in range(hold):
        records.append(idle(ad_win_req=1, ad_win_we=write, ad_win_addr=index, ad_win_wdata=data))
    records.append(idle())


def word(re, im):
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16)


def test_write_push_and_timing():
    records = []
    rng = np.random.default_rng(1)
    taps = rng.integers(-9000, 9000, (2, 4, NTAPS))
    for f in range(4):
        for n in range(NTAPS):
            window_access(records, 1, f * 32 + n, word(int(taps[0, f, n]), int(taps[1, f, n])))
    window_access(records, 0, 2 * 32 + 3)
    window_access(records, 0, 15)        # n = NTAPS is refused
    window_access(records, 1, 300, 5)    # not a listed word
    push_clock = len(records)
    window_access(records, 1, adapt.WORD_PUSH, adapt.PUSH_TAPS | adapt.PUSH_ROT)
    records += [idle() for _ in range(20)]
    model = run(adapt.AdaptModel(8, NTAPS), records)
    answers = model.expect["window"]
    assert all(a["err"] == 0 for a in answers[: 4 * NTAPS])
    assert answers[4 * NTAPS]["rdata"] == word(int(taps[0, 2, 3]), int(taps[1, 2, 3]))
    assert [a["err"] for a in answers[4 * NTAPS + 1: 4 * NTAPS + 3]] == [1, 1]
    loads = model.expect["taps"]
    assert len(loads) == 1 and loads[0]["clock"] == push_clock + adapt.TAPS_DELAY
    assert np.array_equal(loads[0]["taps_re"], taps[0].reshape(-1))
    assert model.expect["rot"][0]["clock"] == push_clock + adapt.ROT_DELAY
    assert not model.expect["trk"]


def test_reseed_and_swap():
    rng = np.random.default_rng(2)
    records = []
    taps = rng.integers(-9000, 9000, (2, 4, NTAPS))
    taps[1, 0, 0] = -32768
    for f in range(4):
        for n in range(NTAPS):
            window_access(records, 1, f * 32 + n, word(int(taps[0, f, n]), int(taps[1, f, n])))
    records.append(idle(seq_reseed=1))
    records += [idle() for _ in range(20)]
    records.append(idle(sy_swap_req=1))
    records += [idle() for _ in range(20)]
    model = run(adapt.AdaptModel(8, NTAPS), records)
    reseed, swap = model.expect["taps"]
    re = reseed["taps_re"].reshape(4, NTAPS)
    im = reseed["taps_im"].reshape(4, NTAPS)
    h = taps[0] + 1j * taps[1]
    assert np.array_equal(re[3] + 1j * im[3], np.conj(h[0][::-1]).real + 1j * np.clip(-h[0][::-1].imag, -32768, 32767))
    assert np.array_equal(re[2], -h[1][::-1].real) and np.array_equal(im[2], h[1][::-1].imag)
    assert reseed["mark"] == 1 and reseed["reseed"] == 1 and swap["reseed"] == 0
    sre = swap["taps_re"].reshape(4, NTAPS)
    assert np.array_equal(sre[[2, 3, 0, 1]], re)
    assert len(model.expect["trk"]) == 2


def test_singularity_detector():
    model = adapt.AdaptModel(8, NTAPS)
    assert model.detector({}) == 256
    records = [idle(cfg_ctrl=2, ad_win_req=1, ad_win_we=1, ad_win_addr=3 * 32 + 7), idle(cfg_ctrl=2)]
    run(model, records)
    assert model.expect["window"][0]["err"] == 1, "writes are refused while the adaptation owns the taps"
    # zeroing the centre tap of hyy makes the response singular
    owner_free = adapt.AdaptModel(8, NTAPS)
    records = []
    window_access(records, 1, 3 * 32 + 7, 0)
    records += [idle(cfg_ctrl=2) for _ in range(12)]
    run(owner_free, records)
    assert len(owner_free.expect["singular"]) == 1
