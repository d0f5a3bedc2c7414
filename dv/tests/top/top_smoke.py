"""Smoke test of every build: acquisition and a bit-exact run."""

import dataclasses
import os
import time

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from zmdv import boundary, channel, env, framing
from zmdv.apb import ApbDriver
from zmdv.synth import SynthModel

from .bench import CLOCK_NS, METRO, TopTest, build_params, timed
from .trace import boundary_snr, lane_evm, pilot_trajectory

SEED_SMOKE = 6400
RUN_FRAMES = 2
MAX_BER = 0.0

# clocks of the CD bank, tap and commit writes before the chain can lock
SETUP_CLOCKS = 8192

# CD of each build, within the reach of its overlap-save filter
CD_PS_NM = {4: 300.0, 8: 500.0, 16: 1000.0, 64: 2000.0}


@pyuvm.test()
class SmokeAcquire(TopTest):
    """Reset to lock in QPSK at 20 dB with fixed taps, then two superframes checked bit for bit."""

    P = build_params()["P"]
    CHANNEL = dataclasses.replace(channel.ChannelConfig(snr_db=20.0, **METRO), cd_ps_nm=CD_PS_NM[P])
    SEED = SEED_SMOKE + P
    FORMAT = framing.QPSK
    # four superframes to lock, the run and a margin, and the clocks of the
    # APB set-up, which outlast a superframe at P=64 (4P CD coefficients)
    CLOCKS = 10 * framing.SF_LEN // P + SETUP_CLOCKS

    async def body(self):
        bench = self.bench

        try:
            await bench.acquire(frames=4)
        except AssertionError:
            # name the first unit that departs from its model ahead of the missed lock
            bench.check_boundaries()
            raise
        await bench.run_frames(RUN_FRAMES + 1.2)

        # check the unit boundaries first, so a failure names the first unit that differs
        bench.check_boundaries()

        # print the pilots, the lane EVM and the SNR with an ideal carrier recovery at each tagged boundary
        for prefix in ("fo", "cp"):
            pilot_trajectory(bench, prefix)
        lane_evm(bench, "cp")
        offset = bench.counter_offset()
        for prefix in ("sy", "fo", "cp"):
            snr = boundary_snr(bench, prefix, offset)
            text = "no whole superframe" if snr is None else f"{snr[0]:.2f} / {snr[1]:.2f} dB"
            bench.log(f"SNR at {prefix}_* with an ideal carrier recovery: {text}")
        bench.check_decoder(min_frames=RUN_FRAMES, max_ber=MAX_BER)
        check_training(bench)
        bench.report_snr()


def check_training(bench):
    """Hard decisions on the training symbols of every whole output superframe.

    The training bits are the same in every superframe, so a match shows that
    llr_sof marks symbol 0.
    """
    decoder = bench.decoder
    whole = [k for k, f in enumerate(decoder.frames) if f["beats"] == bench.beats_per_frame]
    for index in whole:
        fmt = decoder.frames[index]["format"]
        nbits = framing.bits_per_symbol(fmt)
        sent = next(f for f in bench.link.optical.frames if f.fmt == fmt).bits[:, framing.TRN_POS]
        hard = (decoder.frame_llrs(index)[:, framing.TRN_POS, :nbits] < 0).astype(np.uint8)
        wrong = np.flatnonzero(np.any(hard != sent[:, :, :nbits], axis=(0, 2)))
        assert wrong.size == 0, (
            f"output superframe {index}: training symbols {wrong[:8].tolist()} wrong, llr_sof is not on symbol 0")
    bench.log(f"training symbols right in {len(whole)} whole output superframes, llr_sof on symbol 0")


def report_speed(name, beats, start, what):
    """Log beats per second of wall time and of process time, and append them to ZM_SPEED_FILE.

    Process time counts the simulator and Python together and leaves out the
    time that other jobs on a loaded machine take.
    """
    wall = beats / (time.perf_counter() - start[0])
    cpu = beats / (time.process_time() - start[1])
    cocotb.log.info(f"simulation speed: {wall:.0f} beats per wall second, {cpu:.0f} per process second, {what}")
    path = os.environ.get("ZM_SPEED_FILE")
    if path:
        with open(path, "a") as handle:
            handle.write(f"{name} {wall:.1f} {cpu:.1f}\n")


class SpeedBase(TopTest):
    """Simulated beats per second over acquisition and one superframe, written to ZM_SPEED_FILE."""

    P = build_params()["P"]
    CHANNEL = dataclasses.replace(channel.ChannelConfig(snr_db=20.0, **METRO), cd_ps_nm=CD_PS_NM[P])
    SEED = SEED_SMOKE + P
    FORMAT = framing.QPSK
    CLOCKS = 10 * framing.SF_LEN // P

    async def body(self):
        bench = self.bench
        start_beats = bench.adc.beats
        start = (time.perf_counter(), time.process_time())
        # The per-clock work of the bench is the same whether or not the
        # chain locks, so a failed acquisition still gives a valid figure.
        try:
            await bench.acquire(frames=4)
        except AssertionError as error:
            bench.log(f"acquisition failed ({error}), the speed is measured all the same")
        await bench.run_frames(1)
        probes = "with the boundary probes" if self.PROBE else "without the boundary probes"
        report_speed(type(self).__name__, bench.adc.beats - start_beats, start, f"P={bench.p}, {probes}")


@pyuvm.test()
class SpeedFull(SpeedBase):
    """Beats per second of the whole bench, as the acquisition tests run it."""

    PROBE = True


