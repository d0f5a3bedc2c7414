"""Smoke test of every build: acquisition and a bit-exact run."""

import dataclasses
import os
import time

import cocotb
import pyuvm
from cocotb.triggers import Timer

from zmdv import channel, env, framing
from zmdv.apb import ApbDriver

from .bench import CLOCK_NS, METRO, TopTest, build_params

SEED_SMOKE = 6400
RUN_FRAMES = 2
MAX_BER = 1e-4

# CD of each build, within the reach of its overlap-save filter
CD_PS_NM = {4: 300.0, 8: 500.0, 16: 1000.0, 64: 2000.0}


@pyuvm.test()
class SmokeAcquire(TopTest):
    """Reset to lock in QPSK at 20 dB with fixed taps, then two superframes checked bit for bit."""

    P = build_params()["P"]
    CHANNEL = dataclasses.replace(channel.ChannelConfig(snr_db=20.0, **METRO), cd_ps_nm=CD_PS_NM[P])
    SEED = SEED_SMOKE + P
    FORMAT = framing.QPSK
    # four superframes to lock, the run and a margin
    CLOCKS = 10 * framing.SF_LEN // P

    async def body(self):
        bench = self.bench
        await bench.acquire(frames=4)
        await bench.run_frames(RUN_FRAMES + 1.2)
        # check the unit boundaries first, so a failure names the first unit that differs
        bench.check_boundaries()
        bench.check_decoder(min_frames=RUN_FRAMES, max_ber=MAX_BER)
        bench.report_snr()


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
