import heapq

import numpy as np

from model import records as rec

CHAIN_MASK = (1 << rec.NUM_CHAINS) - 1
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


def last_flops(partition):
    rows = np.arange(partition.chains)
    out = partition.state[rows, partition.lengths - 1]
    return int.from_bytes(np.packbits(out.astype(np.uint8), bitorder="little").tobytes(), "little")


class ScanBank:
    """The 16 partitions: scan chains with a capture function and stuck-at faults, the clock
    controller's capture handshake, and the quiesce responder of on-line windows."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        count = rec.NUM_PARTITIONS
        self.models = [None] * count
        self.at_speed = [False] * count
        self.scan_out = 0
        self.scan_out_dirty = False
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
        self.at_speed[partition] = at_speed
        self._update_scan_out(partition)

    def _update_scan_out(self, partition):
        model = self.models[partition]
        word = last_flops(model) if model is not None else 0
        shift = rec.NUM_CHAINS * partition
        self.scan_out = (self.scan_out & ~(CHAIN_MASK << shift)) | (word << shift)
        self.scan_out_dirty = True

    def _schedule(self, cycle, kind, partition, value):
        self._sequence += 1
        heapq.heappush(self._events, (cycle, self._sequence, kind, partition, value))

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
            self.dut.i_cap_done.value = self.cap_done
        if ack_changed:
            self.dut.i_quiesce_ack.value = self.ack
        if self.scan_out_dirty:
            self.dut.i_scan_out.value = self.scan_out
            self.scan_out_dirty = False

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
            scan_in = self.dut.o_scan_in.value.to_unsigned()
            for partition in bits(s.shift):
                if s.cycle - self.last_shift[partition] < SHIFT_SPACING:
                    bench.error(f"partition {partition} shift strobes {s.cycle - self.last_shift[partition]} cycles apart")
                self.last_shift[partition] = s.cycle
                self.shifts[partition] += 1
                self.shift_cycles[partition].append(s.cycle)
                if online >> partition & 1 and not self.ack >> partition & 1:
                    if s.cycle - self.ack_low_since[partition] > QUIESCE_GRACE:
                        bench.error(f"partition {partition} shifts without the quiesce acknowledge")
                model = self.models[partition]
                if model is None:
                    bench.error(f"shift on partition {partition} without a chain model")
                    continue
                model.shift((scan_in >> (rec.NUM_CHAINS * partition)) & CHAIN_MASK)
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
        two = self.dut.o_cap_two.value.to_unsigned() if rising else 0
        for partition in bits(rising):
            if self.cap_state[partition] != "idle":
                bench.error(f"partition {partition} capture request before capture-done fell")
                continue
            if self.at_speed[partition] and not bench.pll.selected:
                bench.error(f"partition {partition} at-speed capture before the clock-select acknowledge")
            pulses = 2 if two >> partition & 1 else 1
            self.captures[partition].append(s.cycle)
            self.capture_pulses[partition].append(pulses)
            model = self.models[partition]
            if model is None:
                bench.error(f"capture on partition {partition} without a chain model")
            else:
                model.capture(pulses)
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
