"""Top-level pyuvm environment: ADC, synthesizer, decoder and APB agents."""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, ReadWrite, RisingEdge, Timer
from pyuvm import uvm_agent, uvm_env, uvm_monitor

from . import channel, framing, recorder, regs

LLR_W = 6


class GapPlan:
    """Clocks with adc_valid low, by beat index: a random rate and forced windows.

    The gap before each beat is drawn once and kept, so a driver that plans
    ahead can plan the same beats again after a change and get the same gaps.
    """

    def __init__(self, rate=0.0, seed=0):
        self.rate = rate
        self.rng = np.random.default_rng(seed)
        self.windows = {}
        self.drawn = {}
        self.changed = None

    def add(self, before_beat, clocks):
        """Hold adc_valid low for clocks clocks before beat before_beat."""
        if before_beat in self.drawn:
            self.drawn[before_beat] += clocks
        else:
            self.windows[before_beat] = self.windows.get(before_beat, 0) + clocks
        if self.changed is not None:
            self.changed()

    def gap_before(self, beat):
        extra = self.drawn.get(beat)
        if extra is None:
            extra = self.windows.pop(beat, 0)
            if self.rate:
                while self.rng.random() < self.rate:
                    extra += 1
            self.drawn[beat] = extra
        return extra

    def forget(self, before_beat):
        """Drop the drawn gaps of beats before before_beat, which are driven."""
        for beat in [b for b in self.drawn if b < before_beat]:
            del self.drawn[beat]


class BenchStream:
    """The recorder's bench file: LLR beats, cpr output beats and synthesizer words.

    Clocks count rising edges from the start of the ADC driver, as the
    driver's own clock count does. Each consumer takes its lines in order.
    """

    LLR, SYMBOLS, SYNTH = 0, 1, 2

    def __init__(self, dut):
        self.dut = dut
        self.origin = None
        layout = recorder.layout_of_run()
        names = [payload for _, payload in layout["bench"]]
        self.fields = [recorder.Fields(n, recorder.widths(dut, n)) for n in names]
        self.reader = recorder.Reader(recorder.BENCH_FILE, [sum(recorder.widths(dut, n)) for n in names])
        self.pending = ([], [], [])

    def begin(self):
        """Count clocks from the next rising edge on, which is clock 1."""
        self.origin = recorder.next_cycle(self.dut) - 1
        self.reader.open()

    def complete(self):
        """Last clock whose records are all in the file."""
        return recorder.cycle(self.dut) - 1 - self.origin

    def poll(self):
        """Move the new records of the file to the consumers' lists."""
        if self.origin is None:
            return
        origin = self.origin
        pending = self.pending
        for cycle, values in self.reader.records():
            clock = cycle - origin
            if clock > 0:
                for group, value in values.items():
                    pending[group].append((clock, value))

    def take(self, group, last):
        """Records of one group up to clock last, as (clock, fields)."""
        self.poll()
        pending = self.pending[group]
        count = 0
        while count < len(pending) and pending[count][0] <= last:
            count += 1
        taken = pending[:count]
        del pending[:count]
        split = self.fields[group].split
        return [(clock, split(value)) for clock, value in taken]


class _Monitors(list):
    """The driver's monitor list, which tells the driver when a monitor is added."""

    def __init__(self, added):
        super().__init__()
        self.added = added

    def append(self, monitor):
        super().append(monitor)
        self.added()

    def extend(self, monitors):
        super().extend(monitors)
        self.added()

    def __iadd__(self, monitors):
        self.extend(monitors)
        return self


