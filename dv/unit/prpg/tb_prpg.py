import random

import cocotb
from cocotb.triggers import FallingEdge

from env import unit_bench
from model import lbist
from model import records as rec
from model.records import (CAUSE_CAPTURE_TIMEOUT, CAUSE_MISMATCH, CAUSE_NONE, DONE_ABORTED, DONE_FAIL,
                           DONE_PASS)

STROBE_PERIOD = 4
MAX_OVERHEAD = 4
ABORT_BOUND = 3
INPUTS = ("i_start_valid", "i_start", "i_abort", "i_done_ready", "i_resp_fail", "i_resp_pass",
          "i_resp_result", "i_capture_ack", "i_capture_busy", "i_capture_stuck", "i_clock_ready")


def value(signal):
    return int(signal.value)


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


class Lane:
    """One partition: capture channel, response stub and completion port, with an output trace."""

    def __init__(self, partition, seed, patterns, chain_length, at_speed=0, two_pulses=0,
                 ack_delay=(1, 6), ready_chance=0.5):
        self.partition = partition
        self.seed = seed
        self.patterns = patterns
        self.chain_length = chain_length
        self.at_speed = at_speed
        self.two_pulses = two_pulses
        self.ack_delay = ack_delay
        self.ready_chance = ready_chance
        self.result = random.getrandbits(rec.DETAIL_W)

        # scripted events, as cycle numbers or triggers
        self.abort_cycles = set()
        self.abort_on_strobe = None
        self.abort_on_capture = None
        self.abort_delay = 1
        self.fail_on_strobe = None
        self.fail_on_capture = None
        self.stuck_capture = None

        # trace
        self.start_cycle = None
        self.strobes = []
        self.response_ends = []
        self.captures = []
        self.stops = []
        self.done_cycles = []
        self.done = None
        self.trace = {}

        # models
        self.request_cycle = None
        self.ack_cycle = None
        self.stuck = 0
        self.responses = 0
        self.verdict_cycle = None
        self.verdict = None

    def start_word(self):
        return unit_bench.lbist_start_word({
            "seed": self.seed,
            "patterns": self.patterns,
            "chain_length": self.chain_length,
            "interval_log": random.getrandbits(5),
            "sig_base": random.getrandbits(8),
            "two_pulses": self.two_pulses,
            "at_speed": self.at_speed,
        })

    def step(self, cycle, out):
        """Observe this cycle's outputs and return this cycle's inputs."""
        p = self.partition
        shift = (out["shift"] >> p) & 1
        absorb = (out["absorb"] >> p) & 1
        scan_en = (out["scan_en"] >> p) & 1
        capture_req = (out["capture_req"] >> p) & 1
        capture_two = (out["capture_two"] >> p) & 1
        done_valid = (out["done_valid"] >> p) & 1
        self.trace[cycle] = {
            "scan_en": scan_en,
            "capture_req": capture_req,
            "capture_two": capture_two,
            "at_speed": (out["at_speed"] >> p) & 1,
        }
        inputs = {"abort": 0, "ready": 0, "fail": 0, "pass": 0, "ack": 0, "busy": 0,
                  "stuck": self.stuck}

        if shift:
            self.strobes.append((cycle, field(out["scan_in"], p, rec.NUM_CHAINS), absorb))
            if self.abort_on_strobe == len(self.strobes):
                self.abort_cycles.add(cycle)
            if self.fail_on_strobe == len(self.strobes):
                self.verdict = ("fail", cycle)
        if (out["response_end"] >> p) & 1:
            self.response_ends.append(cycle)
            self.responses += 1
            if self.responses == self.patterns and self.verdict is None:
                self.verdict = ("pass", cycle + random.randint(1, 6))
        if (out["channel_stop"] >> p) & 1:
            self.stops.append(cycle)
            self.verdict = None

        # capture channel
        if capture_req and self.request_cycle is None:
            self.request_cycle = cycle
            self.captures.append([cycle, None])
            index = len(self.captures)
            if self.stuck_capture == index:
                self.ack_cycle = None
                self.stuck_cycle = cycle + random.randint(2, 8)
            else:
                self.ack_cycle = cycle + random.randint(*self.ack_delay)
            if self.abort_on_capture == index:
                self.abort_cycles.add(cycle + self.abort_delay)
            if self.fail_on_capture == index:
                self.verdict = ("fail", cycle + 1)
        if self.request_cycle is not None:
            assert capture_req, f"partition {p}: capture request dropped before its acknowledge"
            inputs["busy"] = 1
            if cycle == self.ack_cycle:
                inputs["ack"] = 1
                self.captures[-1][1] = cycle
                self.request_cycle = None
            elif self.stuck_capture == len(self.captures) and cycle >= self.stuck_cycle:
                self.stuck = 1
                inputs["stuck"] = 1
                self.request_cycle = None
        if self.stuck:
            inputs["busy"] = 1

        # response channel stub
        if self.verdict is not None and self.verdict[1] == cycle:
            inputs[self.verdict[0]] = 1
            self.verdict = None

        if cycle in self.abort_cycles:
            inputs["abort"] = 1

        # completion port
        if done_valid:
            self.done_cycles.append(cycle)
            if random.random() < self.ready_chance:
                inputs["ready"] = 1
                assert self.done is None, f"partition {p}: second completion"
                self.done = (cycle, rec.DONE_LAYOUT.unpack(field(out["done"], p, rec.DONE_W)))
        return inputs

    # checks

    def passes(self):
        """Strobes grouped by scan pass (patterns, then the final unload)."""
        length = self.chain_length
        return [self.strobes[i:i + length] for i in range(0, len(self.strobes), length)]

    def check_stream(self, strobes):
        expected = lbist.scan_in_stream(self.seed, strobes)
        assert len(self.strobes) == strobes, f"{len(self.strobes)} strobes, expected {strobes}"
        for k, ((cycle, word, absorb), model) in enumerate(zip(self.strobes, expected)):
            assert word == model, f"strobe {k} (cycle {cycle}): scan-in {word:#x}, model {model:#x}"
            assert absorb == int(k >= self.chain_length), f"strobe {k}: absorb {absorb}"

    def check_spacing(self):
        for group in self.passes():
            gaps = {b[0] - a[0] for a, b in zip(group, group[1:])}
            assert gaps <= {STROBE_PERIOD}, f"strobe spacing {sorted(gaps)} inside a pass"

    def check_responses(self):
        groups = self.passes()
        expected = [group[-1][0] + 1 for group in groups[1:] if len(group) == self.chain_length]
        assert self.response_ends == expected, \
            f"response ends at {self.response_ends}, expected {expected}"

    def check_captures(self):
        """Captures sit between passes, scan enable is low only around them; returns overheads."""
        groups = self.passes()
        overheads = []
        for index, (request, ack) in enumerate(self.captures):
            last = groups[index][-1][0]
            assert request > last, f"capture {index} requested before the last strobe"
            if index + 1 < len(groups) and ack is not None:
                first = groups[index + 1][0][0]
                assert first > ack, f"strobe of pass {index + 1} before the capture acknowledge"
                period = first - groups[index][0][0]
                overheads.append(period - STROBE_PERIOD * self.chain_length - (ack - request))
            for cycle in range(request, (ack or request) + 1):
                assert self.trace[cycle]["scan_en"] == 0, f"scan enable high during capture {index}"
                assert self.trace[cycle]["capture_two"] == self.two_pulses

        end = self.done_cycles[0] if self.done_cycles else max(self.trace) + 1
        strobe_cycles = {s[0] for s in self.strobes}
        low = [c for c in range(self.start_cycle + 1, end) if not self.trace[c]["scan_en"]]
        windows = []
        for index, group in enumerate(groups[:self.patterns]):
            if len(group) == self.chain_length:
                following = groups[index + 1][0][0] if index + 1 < len(groups) else end
                windows.append((group[-1][0], following - 1))
        for cycle in low:
            assert cycle not in strobe_cycles
            assert any(a < cycle <= b + 1 for a, b in windows), \
                f"scan enable low at cycle {cycle} outside a capture"
        outside = [c for c in self.trace if c <= self.start_cycle or c >= end]
        assert all(self.trace[c]["scan_en"] == 0 for c in outside), "scan enable high outside the test"
        for cycle in range(self.start_cycle + 1, end):
            assert self.trace[cycle]["at_speed"] == self.at_speed, f"at-speed flag at cycle {cycle}"
        return overheads

    def check_done(self, status, cause, detail):
        assert self.done is not None, f"partition {self.partition}: no completion"
        cycle, done = self.done
        assert done["status"] == status, f"status {done['status']}, expected {status}"
        assert done["cause"] == cause, f"cause {done['cause']}, expected {cause}"
        assert done["new_repair"] == 0
        assert done["detail"] == detail, "completion detail"
        assert self.done_cycles == list(range(self.done_cycles[0], cycle + 1)), \
            "done valid dropped before ready"
        assert len(self.stops) == 1 and self.stops[0] == self.done_cycles[0], \
            f"channel stop at {self.stops}, done valid from {self.done_cycles[0]}"


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.lanes = []
        self.clock_ready = 1
        self.pending_starts = []

    async def reset(self):
        await unit_bench.reset(self.dut, INPUTS)

    def start(self, lane):
        self.lanes.append(lane)
        self.pending_starts.append(lane)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        out = {
            "shift": value(dut.o_shift),
            "absorb": value(dut.o_absorb),
            "scan_en": value(dut.o_scan_en),
            "scan_in": value(dut.o_scan_in),
            "response_end": value(dut.o_response_end),
            "channel_stop": value(dut.o_channel_stop),
            "capture_req": value(dut.o_capture_req),
            "capture_two": value(dut.o_capture_two),
            "at_speed": value(dut.o_at_speed),
            "done_valid": value(dut.o_done_valid),
            "done": value(dut.o_done),
        }
        names = ("abort", "ready", "fail", "pass", "ack", "busy", "stuck")
        vectors = dict.fromkeys(names, 0)
        result = 0
        for lane in self.lanes:
            inputs = lane.step(self.cycle, out)
            for name in names:
                vectors[name] |= inputs[name] << lane.partition
            result |= lane.result << (lane.partition * rec.DETAIL_W)

        # one start every second cycle on the shared bus
        start_valid = 0
        if self.pending_starts and self.cycle % 2 == 0:
            lane = self.pending_starts.pop(0)
            lane.start_cycle = self.cycle
            start_valid = 1 << lane.partition
            dut.i_start.value = lane.start_word()
        dut.i_start_valid.value = start_valid
        dut.i_abort.value = vectors["abort"]
        dut.i_done_ready.value = vectors["ready"]
        dut.i_resp_fail.value = vectors["fail"]
        dut.i_resp_pass.value = vectors["pass"]
        dut.i_resp_result.value = result
        dut.i_capture_ack.value = vectors["ack"]
        dut.i_capture_busy.value = vectors["busy"]
        dut.i_capture_stuck.value = vectors["stuck"]
        dut.i_clock_ready.value = self.clock_ready
        return out

    async def run_until_done(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if all(lane.done is not None for lane in self.lanes):
                for _ in range(8):
                    await self.step()
                return
        raise AssertionError("runs did not complete")


def random_seed():
    return random.getrandbits(64) or 1


@cocotb.test()
async def short_lbist(dut):
    """Chain length 5, 3 patterns: scan-in stream strobe by strobe, spacing and overhead."""
    bench = Bench(dut)
    await bench.reset()
    lane = Lane(3, random_seed(), patterns=3, chain_length=5)
    bench.start(lane)
    await bench.run_until_done()

    lane.check_stream((lane.patterns + 1) * lane.chain_length)
    lane.check_spacing()
    lane.check_responses()
    overheads = lane.check_captures()
    assert len(lane.captures) == lane.patterns
    assert len(overheads) == lane.patterns
    assert max(overheads) <= MAX_OVERHEAD, f"per-pattern overhead {overheads}"
    lane.check_done(DONE_PASS, CAUSE_NONE, lane.result)
    dut._log.info("per-pattern overhead beyond %d-cycle strobes and the capture handshake: %s",
                  STROBE_PERIOD, overheads)


@cocotb.test()
async def concurrent_partitions(dut):
    """Several partitions at once, fastest capture handshakes, one at speed with two pulses."""
    bench = Bench(dut)
    await bench.reset()
    lanes = [
        Lane(0, random_seed(), patterns=6, chain_length=1, ack_delay=(1, 1)),
        Lane(5, random_seed(), patterns=4, chain_length=3, two_pulses=1, at_speed=1),
        Lane(9, random_seed(), patterns=2, chain_length=8, ack_delay=(1, 2)),
        Lane(15, random_seed(), patterns=1, chain_length=4, two_pulses=1),
    ]
    for lane in lanes:
        bench.start(lane)
    await bench.run_until_done()

    for lane in lanes:
        lane.check_stream((lane.patterns + 1) * lane.chain_length)
        lane.check_spacing()
        lane.check_responses()
        overheads = lane.check_captures()
        assert max(overheads) <= MAX_OVERHEAD, f"per-pattern overhead {overheads}"
        lane.check_done(DONE_PASS, CAUSE_NONE, lane.result)


@cocotb.test()
async def at_speed_waits_for_clock(dut):
    """An at-speed capture is requested only once the clock is ready."""
    bench = Bench(dut)
    await bench.reset()
    bench.clock_ready = 0
    lane = Lane(7, random_seed(), patterns=2, chain_length=2, at_speed=1)
    bench.start(lane)
    for _ in range(60):
        await bench.step()
    assert lane.captures == [], "capture requested before the clock was ready"
    assert len(lane.strobes) == lane.chain_length
    assert lane.trace[bench.cycle]["at_speed"] == 1
    bench.clock_ready = 1
    await bench.run_until_done()
    lane.check_stream((lane.patterns + 1) * lane.chain_length)
    lane.check_captures()
    lane.check_done(DONE_PASS, CAUSE_NONE, lane.result)
    assert lane.captures[0][0] > 60


@cocotb.test()
async def abort_runs(dut):
    """Abort in shift, in verdict wait, while waiting for the clock, and during a capture."""
    bench = Bench(dut)
    await bench.reset()
    bench.clock_ready = 0
    shift = Lane(1, random_seed(), patterns=4, chain_length=6)
    shift.abort_on_strobe = 9
    capture = Lane(2, random_seed(), patterns=4, chain_length=3, ack_delay=(6, 10))
    capture.abort_on_capture = 2
    clock = Lane(4, random_seed(), patterns=3, chain_length=2, at_speed=1)
    verdict = Lane(6, random_seed(), patterns=2, chain_length=2)
    for lane in (shift, capture, clock, verdict):
        bench.start(lane)

    # the verdict lane never gets its pass and is aborted while it waits
    for _ in range(80):
        await bench.step()
        verdict.verdict = None
    clock.abort_cycles.add(bench.cycle + 1)
    verdict.abort_cycles.add(bench.cycle + 3)
    await bench.run_until_done()

    aborted = (DONE_ABORTED, CAUSE_NONE, 0)
    for lane in (shift, capture, clock, verdict):
        lane.check_done(*aborted)
        abort = min(lane.abort_cycles)
        assert all(s[0] <= abort for s in lane.strobes), "strobe after the abort"
        lane.check_captures()
    for lane in (shift, clock, verdict):
        assert lane.done_cycles[0] - min(lane.abort_cycles) <= ABORT_BOUND, "abort took too long"

    # the capture in flight finished its handshake first
    request, ack = capture.captures[1]
    assert ack is not None and ack > min(capture.abort_cycles)
    assert capture.done_cycles[0] == ack + 1
    assert clock.captures == []
    assert len(verdict.strobes) == (verdict.patterns + 1) * verdict.chain_length


@cocotb.test()
async def abort_ignored_when_idle_or_done(dut):
    bench = Bench(dut)
    await bench.reset()
    lane = Lane(8, random_seed(), patterns=1, chain_length=2, ready_chance=0.0)
    lane.abort_cycles.add(1)
    bench.start(lane)
    while not lane.done_cycles:
        await bench.step()
    # abort while the completion waits for ready
    lane.abort_cycles.update(range(bench.cycle + 1, bench.cycle + 4))
    for _ in range(10):
        await bench.step()
    lane.ready_chance = 1.0
    await bench.run_until_done()
    lane.check_stream(2 * lane.chain_length)
    lane.check_done(DONE_PASS, CAUSE_NONE, lane.result)


@cocotb.test()
async def response_fail(dut):
    """A mismatch ends the run at once in shift, and after the handshake during a capture."""
    bench = Bench(dut)
    await bench.reset()
    shift = Lane(10, random_seed(), patterns=5, chain_length=4)
    shift.fail_on_strobe = 10
    capture = Lane(11, random_seed(), patterns=5, chain_length=4, ack_delay=(5, 8))
    capture.fail_on_capture = 3
    both = Lane(12, random_seed(), patterns=5, chain_length=4)
    both.fail_on_strobe = 7
    both.abort_on_strobe = 7
    later = Lane(13, random_seed(), patterns=5, chain_length=2, ack_delay=(6, 8))
    later.fail_on_capture = 2
    later.abort_on_capture = 2
    later.abort_delay = 3
    for lane in (shift, capture, both, later):
        bench.start(lane)
    await bench.run_until_done()

    for lane in (shift, capture, both, later):
        lane.check_done(DONE_FAIL, CAUSE_MISMATCH, lane.result)
        lane.check_captures()
    assert len(shift.strobes) == 10
    assert len(both.strobes) == 7
    request, ack = capture.captures[2]
    assert capture.done_cycles[0] == ack + 1
    assert len(capture.strobes) == 3 * capture.chain_length


@cocotb.test()
async def capture_stuck(dut):
    """A stuck capture channel ends the run as a capture timeout, also after an abort."""
    bench = Bench(dut)
    await bench.reset()
    plain = Lane(13, random_seed(), patterns=3, chain_length=3)
    plain.stuck_capture = 2
    aborted = Lane(14, random_seed(), patterns=3, chain_length=3)
    aborted.stuck_capture = 1
    aborted.abort_on_capture = 1
    for lane in (plain, aborted):
        bench.start(lane)
    await bench.run_until_done()

    for lane in (plain, aborted):
        lane.check_done(DONE_FAIL, CAUSE_CAPTURE_TIMEOUT, 0)
        assert lane.done_cycles[0] == lane.stuck_cycle + 1
        assert lane.captures[-1][1] is None
        assert all(not t["capture_req"] for c, t in lane.trace.items() if c > lane.stuck_cycle)
