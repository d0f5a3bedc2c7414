"""zm_tr unit tests: delay and reset, pull-in with and without the frequency aid, a clock ramp and forced slips."""

import pytest

from zmdv import regs
from zmdv.sim import run

TR = ("common/common.f", "tr/tr.f")
OFFSETS = [-200, -100, 0, 100, 200]


def tr_run(p, testcase, seed=1, **env):
    # Cases of one build run in parallel, and each seed has its own run folder.
    run("zm_tr", "tr.tr_unit_tb", {"P": p}, f"tr_unit_p{p}", filelists=TR, testcase=testcase, seed=seed,
        extra_env={key: str(value) for key, value in env.items()})


@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_tr_delay_and_reset(p):
    tr_run(p, "delay_and_reset")


# blocks per pull-in case: 40 blocks past the 200-block lock bound, and at P=64, where the aid
# takes longer, 100 blocks past it
BLOCKS = {4: 240, 8: 240, 16: 240, 64: 300}


@pytest.mark.parametrize("offset", OFFSETS)
@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_tr_pull_in(p, offset):
    tr_run(p, "pull_in", seed=1000 + offset, TR_OFFSET_PPM=offset, TR_BLOCKS=BLOCKS[p])


# the offset after 800 blocks, which the recentering term brings back
@pytest.mark.parametrize("p, offset", [(16, 150), (64, -150)])
def test_tr_recentering(p, offset):
    tr_run(p, "pull_in", seed=2000 + offset, TR_OFFSET_PPM=offset, TR_BLOCKS=820)


# A sender at exactly the edge of the pull range, where the word must not sit at a rail and every PI
# update recentres the offset: all pull-in bounds, including the offset after 800 blocks.
@pytest.mark.parametrize("p, offset", [(8, 200), (64, -200)])
def test_tr_edge_of_range(p, offset):
    tr_run(p, "pull_in", seed=6000 + offset, TR_OFFSET_PPM=offset, TR_BLOCKS=820, TR_CHECK_RANGE=1)


# A sender beyond the pull range and inside the word range is held like one inside the pull range.
def test_tr_beyond_pull_range():
    tr_run(16, "pull_in", seed=6300, TR_OFFSET_PPM=300, TR_BLOCKS=BLOCKS[16], TR_CHECK_RANGE=1, TR_CHECK_MODEL=1)


# The ramp leaves the offset some samples away from zero, and the recentering moves it into the
# word, which swings past the offset for about 150 blocks, so the run ends 400 blocks after the ramp.
@pytest.mark.parametrize("p", [8, 16])
def test_tr_ramp(p):
    tr_run(p, "ramp", TR_BLOCKS=1000)


# 100 ppm beyond the rail of the word
def test_tr_forced_slip():
    tr_run(16, "forced_slip", TR_SLIP_PPM=500, TR_BLOCKS=420)


@pytest.mark.parametrize("p, offset", [(8, -200), (64, 150)])
def test_tr_model_with_aid(p, offset):
    tr_run(p, "pull_in", seed=3000 + offset, TR_OFFSET_PPM=offset, TR_BLOCKS=BLOCKS[p] + 20, TR_CHECK_MODEL=1)


# Every word acts on the channel as late as at the top level, after the synthesizer and the ingress
# and cdeq pipelines, or at P = 8 after a 400-clock path, and TR_PATH holds that path. The channel
# and the start phase of 0.9 sample are those of the model cases over the word path, where the
# loop without compensation swings by 0.14 to 0.37 samples after lock.
@pytest.mark.parametrize("p, path", [(8, 400), (16, 1), (64, 1)])
def test_tr_word_path(p, path):
    tr_run(p, "pull_in", seed=5000, TR_OFFSET_PPM=100, TR_BLOCKS=440, TR_WORD_PATH=path, TR_START=0.9, TR_SEED=31 + p,
           TR_CHECK_MODEL=1)


# TR_CTRL at its reset value with AID cleared, so the PI loop pulls in alone from the first update
TR_CTRL_NO_AID = regs.reset_value("TR_CTRL", 8) & ~2


@pytest.mark.parametrize("p, offset", [(8, 40)])
def test_tr_pull_in_without_aid(p, offset):
    tr_run(p, "pull_in", seed=4000 + offset, TR_OFFSET_PPM=offset, TR_BLOCKS=BLOCKS[p], TR_CTRL=hex(TR_CTRL_NO_AID),
           TR_CHECK_MODEL=1)