class HarnessTop:
    """zm_top in its bench harness, reached as if it were the top level.

    A port name gives the port of the harness, which the bench writes, and
    any other name the net or instance of zm_top, or else of the harness.
    """

    def __init__(self, harness, ports):
        self.__dict__.update(_harness=harness, _top=getattr(harness, recorder.TOP_INSTANCE), _ports=set(ports))

    def __getattr__(self, name):
        harness = self.__dict__["_harness"]
        if name.startswith("_"):
            return getattr(harness, name)
        if name in self.__dict__["_ports"]:
            handle = getattr(harness, name)
        else:
            try:
                handle = getattr(self.__dict__["_top"], name)
            except AttributeError:
                handle = getattr(harness, name)
        self.__dict__[name] = handle
        return handle


def bench_top(dut):
    """The handle through which the bench reaches zm_top: dut itself, or zm_top inside its harness."""
    layout = recorder.layout_of_run()
    if layout is None or isinstance(dut, HarnessTop) or dut._name != recorder.HARNESS:
        return dut
    return HarnessTop(dut, layout["ports"])


def player_of(dut):
    """The ADC player of a zm_top simulation, or None."""
    if not isinstance(dut, HarnessTop):
        return None
    return getattr(dut, recorder.PLAYER_INSTANCE)


def adc_port(dut, name):
    """Handle that reads an ADC port (adc_valid, adc_xi and so on) as zm_top sees it.

    The harness port holds what the bench last wrote, not what the player drives.
    """
    if isinstance(dut, HarnessTop):
        return getattr(dut._top, name)
    return getattr(dut, name)