@pyuvm.test()
class SpeedNoProbe(SpeedBase):
    """Beats per second with the ADC driver, decoder and symbol monitor only."""

    PROBE = False


@cocotb.test()
async def SpeedSimulator(dut):
    """Beats per second of the simulator alone: clock, reset, an idle APB and a constant ADC input."""
    params = build_params()
    ApbDriver(dut)
    for lane in channel.LANES:
        getattr(dut, f"adc_{lane}").value = 0
    dut.adc_valid.value = 1
    await env.clock_and_reset(dut, CLOCK_NS)
    clocks = 4 * framing.SF_LEN // params["P"]
    start = (time.perf_counter(), time.process_time())
    await Timer(clocks * CLOCK_NS, unit="ns")
    report_speed("SpeedSimulator", clocks, start, f"P={params['P']}, simulator alone")


@pyuvm.test()
class RecorderAgreesWithVpi(TopTest):
    """The recorder's records, LLR beats, cpr beats and synthesizer words equal what VPI reads on every clock."""

    P = build_params()["P"]
    CHANNEL = dataclasses.replace(channel.ChannelConfig(snr_db=20.0, **METRO), cd_ps_nm=CD_PS_NM[P])
    SEED = SEED_SMOKE + P
    FORMAT = framing.QPSK
    CLOCKS = 10 * framing.SF_LEN // P

    async def run_phase(self):
        self.raise_objection()
        try:
            self.bench.adc.keep_record = True
            await self.bench.start()
            # start the reference on the clock the bench starts on
            self.reference = VpiReference(self.bench)
            await timed(self.bench.dut, self.body(), self.CLOCKS)
        finally:
            self.bench.stop()
            self.drop_objection()

    async def body(self):
        bench = self.bench
        dut = bench.dut
        assert bench.adc.stream is not None, "the build has no boundary recorder"
        assert bench.probe is not None and bench.probe._file is not None, "the probe does not read the recorder"
        reference = self.reference
        try:
            await bench.acquire(frames=4)
        except AssertionError as error:
            bench.log(f"acquisition failed ({error}), the records are compared all the same")
        await bench.run_frames(0.5)
        await RisingEdge(dut.clk)
        reference.compare()


class VpiReference:
    """Samples through VPI in the read-only phase of every clock, as the bench did before the recorder."""

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        self.probe = boundary.Probe(dut, bench.probe_units, bench.p, bench.ntaps, bench.nphases, vpi=True)
        for name in self.probe.handles:
            if name.startswith("adc_"):
                self.probe.handles[name] = env.adc_port(dut, name)
        self.probe.start()
        self.decoder = env.DecoderModel(dut, bench.p, bench.link)
        self.symbols = env.SymbolMonitor(dut, bench.p)
        self.synth = SynthModel(bench.synth.delay)
        self.adc = []
        self.valid = env.adc_port(dut, "adc_valid")
        self.lanes = [env.adc_port(dut, f"adc_{lane}") for lane in channel.LANES]
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.synth.clock(int(dut.synth_valid.value), int(dut.synth_freq.value))
            self.decoder.sample()
            self.symbols.sample()
            if int(self.valid.value):
                self.adc.append([int(lane.value) for lane in self.lanes])

    def compare(self):
        bench = self.bench
        records = bench.probe.records
        reference = self.probe.records
        reader = bench.probe._file
        bench.log(f"recorder: {len(records)} records, VPI: {len(reference)} records, first cycle {reader.first}, "
                  f"groups {sorted(reader.groups)}, always {len(reader.always)}")
        assert len(records) == len(reference), f"{len(records)} records from the recorder, {len(reference)} through VPI"
        differ = {}
        for clock, (seen, want) in enumerate(zip(records, reference)):
            for name in want:
                if seen.get(name) != want[name]:
                    differ.setdefault(name, []).append(clock)
        for name, clocks in differ.items():
            first = clocks[0]
            bench.log(f"{name}: {len(clocks)} records differ, first {first}: recorder "
                      f"0x{records[first].get(name, 0):x}, VPI 0x{reference[first][name]:x}")
        assert not differ, f"records differ in {', '.join(differ)}"

        # decoder, symbols and synthesizer
        ours = bench.decoder
        assert ours.valid_high == self.decoder.valid_high, f"LLR beats {ours.valid_high} against {self.decoder.valid_high}"
        assert [(f["format"], f["beats"], f["start_clock"], f["words"]) for f in ours.frames] == \
            [(f["format"], f["beats"], f["start_clock"], f["words"]) for f in self.decoder.frames], "LLR superframes differ"
        assert ours.errors == self.decoder.errors, "decoder errors differ"
        assert bench.symbols.beats == self.symbols.beats, "cpr output beats differ"
        bench.synth.ppm()
        assert (bench.synth.current, bench.synth.updates, list(bench.synth.pipe)) == \
            (self.synth.current, self.synth.updates, list(self.synth.pipe)), "synthesizer model states differ"

        # driven ADC beats
        sent = [[channel.pack_lane(lane) for lane in beat] for beat in bench.adc.record]
        common = min(len(sent), len(self.adc))
        assert sent[:common] == self.adc[:common] and abs(len(self.adc) - len(sent)) <= 1, "driven ADC beats differ"
        bench.log(f"recorder agrees with VPI: {len(records)} records, {ours.valid_high} LLR beats, "
                  f"{len(self.symbols.beats)} cpr beats, {self.synth.updates} synthesizer words, {len(sent)} ADC beats")
