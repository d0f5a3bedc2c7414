"""Sampling synthesizer model."""

from collections import deque

SYNTH_W = 17
# one word step is 200 / 32768 ppm, so the signed word reaches +/-400 ppm
STEP_PPM = 200.0 / 32768
RANGE_PPM = 400.0


def word_to_ppm(word):
    """Signed 17-bit frequency word to a sampling-clock offset in ppm."""
    word = int(word) & ((1 << SYNTH_W) - 1)
    if word >> (SYNTH_W - 1):
        word -= 1 << SYNTH_W
    return word * STEP_PPM


class SynthModel:
    """Answers synth_freq after a fixed number of clocks, clamped to the word range.

    Call clock() once per DUT clock with the sampled synth_valid and synth_freq.
    The ADC sampler asks ppm() for the offset in force.
    """

    def __init__(self, delay=16, initial_ppm=0.0, limit_ppm=RANGE_PPM):
        self.delay = delay
        self.limit = limit_ppm
        self.current = initial_ppm
        self.pipe = deque([None] * delay)
        self.updates = 0
        self.history = []
        # called before the offset is read, to catch up with recorded clocks
        self.source = None
        # clocks past the last one clocked at which ppm() answers
        self.ahead = 0

    def clock(self, valid, word):
        self.pipe.append(word_to_ppm(word) if valid else None)
        arrived = self.pipe.popleft()
        if arrived is not None:
            self.current = max(-self.limit, min(self.limit, arrived))
            self.updates += 1

    def ppm(self):
        if self.source is not None:
            self.source()
        if self.ahead:
            return self.ppm_after(self.ahead)
        return self.current

    def ppm_after(self, clocks):
        """Offset in force after clocks more clocks, from the words already in the pipe."""
        value = self.current
        for index, arrived in enumerate(self.pipe):
            if index >= clocks:
                break
            if arrived is not None:
                value = max(-self.limit, min(self.limit, arrived))
        return value

    def force(self, ppm):
        """Override the offset in force, for pull-in tests."""
        if self.source is not None:
            self.source()
        self.current = ppm
