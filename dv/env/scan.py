import heapq

import numpy as np
from cocotb.handle import Immediate

from model import records as rec

from .ports import reader

SHIFT_SPACING = 4
# cycles the controller may still shift after the quiesce acknowledge falls (synchronizer and abort)
QUIESCE_GRACE = 8


def bits(vector):
    index = 0
    while vector:
        if vector & 1:
            yield index
        vector >>= 1
        index += 1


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

    def capture(self, pulses):
        self.store()
        self.model.capture(pulses)
        self.load()


class ScanBank:
    """The 16 partitions: scan chains with a capture function and stuck-at faults, the clock
    controller's capture handshake, and the quiesce responder of on-line windows."""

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
        self.cap_two = reader(self.dut.o_cap_two)
        self.last_shift = [-SHIFT_SPACING] * count
        self.shifts = [0] * count
        self.shift_cycles = [[] for _ in range(count)]
        self.captures = [[] for _ in range(count)]
        self.capture_pulses = [[] for _ in range(count)]
        self.abandoned = [0] * count
        self.done_falls = [[] for _ in range(count)]

        # capture handshake
        self.cap_state = ["idle"] * count
        self.cap_delay = [(3, 8)] * count
        self.cap_mode = ["normal"] * count
        self.late_cycles = 3000
        self.cap_done = 0
        self.prev_cap_req = 0

        # quiesce
        self.ack = 0
        self.ack_delay = (4, 12)
        self.chatter = [False] * count
        self.ack_low_since = [0] * count
        self.prev_quiesce_req = 0
        self.quiesce_rises = [[] for _ in range(count)]

        self._events = []
        self._sequence = 0

    def configure(self, partition, model, at_speed=False):
        """Attach a lbist.Partition whose chain length is the test's programmed length."""
        rng = self.bench.rng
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
            if kind == "done":
                if value:
                    self.cap_done |= 1 << partition
                    self.cap_state[partition] = "done"
                else:
                    self.cap_done &= ~(1 << partition)
                    self.cap_state[partition] = "idle"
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
                chains = self.chains[partition]
                if chains is None:
                    bench.error(f"shift on partition {partition} without a chain model")
                    continue
                chains.shift(self.scan_in_ports[partition]())
                self._update_scan_out(partition)

        self._sample_capture(s)
        self._sample_quiesce(s)

    def _sample_capture(self, s):
        bench = self.bench
        rising = s.cap_req & ~self.prev_cap_req
        falling = self.prev_cap_req & ~s.cap_req
        self.prev_cap_req = s.cap_req
        busy = sum(1 << p for p, state in enumerate(self.cap_state) if state != "idle")
        if s.scan_en & (busy | s.cap_req):
            bench.error(f"scan enable high during the capture handshake {s.scan_en & (busy | s.cap_req):#06x}")
        if not (rising or falling):
            return
        two = self.cap_two() if rising else 0
        for partition in bits(rising):
            if self.cap_state[partition] != "idle":
                bench.error(f"partition {partition} capture request before capture-done fell")
                continue
            if self.at_speed[partition] and not bench.pll.selected:
                bench.error(f"partition {partition} at-speed capture before the clock-select acknowledge")
            pulses = 2 if two >> partition & 1 else 1
            self.captures[partition].append(s.cycle)
            self.capture_pulses[partition].append(pulses)
            chains = self.chains[partition]
            if chains is None:
                bench.error(f"capture on partition {partition} without a chain model")
            else:
                chains.capture(pulses)
                self._update_scan_out(partition)
            self.cap_state[partition] = "request"
            mode = self.cap_mode[partition]
            if mode == "normal":
                self._schedule(s.cycle + 1 + bench.rng.randint(*self.cap_delay[partition]), "done", partition, 1)
            elif mode == "late":
                self._schedule(s.cycle + self.late_cycles, "done", partition, 1)
        for partition in bits(falling):
            state = self.cap_state[partition]
            if state == "request":
                # the controller gave up on a handshake that never ended
                self._cancel("done", partition)
                self.abandoned[partition] += 1
                self.cap_state[partition] = "idle"
            elif state == "done":
                self.cap_state[partition] = "release"
                self._schedule(s.cycle + 1 + bench.rng.randint(*self.cap_delay[partition]), "done", partition, 0)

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
