import heapq
from bisect import bisect_left, bisect_right

import numpy as np
from cocotb.handle import Immediate
from cocotb.triggers import ValueChange

from model import records as rec

from .ports import reader

SHIFT_SPACING = 4
# per-pattern overhead limit beyond the strobes and the capture handshake
OVERHEAD_TARGET = 4
# cycles from capture-done falling to the sequencer seeing it low
SYNC_CYCLES = 2
# cycles the controller may still shift after the quiesce acknowledge falls (synchronizer and abort)
QUIESCE_GRACE = 8


def bits(vector):
    index = 0
    while vector:
        if vector & 1:
            yield index
        vector >>= 1
        index += 1


def port_activity(test, run):
    """(strobes, capture requests) that a run of a model LbistTest gives at the ports, from its
    lbist.LbistRun. A passing run gives every strobe and T requests. A failing run stops at the
    strobe that absorbs the last response of its interval, and its captures end with that of
    the pattern whose shift absorbed it."""
    if run.passed:
        return run.strobes, test.total_patterns
    last = test.interval_ends()[run.interval]
    return run.strobes, min(last + 2, test.total_patterns)


class Chains:
    """The flops of a lbist.Partition held as one int per chain position, bit c of a word being
    chain c, so that a shift is a list rotation. The partition's own capture function runs on
    its numpy state, copied in and out around each capture."""

    def __init__(self, model):
        self.model = model
        self.bytes = (model.chains + 7) // 8
        self.lengths = sorted({int(length) for length in model.lengths})
        self.out_masks = {
            length: sum(1 << chain for chain in range(model.chains) if model.lengths[chain] == length)
            for length in self.lengths
        }
        self.forced = {}
        for (chain, flop), value in model.faults.items():
            keep, force = self.forced.get(flop, (-1, 0))
            self.forced[flop] = (keep & ~(1 << chain), force | value << chain)
        self.load()

    def load(self):
        """Take the words from the model's state."""
        packed = np.packbits(self.model.state.T, axis=1, bitorder="little")
        self.words = [int.from_bytes(row.tobytes(), "little") for row in packed]

    def store(self):
        """Write the words back into the model's state."""
        raw = b"".join(word.to_bytes(self.bytes, "little") for word in self.words)
        rows = np.frombuffer(raw, dtype=np.uint8).reshape(len(self.words), self.bytes)
        bits = np.unpackbits(rows, axis=1, bitorder="little")[:, : self.model.chains]
        self.model.state[:, :] = bits.T

    def out(self):
        if len(self.lengths) == 1:
            return self.words[self.lengths[0] - 1]
        return sum(self.words[length - 1] & mask for length, mask in self.out_masks.items())

    def shift(self, scan_in):
        words = self.words
        words.pop()
        words.insert(0, scan_in)
        for flop, (keep, force) in self.forced.items():
            words[flop] = words[flop] & keep | force

    def launch(self, scan_in):
        """The launch shift of a launch-on-shift window, done by the model so that it keeps the
        state before the launch for its transition faults."""
        self.store()
        self.model.launch_shift(scan_in)
        self.load()

    def capture(self, mask, los, at_speed):
        self.store()
        self.model.capture_window(mask, los, at_speed)
        self.load()


class Request:
    """A capture request as the clock controller took it."""

    __slots__ = ("cycle", "mask", "los", "mode", "scan_in", "launched")

    def __init__(self, cycle, mask, los, mode):
        self.cycle = cycle
        self.mask = mask
        self.los = los
        self.mode = mode
        self.scan_in = None
        self.launched = None


