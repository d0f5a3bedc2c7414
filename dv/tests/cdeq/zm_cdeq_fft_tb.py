"""zm_cdeq_fft and zm_cdeq_ifft against the bit-exact model and numpy.fft."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from cdeq import model
from zmdv.sim import params_from_env

DW = 16


def pack(values):
    value = 0
    for index, item in enumerate(values):
        value |= (int(item) & 0xFFFF) << (DW * index)
    return value


def unpack(value, count):
    out = np.empty(count, dtype=np.int64)
    for index in range(count):
        item = (value >> (DW * index)) & 0xFFFF
        out[index] = item - (1 << DW) if item >> (DW - 1) else item
    return out


@cocotb.test()
async def transform(dut):
    """Random frames every clock, bit-exact against the model, close to numpy.fft."""
    params = params_from_env()
    points, stages = params["N"], params["L"]
    inverse = os.environ.get("CDEQ_TRANSFORM") == "inverse"
    latency = 4 * stages
    rng = np.random.default_rng(points + inverse)
    count = 300
    rev = model.bit_reverse(points)

    # frames at the levels the unit produces, with full-scale corners
    if inverse:
        spectrum = np.fft.fft(rng.normal(0, 900, (count, points)) + 1j * rng.normal(0, 900, (count, points)), axis=1)
        spectrum = spectrum / points * 4
        frames_re = np.clip(np.rint(spectrum.real[:, rev]), -11585, 11585).astype(np.int64)
        frames_im = np.clip(np.rint(spectrum.imag[:, rev]), -11585, 11585).astype(np.int64)
    else:
        frames_re = rng.integers(-2048, 2048, (count, points)) * 8
        frames_im = rng.integers(-2048, 2048, (count, points)) * 8
        frames_re[0], frames_im[0] = 16376, 16376
        frames_re[1], frames_im[1] = -16384, -16384
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    if inverse:
        want_re, want_im = model.fft_inverse(frames_re, frames_im)
    else:
        want_re, want_im = model.fft_forward(frames_re, frames_im)

    got = []
    for index in range(count + latency + 1):
        frame = min(index, count - 1)
        dut.cd_in_re.value = pack(frames_re[frame])
        dut.cd_in_im.value = pack(frames_im[frame])
        await RisingEdge(dut.clk)
        if index >= latency and index - latency < count:
            re = unpack(dut.cd_out_re.value.to_unsigned(), points)
            im = unpack(dut.cd_out_im.value.to_unsigned(), points)
            got.append(re + 1j * im)
    got = np.stack(got)
    mismatch = np.argwhere(got != want_re + 1j * want_im)
    assert mismatch.size == 0, f"frame {mismatch[0][0]} point {mismatch[0][1]} differs from the model"
    dut._log.info(f"{count} {'inverse' if inverse else 'forward'} {points}-point transforms match the model")

    # the model against numpy.fft
    x = frames_re + 1j * frames_im
    if inverse:
        natural = np.empty_like(x)
        natural[:, rev] = x
        reference = np.fft.ifft(natural, axis=1) * points / 2 ** model.halvings(points)
        error = np.abs(got - reference)
    else:
        reference = np.fft.fft(x, axis=1) / points
        natural = np.empty_like(got)
        natural[:, rev] = got
        error = np.abs(natural - reference)
    worst = np.max(error)
    rms = np.sqrt(np.mean(error**2))
    dut._log.info(f"against numpy.fft: largest error {worst:.2f} LSB, rms {rms:.2f} LSB")
    assert worst < stages * 1.0 + 1.0, f"transform error {worst:.2f} LSB against numpy.fft"
