"""Short resets of one unit from random register state, with traffic and an access after each."""

import json
import os
import random
import re

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model_rtl_tb import Stimulus
from zmdv import boundary
from zmdv.model import frame, fxp
from zmdv.sim import RTL, params_from_env

CLOCKS = int(os.environ.get("ZM_MODEL_CLOCKS", "600"))
RESET_CLOCKS = 2

# window of each unit that has one: request, write, address, data, acknowledge, word read
WINDOWS = {
    "cdeq": ("cd_win_req", "cd_win_we", "cd_win_addr", "cd_win_wdata", "cd_win_ack", 1),
    "adapt": ("ad_win_req", "ad_win_we", "ad_win_addr", "ad_win_wdata", "ad_win_ack", 0),
    "mon": ("mo_win_req", "mo_win_we", "mo_win_addr", "mo_win_wdata", "mo_win_ack", 0),
}

# stream input of each unit: valid, and whether its token rides on a sideband or a frame tag
STREAM_IN = {
    "ingress": ("adc_valid", None),
    "cdeq": ("ig_valid", "ig_sb"),
    "tr": ("cd_valid", "cd_sb"),
    "mimo": ("tr_valid", "tr_sb"),
    "sync": ("mi_valid", "mi_tag"),
    "foe": ("sy_valid", "sy_tag"),
    "cpr": ("fo_valid", "fo_tag"),
    "demap": ("cp_valid", "cp_tag"),
    "mon": ("cp_valid", "cp_tag"),
}

# control strobes raised with the first beat after a reset
STROBES = {
    "mimo": ("sy_shift_req",),
    "foe": ("sy_corr_valid",),
    "cpr": ("sy_quad_valid",),
    "mon": ("sy_frame_miss", "cp_uncorrectable"),
    "adapt": ("sy_swap_req",),
}


def ports(unit, direction):
    """Port names of one direction of a unit's top module, read from its source."""
    text = (RTL / unit / f"zm_{unit}.v").read_text()
    text = re.sub(r"//.*", "", text)
    start = text.index("module")
    header = set(re.findall(r"\w+", text[start:text.index(");", start)]))
    pattern = rf"\b{direction}\s+(?:wire|reg)?\s*(?:signed\s+)?(?:\[[^\]]*\]\s*)?(\w+)"
    # function arguments are declared the same way, but only ports are in the header
    return [name for name in dict.fromkeys(re.findall(pattern, text)) if name in header]


def output_ports(unit):
    return ports(unit, "output")


def quiet_inputs(dut, unit):
    """Drive every input but the clock and reset to zero, so no input keeps its random start value."""
    for name in ports(unit, "input"):
        if name not in ("clk", "rst_n"):
            getattr(dut, name).value = 0


def first_access(unit, stimulus, rec, lane):
    """Turn the record of the first clock after a reset into a control access."""
    valid, token_field = STREAM_IN.get(unit, (None, None))
    if unit == "ingress":
        rec.update({"adc_valid": 1, "cm_tok": 1, "cm_tok_lane": lane})
    elif token_field and token_field.endswith("_sb"):
        rec[valid] = 1
        rec[token_field] = frame.sideband(token=1, lane=lane)
    elif token_field:
        rec[valid] = 1
        rec[token_field] = stimulus.symbol_tag(1)
    for name in STROBES.get(unit, ()):
        rec[name] = 1


class WindowMaster:
    """One read on a unit window, held until it is acknowledged."""

    def __init__(self, dut, names):
        self.dut = dut
        self.req, self.we, self.addr, self.wdata, self.ack, self.word = names
        self.busy = False
        self.waits = 0
        self.answers = []

    def start(self):
        self.busy = True
        self.waits = 0

    def drive(self):
        dut = self.dut
        getattr(dut, self.req).value = int(self.busy)
        getattr(dut, self.we).value = 0
        getattr(dut, self.addr).value = self.word
        getattr(dut, self.wdata).value = 0

    def sample(self):
        if self.busy and int(getattr(self.dut, self.ack).value):
            self.answers.append(self.waits)
            self.busy = False
        elif self.busy:
            self.waits += 1


async def record_outputs(dut, names, records):
    """Every output port and the reset once per clock, after the rising edge settles."""
    handles = [(name, getattr(dut, name)._handle.get_signal_val_binstr) for name in names]
    reset = dut.rst_n._handle.get_signal_val_binstr
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        rec = {"rst_n": int(reset(), 2)}
        for name, read in handles:
            text = read()
            rec[name] = int(text, 2) if set(text) <= {"0", "1"} else text
        records.append(rec)