class ScanBank:
    """The 16 partitions: scan chains with a capture function, stuck-at and transition faults,
    the clock controller's capture handshake with both launch modes, and the quiesce responder
    of on-line windows.

    On a launch-on-shift request the controller shifts every chain once from the held scan-in
    word, launch_delay cycles after it sees the request, and gives the masked pulses
    pulse_delay cycles later. A launch delay of 0 is a capture clock faster than the core
    clock: the launch shift comes before the next core edge, so a sequencer that samples the
    launch bit one edge late sees the shifted chains."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        count = rec.NUM_PARTITIONS
        self.models = [None] * count
        self.chains = [None] * count
        self.at_speed = [False] * count
        self.scan_out = [0] * count
        self.scan_out_dirty = set()
        self.scan_in_ports = [reader(self.dut.o_scan_in[partition]) for partition in range(count)]
        self.scan_out_ports = [self.dut.i_scan_out[partition] for partition in range(count)]
        self.last_shift = [-SHIFT_SPACING] * count
        self.shifts = [0] * count
        self.shift_cycles = [[] for _ in range(count)]
        self.captures = [[] for _ in range(count)]
        self.capture_procs = [[] for _ in range(count)]
        self.abandoned = [0] * count
        self.done_falls = [[] for _ in range(count)]
        self.done_rises = [[] for _ in range(count)]
        # port words of chosen partitions: ("shift" or "launch", scan-in word, scan-out word sampled)
        self.words = [None] * count

        # capture handshake
        self.cap_state = ["idle"] * count
        self.cap_delay = [(3, 8)] * count
        self.cap_mode = ["normal"] * count
        self.late_cycles = 3000
        self.launch_delay = [(1, 3)] * count
        self.pulse_delay = [(0, 2)] * count
        self.cap_done = 0
        self.prev_cap_req = 0
        self.prev_scan_en = 0
        self.requests = [None] * count
        self.busy = 0
        self.los_busy = 0
        self.held_mask = 0
        self.held_los = 0
        self.scan_in_changed = [0] * count

        # quiesce
        self.ack = 0
        self.ack_delay = (4, 12)
        self.chatter = [False] * count
        self.ack_low_since = [0] * count
        self.prev_quiesce_req = 0
        self.quiesce_rises = [[] for _ in range(count)]

        self._events = []
        self._sequence = 0

    def start(self):
        self.bench.start_task(self._watch_scan_in())

    async def _watch_scan_in(self):
        """Cycle of the last change of each partition's scan-in word.

        The words are compared as bit strings, because a gate-level netlist leaves them unknown
        until a test first writes them."""
        handle = self.dut.o_scan_in
        raw = handle._handle
        width = rec.NUM_CHAINS
        total = len(handle)
        slices = [slice(total - (partition + 1) * width, total - partition * width) for partition in range(total // width)]
        previous = raw.get_signal_val_binstr()
        while True:
            await ValueChange(handle)
            value = raw.get_signal_val_binstr()
            cycle = self.bench.sample_cycle()
            for partition, bits in enumerate(slices):
                if value[bits] != previous[bits]:
                    self.scan_in_changed[partition] = cycle
            previous = value

    def record_words(self, partition):
        """Keep the scan-in and scan-out words of every shift and launch of a partition."""
        self.words[partition] = []

    def configure(self, partition, model, at_speed=False):
        """Attach a lbist.Partition whose chain length is the test's programmed length."""
        rng = self.bench.rng
        # A transition fault in a first pattern that launches on shift sees the last flop of each
        # chain as it was before the test, so those partitions start from the model's own state.
        if not model.transitions:
            model.state[:, :] = np.array(
                [[rng.getrandbits(1) for _ in range(model.depth)] for _ in range(model.chains)], dtype=np.uint8
            )
        model._force()
        self.models[partition] = model
        self.chains[partition] = Chains(model)
        self.at_speed[partition] = at_speed
        self._update_scan_out(partition)
        self.bench.wake()

    def _update_scan_out(self, partition):
        chains = self.chains[partition]
        word = chains.out() if chains is not None else 0
        if word != self.scan_out[partition]:
            self.scan_out[partition] = word
            self.scan_out_dirty.add(partition)

    def next_drive(self):
        """First cycle in which an input of the bank changes, None if nothing is pending."""
        if self.scan_out_dirty:
            return self.bench.cycle + 1
        return self._events[0][0] if self._events else None

    def _schedule(self, cycle, kind, partition, value):
        self._sequence += 1
        heapq.heappush(self._events, (cycle, self._sequence, kind, partition, value))
        self.bench.wake()

    def _cancel(self, kind, partition):
        self._events = [event for event in self._events if not (event[2] == kind and event[3] == partition)]
        heapq.heapify(self._events)

    def drop_ack(self, partition, after=0):
        """Drop the quiesce acknowledge of a partition while its request stays up."""
        self._cancel("ack", partition)
        self._schedule(self.bench.cycle + after, "ack", partition, 0)

    def drive(self):
        now = self.bench.cycle
        cap_changed = False
        ack_changed = False
        while self._events and self._events[0][0] <= now:
            _, _, kind, partition, value = heapq.heappop(self._events)
            if kind == "launch":
                self._launch(partition)
            elif kind == "pulses":
                self._pulses(partition)
            elif kind == "done":
                if value:
                    self._done_rises(partition, now)
                    self.cap_done |= 1 << partition
                    self.cap_state[partition] = "done"
                else:
                    self.cap_done &= ~(1 << partition)
                    self._idle(partition)
                    self.done_falls[partition].append(now)
                cap_changed = True
            else:
                if value:
                    self.ack |= 1 << partition
                else:
                    if self.ack >> partition & 1:
                        self.ack_low_since[partition] = now
                    self.ack &= ~(1 << partition)
                ack_changed = True
        if cap_changed:
            self.dut.i_cap_done.value = Immediate(self.cap_done)
        if ack_changed:
            self.dut.i_quiesce_ack.value = Immediate(self.ack)
        for partition in self.scan_out_dirty:
            self.scan_out_ports[partition].value = Immediate(self.scan_out[partition])
        self.scan_out_dirty.clear()

    def _drive_scan_out(self, partition):
        """Drive a new scan-out word at once, for a launch shift before the next core edge."""
        self._update_scan_out(partition)
        if partition in self.scan_out_dirty:
            self.scan_out_ports[partition].value = Immediate(self.scan_out[partition])
            self.scan_out_dirty.discard(partition)

    def _launch(self, partition):
        request = self.requests[partition]
        chains = self.chains[partition]
        if request is None or chains is None:
            return
        request.scan_in = self.scan_in_ports[partition]()
        request.launched = self.bench.cycle
        chains.launch(request.scan_in)
        self._drive_scan_out(partition)
        delay = self.bench.rng.randint(*self.pulse_delay[partition])
        if delay:
            self._schedule(self.bench.cycle + delay, "pulses", partition, 0)
        else:
            self._pulses(partition)

    def _pulses(self, partition):
        request = self.requests[partition]
        chains = self.chains[partition]
        if request is None or chains is None:
            return
        chains.capture(request.mask, request.los, self.at_speed[partition])
        if request.los:
            self._drive_scan_out(partition)
        else:
            self._update_scan_out(partition)
        self._release(partition)

    def _release(self, partition):
        """Capture-done after the last pulse, in the controller's own time."""
        mode = self.requests[partition].mode
        now = self.bench.cycle
        if mode == "normal":
            self._schedule(now + 1 + self.bench.rng.randint(*self.cap_delay[partition]), "done", partition, 1)
        elif mode == "late":
            self._schedule(self.requests[partition].cycle + self.late_cycles, "done", partition, 1)

    def _done_rises(self, partition, now):
        """The launch word must stay on the scan inputs until capture-done rises."""
        self.done_rises[partition].append(now)
        request = self.requests[partition]
        if request is None or not request.los:
            return
        if self.scan_in_changed[partition] >= request.cycle:
            self.bench.error(f"partition {partition} scan-in word changed at cycle {self.scan_in_changed[partition]}, "
                             f"during the launch-on-shift request of cycle {request.cycle}")
        if request.launched is None:
            self.bench.error(f"partition {partition} capture-done without the launch shift")

    def sample(self, s):
        bench = self.bench
        active = s.shift | s.scan_en | s.cap_req
        if active & s.part_rst:
            bench.error(f"scan activity {active & s.part_rst:#06x} on partitions held in reset")
        if active & ~s.clamp:
            bench.error(f"scan activity {active & ~s.clamp & 0xFFFF:#06x} without clamps")
        if s.shift & ~s.scan_en:
            bench.error(f"shift strobe {s.shift & ~s.scan_en:#06x} with scan enable low")
        online = bench.online_mask
        if online and (active | s.mem_en) & online & ~s.quiesce_req:
            bench.error(f"on-line test activity {(active | s.mem_en) & online:#06x} without a quiesce request")
        if online and (active | s.mem_en) & ~online:
            bench.error(f"test activity {(active | s.mem_en) & ~online:#06x} outside the on-line target")

        if s.shift:
            for partition in bits(s.shift):
                if s.cycle - self.last_shift[partition] < SHIFT_SPACING:
                    bench.error(f"partition {partition} shift strobes {s.cycle - self.last_shift[partition]} cycles apart")
                self.last_shift[partition] = s.cycle
                self.shifts[partition] += 1
                self.shift_cycles[partition].append(s.cycle)
                if online >> partition & 1 and not self.ack >> partition & 1:
                    if s.cycle - self.ack_low_since[partition] > QUIESCE_GRACE:
                        bench.error(f"partition {partition} shifts without the quiesce acknowledge")
                if (self.busy | s.cap_req) >> partition & 1:
                    bench.error(f"partition {partition} shift strobe during the capture handshake")
                chains = self.chains[partition]
                if chains is None:
                    bench.error(f"shift on partition {partition} without a chain model")
                    continue
                scan_in = self.scan_in_ports[partition]()
                if self.words[partition] is not None:
                    self.words[partition].append(("shift", scan_in, self.scan_out[partition]))
                chains.shift(scan_in)
                self._update_scan_out(partition)

        self._sample_capture(s)
        self._sample_quiesce(s)

    def _sample_capture(self, s):
        bench = self.bench
        rising = s.cap_req & ~self.prev_cap_req
        falling = self.prev_cap_req & ~s.cap_req
        self.prev_cap_req = s.cap_req
        previous_scan_en = self.prev_scan_en
        self.prev_scan_en = s.scan_en
        busy = self.busy | s.cap_req
        los = self.los_busy & ~rising | s.cap_los & rising
        # a core reset drops the request and scan enable together, in the first cycle after a
        # one-cycle reset, so the scan enable rules skip the reset cycles and that one
        if s.cycle - bench.last_reset_cycle > 1:
            if s.scan_en & busy & ~los:
                bench.error(f"scan enable high during a launch-on-capture handshake {s.scan_en & busy & ~los:#06x}")
            if ~s.scan_en & los:
                bench.error(f"scan enable low during a launch-on-shift handshake {~s.scan_en & los & 0xFFFF:#06x}")
        if rising or falling:
            self._rising(s, rising, previous_scan_en)
            self._falling(s, falling)
        if s.cap_mask != self.held_mask or s.cap_los != self.held_los:
            self._check_held(s)

    def _rising(self, s, rising, previous_scan_en):
        bench = self.bench
        width = rec.PULSE_MASK_W
        for partition in bits(rising):
            mask = s.cap_mask >> (width * partition) & ((1 << width) - 1)
            los = s.cap_los >> partition & 1
            self.held_mask |= mask << (width * partition)
            self.held_los |= los << partition
            if self.cap_state[partition] != "idle":
                bench.error(f"partition {partition} capture request before capture-done fell")
                continue
            if self.at_speed[partition] and not bench.pll.selected:
                bench.error(f"partition {partition} at-speed capture before the clock-select acknowledge")
            request = Request(s.cycle, mask, bool(los), self.cap_mode[partition])
            if not mask:
                bench.error(f"partition {partition} capture request with mask 0")
                request.mask = 1
            if not los and previous_scan_en >> partition & 1:
                bench.error(f"partition {partition} launch-on-capture request less than a cycle after scan enable fell")
            self.requests[partition] = request
            self.captures[partition].append(s.cycle)
            self.capture_procs[partition].append((mask, request.los))
            self.cap_state[partition] = "request"
            self.busy |= 1 << partition
            self.los_busy |= los << partition
            chains = self.chains[partition]
            if chains is None:
                bench.error(f"capture on partition {partition} without a chain model")
                self._release(partition)
                continue
            if los:
                if self.words[partition] is not None:
                    self.words[partition].append(("launch", self.scan_in_ports[partition](), self.scan_out[partition]))
                delay = bench.rng.randint(*self.launch_delay[partition])
                if delay:
                    self._schedule(s.cycle + delay, "launch", partition, 0)
                else:
                    self._launch(partition)
            else:
                self._pulses(partition)

    def _falling(self, s, falling):
        width = rec.PULSE_MASK_W
        for partition in bits(falling):
            self.held_mask &= ~(((1 << width) - 1) << (width * partition))
            self.held_los &= ~(1 << partition)
            state = self.cap_state[partition]
            if state == "request":
                # the controller gave up on a handshake that never ended
                for kind in ("done", "launch", "pulses"):
                    self._cancel(kind, partition)
                self.abandoned[partition] += 1
                self._idle(partition)
            elif state == "done":
                self.cap_state[partition] = "release"
                self._schedule(s.cycle + 1 + self.bench.rng.randint(*self.cap_delay[partition]), "done", partition, 0)

    def _idle(self, partition):
        self.cap_state[partition] = "idle"
        self.busy &= ~(1 << partition)
        self.los_busy &= ~(1 << partition)

    def _check_held(self, s):
        """Mask and launch mode are held with the request and 0 while it is low."""
        width = rec.PULSE_MASK_W
        for partition in range(rec.NUM_PARTITIONS):
            mask = s.cap_mask >> (width * partition) & ((1 << width) - 1)
            los = s.cap_los >> partition & 1
            held = self.held_mask >> (width * partition) & ((1 << width) - 1)
            held_los = self.held_los >> partition & 1
            if (mask, los) == (held, held_los):
                continue
            if s.cap_req >> partition & 1:
                self.bench.error(f"partition {partition} capture mask {mask:#x} and launch mode {los} changed from "
                                 f"{held:#x} and {held_los} during the request")
            else:
                self.bench.error(f"partition {partition} capture mask {mask:#x} and launch mode {los} without a request")

    def run_activity(self, partition):
        """(entry, strobes, capture requests) of every LBIST run on a partition so far, in order,
        with the runs the port monitors found. A run's activity lasts until the next run of the
        partition starts, so strobes and captures given after a verdict or an abort count with it."""
        runs = [run for run in self.bench.monitors.runs if run.kind == rec.KIND_LBIST and run.target == partition]
        shifts = self.shift_cycles[partition]
        captures = self.captures[partition]
        result = []
        for position, run in enumerate(runs):
            end = runs[position + 1].start if position + 1 < len(runs) else float("inf")
            strobes = bisect_left(shifts, end) - bisect_left(shifts, run.start)
            requests = bisect_left(captures, end) - bisect_left(captures, run.start)
            result.append((run.entry, strobes, requests))
        return result

    def pattern_overheads(self, partition, since=0, count=None):
        """Per pattern after the first, over count requests from a cycle on: cycles from one
        capture request to the next, less the capture handshake (request to capture-done seen
        low) and 4 cycles per strobe between them. Returns (overhead, strobes, procedure of the
        later pattern)."""
        skipped = bisect_left(self.captures[partition], since)
        requests = self.captures[partition][skipped:][:count]
        procs = self.capture_procs[partition][skipped:]
        falls = self.done_falls[partition]
        shifts = self.shift_cycles[partition]
        result = []
        for number in range(len(requests) - 1):
            start, end = requests[number], requests[number + 1]
            first = bisect_right(falls, start)
            if first == len(falls) or falls[first] >= end:
                continue
            fall = falls[first]
            strobes = bisect_left(shifts, end) - bisect_right(shifts, start)
            result.append((end - start - (fall + SYNC_CYCLES - start) - SHIFT_SPACING * strobes, strobes,
                           procs[number + 1]))
        return result

    def overhead_problems(self, test, since=0):
        """Overheads of the patterns after the first of one run of a model LbistTest, from a
        cycle on: each within the target, with the table's procedure and L or L - 1 strobes.
        Patterns that load a seed are named in the messages."""
        partition = test.partition_index
        total = test.total_patterns
        overheads = self.pattern_overheads(partition, since, total)
        if len(overheads) != total - 1:
            return [f"partition {partition}: {len(overheads)} pattern overheads measured, {total - 1} expected"]
        problems = []
        for pattern, (overhead, strobes, (mask, los)) in enumerate(overheads, start=1):
            procedure = test.procedure(pattern)
            name = f"partition {partition} pattern {pattern}"
            if (mask, los) != (procedure.mask, procedure.los):
                problems.append(f"{name}: request {mask:#06b} los {int(los)}, table {procedure}")
            want = test.length - 1 if procedure.los else test.length
            if strobes != want:
                problems.append(f"{name}: {strobes} strobes, {want} expected")
            if overhead > OVERHEAD_TARGET:
                reload = test.seed_count and pattern >= test.patterns and \
                    (pattern - test.patterns) % test.seed_period == 0
                problems.append(f"{name} ({procedure}{', reload' if reload else ''}): overhead {overhead} cycles, "
                                f"target {OVERHEAD_TARGET}")
        return problems

    def _sample_quiesce(self, s):
        rising = s.quiesce_req & ~self.prev_quiesce_req
        falling = self.prev_quiesce_req & ~s.quiesce_req
        self.prev_quiesce_req = s.quiesce_req
        rng = self.bench.rng
        for partition in bits(rising):
            self.quiesce_rises[partition].append(s.cycle)
            self._cancel("ack", partition)
            cycle = s.cycle + rng.randint(*self.ack_delay)
            if self.chatter[partition]:
                for _ in range(3):
                    self._schedule(cycle, "ack", partition, 1)
                    cycle += rng.randint(1, 4)
                    self._schedule(cycle, "ack", partition, 0)
                    cycle += rng.randint(1, 4)
            self._schedule(cycle, "ack", partition, 1)
        for partition in bits(falling):
            self._cancel("ack", partition)
            self._schedule(s.cycle + rng.randint(*self.ack_delay), "ack", partition, 0)