class AdcDriver:
    """Drives adc_* from a Link and answers synth_freq through the synthesizer model.

    With the boundary recorder and the ADC player in the build, the driver
    plans the clocks ahead (a beat or a gap each) and loads them into the
    player, waking once per synthesizer delay. It plans no further than the
    synthesizer words it has read from the recorder's file fix the sampling
    clock, so every beat is sampled at the offset in force on its own clock.
    A change of the link through flush(), of hold_low or of the gap plan
    plans the clocks not yet played again, from the next clock on.

    The synthesizer words, the LLR beats and the cpr output come from the
    recorder's file in batches. A monitor added to monitors is sampled in
    the read-only phase of every clock, and the decoder and symbol monitor
    are then sampled there too.

    Without the recorder the driver writes the lanes and samples the
    synthesizer word through VPI on every clock.
    """

    def __init__(self, dut, link, p, gaps=None, decoder=None, chunk=None, period_ns=2.5):
        self.dut = dut
        self.link = link
        self.p = p
        self.gaps = gaps or GapPlan()
        self._decoder = decoder
        self.symbols = None
        self.synth = link.adc.synth
        # Beats are generated a few at a time for speed. Without the player a
        # synthesizer change therefore reaches the samples up to chunk beats
        # after its delay.
        self.delay = self.synth.delay if self.synth is not None else 8
        self.chunk = chunk or max(1, min(8, self.delay // 2))
        self.period_ps = round(period_ns * 1000)
        self.queue = []
        self._beats = 0
        self._clocks = 0
        self.pending_gap = 0
        self._enabled = True
        self._hold_low = False
        self._record = []
        self._keep_record = False
        self.monitors = _Monitors(self._monitor_added)
        self._task = None
        self._watch_task = None
        self.stream = BenchStream(dut) if recorder.present(dut) is not None else None
        self.player = player_of(dut) if self.stream is not None else None
        self.synth_clock = 0
        if self.synth is not None and self.stream is not None:
            self.synth.source = self.synth_catch_up

        # planned clocks not yet played, from entry plan_first on: the beat
        # (samples and sampling time) or None, and the planner state before it
        self.plan = []
        self.plan_first = 0
        self.next_beat = 0
        self.load_seq = 0
        self.load_first = 0
        self.playing = False
        if self.player is not None:
            self.gaps.changed = self._gaps_changed
            self.capacity = len(self.player.load_data) // (4 * 16 * p + 1)
        self._zero()

    def _zero(self):
        dut = self.dut
        dut.adc_valid.value = 0
        for lane in channel.LANES:
            getattr(dut, f"adc_{lane}").value = 0

    @property
    def beats(self):
        """ADC beats driven so far."""
        if self.playing:
            return self.player.beats._handle.get_signal_val_long()
        return self._beats

    @property
    def clocks(self):
        """Rising clock edges since the start of the driver."""
        if self.playing:
            return self.player.clocks._handle.get_signal_val_long()
        return self._clocks

    @property
    def hold_low(self):
        return self._hold_low

    @hold_low.setter
    def hold_low(self, value):
        self._hold_low = value
        self._replan(drop=False)

    @property
    def enabled(self):
        return self._enabled

    @enabled.setter
    def enabled(self, value):
        self._enabled = value
        self._replan(drop=False)

    @property
    def keep_record(self):
        return self._keep_record

    @keep_record.setter
    def keep_record(self, value):
        self._sync()
        self._keep_record = value

    @property
    def record(self):
        """Driven beats since keep_record was set, as int8 arrays (4 x 2P)."""
        self._sync()
        return self._record

    @property
    def decoder(self):
        return self._decoder

    @decoder.setter
    def decoder(self, decoder):
        # a detached decoder keeps what it took up to the last clock
        if self._decoder is not None and decoder is not self._decoder:
            self._decoder.detach(self.stream.complete() if self.stream is not None else self.clocks)
        self._decoder = decoder

    def start(self):
        if self.stream is not None:
            self.stream.begin()
            if self._decoder is not None:
                self._decoder.attach(self.stream, self)
            if self.symbols is not None:
                self.symbols.attach(self.stream, self)
        if self.player is None:
            self._task = cocotb.start_soon(self._run())
            return
        self.player.on.value = 1
        self.playing = True
        self._refill()
        self._task = cocotb.start_soon(self._play())
        self._monitor_added()

    def stop(self):
        for task in (self._task, self._watch_task):
            if task is not None:
                task.cancel()
        self._task = None
        self._watch_task = None

    def flush(self):
        """Drop generated beats so that a change of the link applies from the next beat."""
        if self.playing:
            self._replan(drop=True)
        elif self.queue:
            self.link.adc.time -= len(self.queue) * 2 * self.p * self.link.adc.step()
            self.queue = []

    def synth_catch_up(self):
        """Clock the synthesizer model through every recorded clock."""
        stream = self.stream
        if stream is None or stream.origin is None:
            return
        last = stream.complete()
        if last <= self.synth_clock:
            return
        words = dict(stream.take(BenchStream.SYNTH, last))
        clock_synth = self.synth.clock
        for clock in range(self.synth_clock + 1, last + 1):
            fields = words.get(clock)
            if fields is None:
                clock_synth(0, 0)
            else:
                clock_synth(1, fields["synth_freq"])
        self.synth_clock = last

    # planning for the player

    def _generate(self, clock):
        """Next beat of the link for the given clock, with the time it was sampled from."""
        if not self.queue:
            adc = self.link.adc
            if self.synth is not None:
                self.synth.ahead = clock - 1 - self.synth_clock
            start = adc.time
            try:
                block = self.link.beats(self.p, self.chunk)
            finally:
                if self.synth is not None:
                    self.synth.ahead = 0
            spacing = (adc.time - start) / self.chunk
            self.queue = [(block[k], start + k * spacing) for k in range(self.chunk - 1, -1, -1)]
        return self.queue.pop()

    def _plan_clock(self, clock):
        """Plan the beat or gap of one clock."""
        state = (self.next_beat, self.pending_gap)
        drive = self._enabled and not self._hold_low
        if drive and self.pending_gap == 0:
            self.pending_gap = -1 - self.gaps.gap_before(self.next_beat)
        if drive and self.pending_gap < -1:
            self.pending_gap += 1
            drive = False
        beat = None
        if drive:
            self.pending_gap = 0
            beat = self._generate(clock)
            self.next_beat += 1
        self.plan.append((beat, state))

    def _sync(self):
        """Move the clocks that the player has played out of the plan."""
        if not self.playing:
            return
        done = self.player.played._handle.get_signal_val_long() - self.plan_first
        if done <= 0:
            return
        if self._keep_record:
            self._record += [beat[0] for beat, _ in self.plan[:done] if beat is not None]
        del self.plan[:done]
        self.plan_first += done
        self.gaps.forget(self.plan[0][1][0] if self.plan else self.next_beat)

    def _refill(self):
        """Plan every clock whose sampling offset the recorded synthesizer words fix, and load them."""
        self.synth_catch_up()
        self._sync()
        now = self.clocks
        first = self.plan_first + len(self.plan)
        # entry e plays on clock now + 1 + e - plan_first and needs the
        # offset in force after the clock before it
        last = self.plan_first + self.synth_clock + self.delay - now
        for entry in range(first, last + 1):
            self._plan_clock(now + 1 + entry - self.plan_first)
        self._load(first)

    def _replan(self, drop):
        """Plan again from the next clock, with or without the generated beats."""
        if not self.playing:
            return
        self._sync()
        beats = [beat for beat, _ in self.plan if beat is not None]
        if self.plan:
            self.next_beat, self.pending_gap = self.plan[0][1]
        if drop:
            waiting = beats + self.queue[::-1]
            if waiting:
                self.link.adc.time = waiting[0][1]
            self.queue = []
        else:
            self.queue += beats[::-1]
        self.plan = []
        self._refill()

    def _gaps_changed(self):
        self._replan(drop=False)

    def _load(self, first):
        """Write the planned clocks from entry first on into the player."""
        player = self.player
        if player.load_taken._handle.get_signal_val_long() != self.load_seq:
            # the last load is not in the ring yet and is replaced by this one
            first = min(first, self.load_first)
        entries = self.plan[first - self.plan_first:]
        if not entries:
            return
        assert len(entries) <= self.capacity, f"{len(entries)} clocks planned, the player holds {self.capacity}"
        block = np.zeros((self.capacity, 4, 2 * self.p), dtype=np.int8)
        valid = np.zeros((self.capacity, 1), dtype=np.uint8)
        for index, (beat, _) in enumerate(entries):
            if beat is not None:
                block[index] = beat[0]
                valid[index] = 1
        # most significant sample of each lane first, last entry first
        bits = np.unpackbits(block[:, :, ::-1].view(np.uint8), axis=2).reshape(self.capacity, -1)
        rows = np.concatenate([valid, bits], axis=1)[::-1] + ord("0")
        deposit = 0
        player.load_data._handle.set_signal_val_binstr(deposit, rows.tobytes().decode())
        player.load_first._handle.set_signal_val_int(deposit, first)
        player.load_count._handle.set_signal_val_int(deposit, len(entries))
        self.load_seq += 1
        self.load_first = first
        player.load_seq._handle.set_signal_val_int(deposit, self.load_seq)

    async def _play(self):
        # Wake in the last quarter of a clock, after the recorder has written
        # the clock's synthesizer word, once per synthesizer delay.
        await RisingEdge(self.dut.clk)
        await Timer(self.period_ps * 3 // 4, unit="ps")
        wait = Timer(max(1, self.delay - 1) * self.period_ps, unit="ps")
        starved = self.player.starved._handle
        while True:
            self._refill()
            assert starved.get_signal_val_long() == 0, "the ADC player ran out of planned clocks"
            await wait

    def _monitor_added(self):
        if self.playing and self.monitors and self._watch_task is None:
            self._watch_task = cocotb.start_soon(self._watch())

    async def _watch(self):
        edge = RisingEdge(self.dut.clk)
        read_only = ReadOnly()
        while True:
            await edge
            await read_only
            self._sample_now()

    # clock by clock through VPI

    def _next_beat(self):
        if not self.queue:
            block = self.link.beats(self.p, self.chunk)
            # binary strings of each lane, most significant sample first
            bits = np.unpackbits(block[:, :, ::-1].view(np.uint8), axis=2) + ord("0")
            text = bits.tobytes().decode()
            width = bits.shape[2]
            self.queue = [[text[(4 * k + lane) * width: (4 * k + lane + 1) * width] for lane in range(4)] + [block[k]]
                          for k in range(len(block) - 1, -1, -1)]
        return self.queue.pop()

    def _sample_now(self):
        """Read-only phase of a clock with monitors: sample as without the recorder."""
        dut = self.dut
        if self.stream is not None:
            self.synth_catch_up()
        if int(dut.synth_valid.value):
            self.synth.clock(1, int(dut.synth_freq.value))
        else:
            self.synth.clock(0, 0)
        self.synth_clock = self.clocks
        if self._decoder is not None:
            self._decoder.sample()
        if self.symbols is not None:
            self.symbols.sample()
        for monitor in self.monitors:
            monitor.sample()

    async def _run(self):
        dut = self.dut
        # The lanes are written through the simulator handles in the
        # read-write phase after the edge, which is where cocotb applies a
        # .value write, without its per-write checks.
        lanes = [getattr(dut, f"adc_{lane}")._handle for lane in channel.LANES]
        valid = dut.adc_valid._handle
        rst_n = dut.rst_n._handle
        edge = RisingEdge(dut.clk)
        read_write = ReadWrite()
        read_only = ReadOnly()
        recorded = self.stream is not None
        deposit = 0
        while True:
            await edge
            self._clocks += 1

            # drive the next beat or a gap
            drive = self._enabled and not self._hold_low and rst_n.get_signal_val_long()
            if drive and self.pending_gap == 0:
                self.pending_gap = -1 - self.gaps.gap_before(self._beats)
            if drive and self.pending_gap < -1:
                self.pending_gap += 1
                drive = False
            if drive:
                self.pending_gap = 0
                words = self._next_beat()
                self._beats += 1
                if self._keep_record:
                    self._record.append(words[4])
                await read_write
                for handle, word in zip(lanes, words):
                    handle.set_signal_val_binstr(deposit, word)
                valid.set_signal_val_int(deposit, 1)
            else:
                await read_write
                valid.set_signal_val_int(deposit, 0)

            # sample the synthesizer word, the LLR port and the monitors
            if recorded and not self.monitors:
                continue
            await read_only
            if recorded:
                self._sample_now()
                continue
            if int(dut.synth_valid.value):
                self.synth.clock(1, int(dut.synth_freq.value))
            else:
                self.synth.clock(0, 0)
            if self._decoder is not None:
                self._decoder.sample()
            if self.symbols is not None:
                self.symbols.sample()
            for monitor in self.monitors:
                monitor.sample()


class DecoderModel:
    """FEC decoder stand-in: takes every LLR beat and checks the framing signals.

    The marker and format are checked on every beat. The LLR fields are kept
    as raw words and checked a superframe at a time, which keeps the per-clock
    cost low. With the recorder, beats are taken from its file whenever the
    decoder's state is read.
    """

    def __init__(self, dut, p, link=None):
        self.dut = dut
        self.p = p
        self.link = link
        self.beats_per_frame = framing.SF_LEN // p
        self._frames = []
        self._current = None
        self._errors = []
        self._clock = 0
        self._valid_high = 0
        self._first_valid_clock = None
        self.handles = (dut.llr_valid, dut.llr_sof, dut.llr_format, dut.llr_data)
        self.llr_count = 2 * p * 4
        self.stream = None
        self.driver = None
        self.last = None
        self.taken = 0

    def attach(self, stream, driver):
        """Take beats from the recorder's stream; clocks come from the driver."""
        self.stream = stream
        self.driver = driver

    def detach(self, last):
        """Take no beat after clock last."""
        self._sync()
        self.last = last

    def _sync(self):
        if self.stream is None:
            return
        limit = self.stream.complete() if self.last is None else self.last
        for clock, fields in self.stream.take(BenchStream.LLR, limit):
            if clock > self.taken:
                self._take(clock, fields["llr_sof"], fields["llr_format"], fields["llr_data"])
        self.taken = max(self.taken, limit)
        self._clock = max(self._clock, self.taken)

    @property
    def frames(self):
        self._sync()
        return self._frames

    @property
    def current(self):
        self._sync()
        return self._current

    @property
    def errors(self):
        self._sync()
        return self._errors

    @property
    def valid_high(self):
        self._sync()
        return self._valid_high

    @property
    def first_valid_clock(self):
        self._sync()
        return self._first_valid_clock

    @property
    def clock(self):
        if self.driver is not None and self.last is None:
            return self.driver.clocks
        return self._clock

    def sample(self):
        """Sample the LLR port through VPI in the read-only phase of a clock."""
        self._sync()
        valid, sof, fmt, data = self.handles
        self._clock += 1
        if self.stream is not None:
            # the recorder's line of this clock arrives later and is dropped
            self._clock = self.taken = self.driver.clocks
        if int(valid.value):
            self._take(self._clock, int(sof.value), int(fmt.value), int(data.value))

    def _take(self, clock, sof, fmt, data):
        self._clock = clock
        if self._first_valid_clock is None:
            self._first_valid_clock = clock
        self._valid_high += 1

        # check the superframe marker and the format
        current = self._current
        if sof:
            if current is not None and current["beats"] != self.beats_per_frame:
                self.fail(f"llr_sof after {current['beats']} beats, expected {self.beats_per_frame}")
            current = {"format": fmt, "beats": 0, "words": [], "start_clock": clock}
            self._current = current
            self._frames.append(current)
        elif current is not None:
            if current["beats"] == self.beats_per_frame:
                self.fail(f"no llr_sof after {self.beats_per_frame} beats")
            if fmt != current["format"]:
                self.fail(f"llr_format changed inside a superframe at beat {current['beats']}")
        if current is None:
            return
        current["beats"] += 1
        current["words"].append(data)

    def reset(self):
        """Forget the superframe in progress, as the decoder does on a link reset."""
        self._sync()
        self._current = None

    def fail(self, message):
        self._errors.append((self._clock, message))

    def frame_llrs(self, index):
        """LLRs of a received superframe, shape (2, symbols, 4), after the field checks."""
        frame = self.frames[index]
        if "llrs" not in frame:
            words = frame["words"]
            llrs = channel.unpack_many(words, self.llr_count, LLR_W)
            llrs = llrs.reshape(len(words), 2, self.p, 4).transpose(1, 0, 2, 3).reshape(2, -1, 4)
            if np.any(np.abs(llrs) > framing.LLR_MAX):
                self.fail(f"superframe {index}: LLR of -32 on the output")
            if frame["format"] == framing.QPSK and np.any(llrs[:, :, 2:]):
                self.fail(f"superframe {index}: QPSK beat with LLRs 2 and 3 not zero")
            frame["llrs"] = llrs
        return frame["llrs"]

    def check_all(self):
        for index in range(len(self.frames)):
            self.frame_llrs(index)
        return self.errors

    def compare(self, tx_frames, index):
        """Sent superframe that output superframe index matches, and its bit error ratio."""
        llrs = self.frame_llrs(index)
        fmt = self.frames[index]["format"]
        nbits = framing.bits_per_symbol(fmt)
        hard = (llrs[:, framing.DATA_POS, :nbits] < 0).astype(np.uint8)
        best = None
        for frame in tx_frames:
            if frame.fmt != fmt:
                continue
            errors = int(np.sum(hard[:, :256] != frame.bits[:, framing.DATA_POS[:256], :nbits]))
            if best is None or errors < best[0]:
                best = (errors, frame)
        if best is None:
            return None, None
        frame = best[1]
        errors = int(np.sum(hard != frame.bits[:, framing.DATA_POS, :nbits]))
        return frame.index, errors / hard.size


class SymbolMonitor:
    """Collects cpr output symbols and tags to measure the output SNR."""

    def __init__(self, dut, p, prefix="cp"):
        self.p = p
        self.valid = getattr(dut, f"{prefix}_valid")
        self.buses = [getattr(dut, f"{prefix}_{b}") for b in ("xi", "xq", "yi", "yq")]
        self.tag = getattr(dut, f"{prefix}_tag")
        self._beats = []
        self.stream = None
        self.driver = None
        self.prefix = prefix
        self.taken = 0

    def attach(self, stream, driver):
        """Take beats from the recorder's stream (cpr output only)."""
        if self.prefix == "cp":
            self.stream = stream
            self.driver = driver

    def _sync(self, limit=None):
        if self.stream is None:
            return
        limit = self.stream.complete() if limit is None else limit
        names = [f"cp_{b}" for b in ("xi", "xq", "yi", "yq")]
        for clock, fields in self.stream.take(BenchStream.SYMBOLS, limit):
            if clock > self.taken:
                self._beats.append(([fields[n] for n in names], fields["cp_tag"]))
        self.taken = max(self.taken, limit)

    @property
    def beats(self):
        self._sync()
        return self._beats

    def sample(self):
        self._sync()
        if int(self.valid.value):
            self._beats.append(([int(b.value) for b in self.buses], int(self.tag.value)))
        if self.stream is not None:
            # the recorder's line of this clock arrives later and is dropped
            self.taken = self.driver.clocks

    def symbols(self):
        """Complex symbols (2 x beats*P) at unit amplitude and the beat index of each beat."""
        beats = self.beats
        lanes = [channel.unpack_many([beat[0][k] for beat in beats], self.p, 12).reshape(-1)
                 for k in range(4)]
        out = np.stack([lanes[0] + 1j * lanes[1], lanes[2] + 1j * lanes[3]])
        index = np.array([(tag >> regs.TAG_BEAT) & ((1 << regs.BEAT_W) - 1) for _, tag in beats])
        return out / regs.SYM_ONE, index


async def clock_and_reset(dut, period_ns=2.5, reset_clocks=8):
    """Start the clock and apply a reset."""
    from cocotb.clock import Clock

    # hold reset from time zero, then start the clock
    dut.rst_n.value = 0
    await Timer(2, unit="ns")
    cocotb.start_soon(Clock(dut.clk, period_ns, unit="ns").start())
    for _ in range(reset_clocks):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


class AdcAgent(uvm_agent):
    """ADC lanes and the synthesizer answer, driven from the bench's link."""

    def build_phase(self):
        self.bench = self.cdb_get("BENCH")

    def start_of_simulation_phase(self):
        self.logger.info(f"ADC driver: P={self.bench.p}, random gap rate {self.bench.gaps.rate}")


class ApbAgent(uvm_agent):
    """Register port; the driver exists once the bench has left reset."""

    def build_phase(self):
        self.bench = self.cdb_get("BENCH")


class DecoderMonitor(uvm_monitor):
    """Reports the decoder model's findings at the end of the test."""

    def build_phase(self):
        self.bench = self.cdb_get("BENCH")

    def check_phase(self):
        model = self.bench.decoder
        model.check_all()
        for clock, message in model.errors[:10]:
            self.logger.error(f"decoder: clock {clock}: {message}")
        assert not model.errors, f"decoder model found {len(model.errors)} errors"
        self.logger.info(f"decoder: {model.valid_high} LLR beats, {len(model.frames)} superframes, no framing error")


class TopEnv(uvm_env):
    """ADC, APB and decoder agents around zm_top."""

    def build_phase(self):
        self.adc = AdcAgent("adc", self)
        self.apb = ApbAgent("apb", self)
        self.decoder = DecoderMonitor("decoder", self)