@cocotb.test()
async def short_resets(dut):
    """Two-clock resets at power-on and in mid-traffic, each followed by an access in its first clock."""
    unit = os.environ["ZM_MODEL_UNIT"]
    params = params_from_env()
    p = params["P"]
    ntaps = params.get("NTAPS", 15)
    nphases = params.get("NPHASES", 32)
    seed = int(os.environ.get("ZM_SEED", "1"))
    rng = np.random.default_rng(seed)
    stimulus = Stimulus(unit, p, ntaps, nphases, rng)
    model = boundary.MODELS[unit](p, ntaps, nphases)
    inputs = [n for n in model.INPUTS if hasattr(dut, n)]
    window = WindowMaster(dut, WINDOWS[unit]) if unit in WINDOWS else None
    strobes = [n for n in STROBES.get(unit, ()) if n not in inputs and hasattr(dut, n)]
    outputs = output_ports(unit)

    # Hold reset from time zero, so the bound checkers never see the random
    # initial state outside reset, and start the clock a little later.
    dut.rst_n.value = 0
    quiet_inputs(dut, unit)
    for name, value in stimulus.config.items():
        if name in inputs:
            getattr(dut, name).value = value
    if window is not None:
        window.drive()
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    out_records = []
    cocotb.start_soon(record_outputs(dut, outputs, out_records))
    probe = boundary.Probe(dut, [unit], p, ntaps, nphases).start()

    # two clocks of reset from random state, then two in mid-traffic
    picker = random.Random(seed)
    # The power-on reset is already low at the first edge, so it counts from clock -1.
    resets = [-1, picker.randrange(CLOCKS // 3, 2 * CLOCKS // 3)]
    dut._log.info(f"{unit}: {CLOCKS} clocks of traffic, {RESET_CLOCKS}-clock resets at clocks {resets}")
    for clock in range(CLOCKS):
        await RisingEdge(dut.clk)
        in_reset = any(start <= clock < start + RESET_CLOCKS for start in resets)
        first = any(clock == start + RESET_CLOCKS for start in resets)
        dut.rst_n.value = 0 if in_reset else 1
        rec = stimulus.clock(clock)
        for name in strobes:
            rec[name] = 0
        if in_reset:
            stimulus.flush()
        if in_reset and clock < 1:
            # Upstream units share the power-on reset, so only the ADC side can be valid while it is low.
            for name in rec:
                if name.endswith("_valid") and name != "adc_valid":
                    rec[name] = 0
        elif in_reset and window is not None and not window.busy:
            # In mid-traffic the inputs stay busy through the reset, and a
            # window read starts in it, to show that no port takes a transfer
            # while the unit is in reset.
            window.start()
        if first:
            first_access(unit, stimulus, rec, int(rng.integers(0, p)))
            if window is not None and not window.busy:
                window.start()
            dut._log.info(f"{unit}: access in the first clock after the reset, clock {clock}")
        for name in inputs + strobes:
            if name in rec:
                getattr(dut, name).value = rec[name]
        if window is not None:
            window.drive()
        await ReadOnly()
        if window is not None:
            if in_reset and int(getattr(dut, window.ack).value):
                raise AssertionError(f"{unit}: window acknowledge in reset, clock {clock}")
            if not in_reset:
                window.sample()
        if clock % 200 == 0:
            dut._log.info(f"{unit}: clock {clock}")
    await RisingEdge(dut.clk)
    probe.stop()

    dump = os.environ.get("ZM_RESET_DUMP")
    if dump:
        with open(dump, "w") as handle:
            json.dump({"outputs": outputs, "records": out_records}, handle)
        dut._log.info(f"{unit}: {len(out_records)} output records written to {dump}")

    if window is not None:
        dut._log.info(f"{unit}: window reads answered after {window.answers} wait clocks")
        assert len(window.answers) == len(resets), f"{unit}: {len(window.answers)} of {len(resets)} window reads answered"

    # compare with the model from the first reset on
    records = probe.records
    start = next(k for k, rec in enumerate(records) if not rec.get(boundary.RESET, rec.get("rst_n", 1)))
    mismatch, summary = boundary.check(unit, records[start:], p, ntaps, nphases)
    dut._log.info(f"{unit}: events compared {summary}")
    assert mismatch is None, str(mismatch)
    assert sum(summary.values()) > 0, "nothing was compared"
