import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from env import unit_bench
from env.ports import reader
from model import lbist
from model import records as rec
from model.records import (CAUSE_CAPTURE_TIMEOUT, CAUSE_MISMATCH, CAUSE_NONE, DONE_ABORTED, DONE_FAIL,
                           DONE_PASS)

STROBE_PERIOD = 4
MAX_OVERHEAD = 4
ABORT_BOUND = 3
INPUTS = ("i_start_valid", "i_start", "i_abort", "i_done_ready", "i_resp_fail", "i_resp_pass",
          "i_resp_result", "i_capture_ack", "i_capture_busy", "i_capture_stuck", "i_clock_ready",
          "i_capture_table", "i_seed_write", "i_seed_write_addr", "i_seed_write_data", "i_hold")
OUTPUTS = ("shift", "absorb", "scan_en", "scan_in", "response_end", "channel_stop", "capture_req", "capture_mask",
           "capture_los", "launch_absorb", "at_speed", "done_valid", "done")
SEED_DEPTH = 512
# common descriptor bits below the seed fields
COMMON_LOW_W = 40


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


def lbist_descriptor(fields, seeding=None):
    """An LBIST descriptor with the given fields, the seed fields zero unless given, and random
    bits in the other common fields."""
    word = random.getrandbits(COMMON_LOW_W)
    return rec.KIND_LAYOUTS[rec.KIND_LBIST].pack(word, kind=rec.KIND_LBIST, **fields, **(seeding or {}))


MASK_W = rec.PULSE_MASK_W
# capture channel latency between the sequencer ports and the partition ports: o_cap_req rises
# one cycle after the request, and the acknowledge comes one cycle after done is seen low
CHANNEL_STAGES = 2
# both launch modes with single, double, gapped and full masks
TABLE_MIXED = (rec.CaptureProc(0b0001), rec.CaptureProc(0b0011), rec.CaptureProc(0b0001, True),
               rec.CaptureProc(0b0101, True), rec.CaptureProc(0b1010), rec.CaptureProc(0b1111, True),
               rec.CaptureProc(0b0100), rec.CaptureProc(0b0011, True))


class Lane:
    """One partition: capture channel, response stub and completion port, with an output trace."""

    def __init__(self, partition, seed, patterns, chain_length, at_speed=0, first=0, count=1,
                 ack_delay=(1, 6), ready_chance=0.5, seeding=None):
        self.partition = partition
        self.seed = seed
        self.patterns = patterns
        self.chain_length = chain_length
        self.at_speed = at_speed
        self.first = first
        self.count = count
        self.table = None
        self.seeding = dict(seeding or {})
        self.total = patterns
        self.reloads = {}
        self.desc = None
        self.model = None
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
        # dump hold: a function of the lane and the cycle, and what the bench saw of it
        self.hold_rule = None
        self.holds = {}
        self.held = set()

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

    def prepare(self, table, seed_table):
        """Descriptor and model of the test, with its total pattern count and reloads."""
        self.table = table
        self.desc = lbist_descriptor({
            "seed": self.seed,
            "patterns": self.patterns,
            "chain_length": self.chain_length,
            "interval_log": random.getrandbits(5),
            "sig_base": random.getrandbits(8),
            "at_speed": self.at_speed,
            "capture_first": self.first,
            "capture_count": self.count - 1,
        }, self.seeding)
        self.model = lbist.LbistTest.from_desc(self.desc, capture_table=tuple(table),
                                               seed_table=list(seed_table))
        self.total = self.model.total_patterns
        self.reloads = self.model.reload_shifts()

    @property
    def test(self):
        return self.model

    def procedure(self, pattern):
        return self.test.procedure(pattern)

    def start_word(self):
        return rec.START_LAYOUT.pack(desc=self.desc, entry=random.getrandbits(7),
                                     run=random.getrandbits(1), online=random.getrandbits(1))

    def step(self, cycle, out):
        """Observe this cycle's outputs and return this cycle's inputs."""
        p = self.partition
        shift = (out["shift"] >> p) & 1
        absorb = (out["absorb"] >> p) & 1
        scan_en = (out["scan_en"] >> p) & 1
        capture_req = (out["capture_req"] >> p) & 1
        done_valid = (out["done_valid"] >> p) & 1
        scan_in = field(out["scan_in"], p, rec.NUM_CHAINS)
        self.trace[cycle] = {
            "scan_en": scan_en,
            "scan_in": scan_in,
            "shift": shift,
            "capture_req": capture_req,
            "mask": field(out["capture_mask"], p, MASK_W),
            "los": (out["capture_los"] >> p) & 1,
            "launch_absorb": (out["launch_absorb"] >> p) & 1,
            "at_speed": (out["at_speed"] >> p) & 1,
        }
        inputs = {"abort": 0, "ready": 0, "fail": 0, "pass": 0, "ack": 0, "busy": 0,
                  "stuck": self.stuck, "hold": 0}

        if shift:
            self.strobes.append((cycle, scan_in, absorb))
            if self.abort_on_strobe == len(self.strobes):
                self.abort_cycles.add(cycle)
            if self.fail_on_strobe == len(self.strobes):
                self.verdict = ("fail", cycle)
        # a response ends with a response end, or with the launch of a launch-on-shift pattern
        launch_end = capture_req and self.request_cycle is None and self.trace[cycle]["launch_absorb"]
        if (out["response_end"] >> p) & 1:
            self.response_ends.append(cycle)
        if (out["response_end"] >> p) & 1 or launch_end:
            self.responses += 1
            if self.responses == self.total and self.verdict is None:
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

        if self.hold_rule is not None:
            inputs["hold"] = int(bool(self.hold_rule(self, cycle)))
            self.holds[cycle] = inputs["hold"]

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
        """Strobes grouped by pattern, each group ending at its capture request, then the unload."""
        groups = []
        strobes = self.strobes
        position = 0
        for request, _ in self.captures:
            start = position
            while position < len(strobes) and strobes[position][0] < request:
                position += 1
            groups.append(strobes[start:position])
            while position < len(strobes) and strobes[position][0] == request:
                position += 1
        groups.append(strobes[position:])
        return groups

    def events(self):
        """Strobes, launches and capture requests in order, as (kind, cycle, word, absorb)."""
        events = [("strobe", cycle, word, absorb) for cycle, word, absorb in self.strobes]
        for request, _ in self.captures:
            sample = self.trace[request]
            if sample["los"]:
                events.append(("launch", request, sample["scan_in"], sample["launch_absorb"]))
            events.append(("capture", request, None, None))
        order = {"strobe": 0, "launch": 1, "capture": 2}
        return sorted(events, key=lambda event: (event[1], order[event[0]]))

    def shifts(self):
        return [event for event in self.events() if event[0] != "capture"]

    def check_stream(self, shifts):
        """Strobes, launches and captures against the model's steps, with the scan-in words of its
        PRPG stream, the absorb flags and the response ends."""
        steps = list(lbist.lbist_steps(self.test))
        stream = lbist.scan_in_stream(self.seed, shifts, reloads=self.reloads)
        events = self.events()
        assert len(self.shifts()) == shifts, f"{len(self.shifts())} shifts, expected {shifts}"
        assert [e[0] for e in events] == [s.kind for s in steps[:len(events)]], "order of steps"
        # response of the first shift after each step
        following = [None] * len(steps)
        upcoming = None
        for position in range(len(steps) - 1, -1, -1):
            following[position] = upcoming
            if steps[position].kind != "capture":
                upcoming = (steps[position].response,)
        ends = []
        for position, (event, step) in enumerate(zip(events, steps)):
            kind, cycle, word, absorb = event
            if kind == "capture":
                continue
            assert word == stream[step.index], \
                f"shift {step.index} ({kind}, cycle {cycle}): scan-in {word:#x}, model {stream[step.index]:#x}"
            assert absorb == int(step.response is not None), f"shift {step.index}: absorb {absorb}"
            # the last word of a response taken by a strobe ends that response a cycle later
            last = step.response is not None and (following[position] is None
                                                   or following[position][0] != step.response)
            if last and kind == "strobe":
                ends.append(cycle + 1)
        self.expected_ends = ends

    def check_spacing(self):
        for group in self.passes():
            gaps = {b[0] - a[0] for a, b in zip(group, group[1:])}
            assert gaps <= {STROBE_PERIOD}, f"strobe spacing {sorted(gaps)} inside a pass"

    def check_responses(self):
        """Response ends where the model's steps end a response with a strobe."""
        assert self.response_ends == self.expected_ends, \
            f"response ends at {self.response_ends}, expected {self.expected_ends}"

    def check_captures(self):
        """Request fields, scan enable and launch word around each capture; returns the overheads."""
        overheads = []
        previous = self.start_cycle
        groups = self.passes()
        requests = set()
        for index, (request, ack) in enumerate(self.captures):
            procedure = self.procedure(index)
            los, mask = int(procedure.los), procedure.mask
            end = ack if ack is not None else max(c for c in self.trace if self.trace[c]["capture_req"])
            launch_word = self.trace[request]["scan_in"]
            for cycle in range(request, end + 1):
                requests.add(cycle)
                sample = self.trace[cycle]
                assert sample["capture_req"] == 1
                assert (sample["los"], sample["mask"]) == (los, mask), \
                    f"capture {index} cycle {cycle}: request fields {(sample['los'], sample['mask'])}"
                assert sample["shift"] == 0, f"strobe during capture {index}"
                assert sample["scan_en"] == los, f"scan enable {sample['scan_en']} during capture {index}"
                assert sample["launch_absorb"] == int(los and index > 0), \
                    f"launch absorb {sample['launch_absorb']} during capture {index}"
                if los:
                    assert sample["scan_in"] == launch_word, f"launch word changed in capture {index}"
            if groups[index]:
                assert request > groups[index][-1][0], f"capture {index} requested before the last strobe"
            if ack is not None:
                # the handshake at the partition ports, from o_cap_req rising to done seen low
                handshake = ack - request - CHANNEL_STAGES
                strobes = len(groups[index])
                overheads.append(ack - previous - STROBE_PERIOD * strobes - handshake)
                previous = ack
                if index + 1 < len(groups) and groups[index + 1]:
                    assert groups[index + 1][0][0] > ack + 1, f"strobe of pass {index + 1} too early"

        # fields are 0 outside requests, and scan enable is low only around launch-on-capture ones
        end = self.done_cycles[0] if self.done_cycles else max(self.trace) + 1
        for cycle, sample in self.trace.items():
            if cycle not in requests:
                assert sample["mask"] == 0 and sample["los"] == 0 and sample["launch_absorb"] == 0
        windows = []
        for index, group in enumerate(groups[:self.total]):
            if not self.procedure(index).los and len(group) == self.chain_length:
                following = groups[index + 1] if index + 1 < len(groups) else []
                windows.append((group[-1][0], following[0][0] if following else end))
        inside = set()
        for first, last in windows:
            inside.update(range(first + 1, last + 1))
        for cycle in range(self.start_cycle + 1, end):
            if not self.trace[cycle]["scan_en"]:
                assert cycle in inside, f"scan enable low at cycle {cycle} outside a launch-on-capture capture"
        outside = [c for c in self.trace if c <= self.start_cycle or c >= end]
        assert all(self.trace[c]["scan_en"] == 0 for c in outside), "scan enable high outside the test"
        for cycle in range(self.start_cycle + 1, end):
            assert self.trace[cycle]["at_speed"] == self.at_speed, f"at-speed flag at cycle {cycle}"
        return overheads

    def check_run(self, clock_wait=False):
        """A run that ended with its pass: all checks; returns the per-pattern overheads. The first
        pattern's overhead also holds the wait for the clock switch when there is one."""
        self.check_stream((self.total + 1) * self.chain_length)
        self.check_spacing()
        self.check_responses()
        overheads = self.check_captures()
        assert len(self.captures) == len(overheads) == self.total
        bounded = overheads[1:] if clock_wait else overheads
        assert max(bounded) <= MAX_OVERHEAD, f"per-pattern overhead {overheads}"
        self.check_done(DONE_PASS, CAUSE_NONE, self.result)
        return overheads

    def rises(self):
        """Cycles in which a capture request is first seen, with its launch mode."""
        return [(request, self.trace[request]["los"]) for request, _ in self.captures]

    def check_holds(self):
        """The held cycles against the hold input and the strobes and requests around them.

        A decision made in bench cycle c shows on the outputs in cycle c + 1. A strobe in a pass
        is due three cycles after the previous one is seen, and a launch-on-shift request in the
        cycle its last strobe is seen, so the held cycles between them are exactly those from
        the due cycle to the one before the decision."""
        assert all(self.holds.get(cycle) == 1 for cycle in self.held), "held without the hold"
        for cycle, _, _ in self.strobes:
            assert not self.holds.get(cycle - 1), f"strobe at {cycle} decided under the hold"
        requests = set()
        for request, ack in self.captures:
            end = ack if ack is not None else max(self.trace)
            requests.update(range(request, end + 1))
        for request, los in self.rises():
            if los:
                assert not self.holds.get(request - 1), f"launch-on-shift request at {request} held"
            else:
                assert request - 1 not in self.held, f"launch-on-capture request at {request} held"
        assert not (self.held & requests), "held while a request was up"

        for index, group in enumerate(self.passes()):
            for (first, _, _), (second, _, _) in zip(group, group[1:]):
                window = {c for c in self.held if first <= c < second}
                assert window == set(range(first + 3, second - 1)), \
                    f"held cycles {sorted(window)} between strobes at {first} and {second}"
            if group and index < len(self.captures) and self.procedure(index).los:
                last, request = group[-1][0], self.captures[index][0]
                window = {c for c in self.held if last <= c < request}
                assert window == set(range(last, request - 1)), \
                    f"held cycles {sorted(window)} before the launch-on-shift request at {request}"

        # every run of held cycles ends in a strobe, a request or the end of the run
        strobes = {cycle for cycle, _, _ in self.strobes}
        rises = {request for request, _ in self.rises()}
        for cycle in sorted(self.held):
            if cycle + 1 in self.held:
                continue
            assert (cycle + 2 in strobes | rises and not self.holds.get(cycle + 1)) or \
                cycle + 2 in self.stops, f"held run ending at {cycle} not followed by a strobe, request or stop"
        end = self.done_cycles[0] if self.done_cycles else max(self.trace) + 1
        assert all(self.start_cycle < cycle < end for cycle in self.held), "held outside the run"

    def due_held(self):
        """Held cycles of a run that ends with its pass: for every strobe and launch-on-shift
        request, the cycles from the one in which it fell due to the one before its decision.
        A pass begins in the cycle after the start or after the acknowledge, and a strobe falls
        due three cycles after the previous one is seen."""
        held = set()
        groups = self.passes()
        for index, group in enumerate(groups):
            begin = self.start_cycle + 1 if index == 0 else self.captures[index - 1][1] + 1
            due = begin
            for cycle, _, _ in group:
                held.update(range(due, cycle - 1))
                due = cycle + 3
            if index < len(self.captures) and self.procedure(index).los:
                due = group[-1][0] if group else begin
                held.update(range(due, self.captures[index][0] - 1))
        return held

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
        self.table = rec.CAPTURE_TABLE_RESET
        self.seed_table = [random_seed() for _ in range(SEED_DEPTH)]
        # cycles in which a boot write rewrites a seed and so holds the seed port
        self.seed_hold = set()
        # called with the cycle number after every step
        self.watchers = []
        # o_held depends on i_hold in the same cycle, so it is read once the inputs have settled
        self.sample_held = False
        self.outputs = {name: reader(getattr(dut, f"o_{name}")) for name in OUTPUTS}
        self.written = {}

    async def reset(self):
        self.written = {}
        await unit_bench.reset(self.dut, INPUTS)

    def drive(self, name, word):
        """Write an input whose value changed since the last step."""
        if self.written.get(name) != word:
            self.written[name] = word
            getattr(self.dut, name).value = word

    async def load_seeds(self):
        """Boot writes of the whole seed table, one a cycle."""
        dut = self.dut
        for address, seed in enumerate(self.seed_table):
            dut.i_seed_write.value = 1
            dut.i_seed_write_addr.value = address
            dut.i_seed_write_data.value = seed
            await FallingEdge(dut.i_clk)
        dut.i_seed_write.value = 0

    def start(self, lane):
        lane.prepare(self.table, self.seed_table)
        self.lanes.append(lane)
        self.pending_starts.append(lane)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        out = {name: read() for name, read in self.outputs.items()}
        names = ("abort", "ready", "fail", "pass", "ack", "busy", "stuck", "hold")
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
        self.drive("i_start_valid", start_valid)
        self.drive("i_abort", vectors["abort"])
        self.drive("i_done_ready", vectors["ready"])
        self.drive("i_resp_fail", vectors["fail"])
        self.drive("i_resp_pass", vectors["pass"])
        self.drive("i_resp_result", result)
        self.drive("i_capture_ack", vectors["ack"])
        self.drive("i_capture_busy", vectors["busy"])
        self.drive("i_capture_stuck", vectors["stuck"])
        self.drive("i_hold", vectors["hold"])
        self.drive("i_clock_ready", self.clock_ready)
        if self.written.get("table") != self.table:
            self.written["table"] = self.table
            self.drive("i_capture_table", rec.capture_table_port(self.table))
        hold = self.cycle in self.seed_hold
        address = random.randrange(SEED_DEPTH)
        dut.i_seed_write.value = int(hold)
        dut.i_seed_write_addr.value = address
        dut.i_seed_write_data.value = self.seed_table[address]
        for watcher in self.watchers:
            watcher(self.cycle)
        if self.sample_held:
            await ReadOnly()
            held = int(dut.o_held.value)
            for lane in self.lanes:
                if (held >> lane.partition) & 1:
                    lane.held.add(self.cycle)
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



def loc_lane(partition, patterns, chain_length, **options):
    return Lane(partition, random_seed(), patterns, chain_length, **options)


def at_speed_lane(partition, patterns, chain_length, first, count, **options):
    return Lane(partition, random_seed(), patterns, chain_length, at_speed=1, first=first,
                count=count, **options)


async def run_lanes(dut, lanes):
    """Runs lanes together on the mixed capture table and checks each; returns their overheads."""
    bench = Bench(dut)
    await bench.reset()
    bench.table = TABLE_MIXED
    for lane in lanes:
        bench.start(lane)
    await bench.run_until_done()
    return [lane.check_run() for lane in lanes]


@cocotb.test()
async def short_lbist(dut):
    """Chain length 5, 3 patterns of the reset table: scan-in stream strobe by strobe, spacing and
    overhead."""
    bench = Bench(dut)
    await bench.reset()
    lane = loc_lane(3, patterns=3, chain_length=5)
    bench.start(lane)
    await bench.run_until_done()
    overheads = lane.check_run()
    dut._log.info("per-pattern overhead beyond %d-cycle strobes and the capture handshake: %s",
                  STROBE_PERIOD, overheads)


@cocotb.test()
async def launch_on_shift(dut):
    """Launch-on-shift patterns only, from one pulse to four, down to a chain of one flop."""
    await run_lanes(dut, [
        at_speed_lane(0, 6, 1, first=2, count=1),
        at_speed_lane(4, 5, 2, first=3, count=1, ack_delay=(1, 1)),
        at_speed_lane(8, 4, 6, first=5, count=1),
        at_speed_lane(12, 5, 3, first=7, count=1, ack_delay=(1, 2)),
    ])


@cocotb.test()
async def mixed_procedures(dut):
    """Tests that step through two to four table entries of both launch modes, with gapped masks."""
    await run_lanes(dut, [
        at_speed_lane(1, 9, 1, first=0, count=4),
        at_speed_lane(3, 7, 2, first=2, count=4, ack_delay=(1, 1)),
        at_speed_lane(5, 6, 5, first=4, count=4),
        at_speed_lane(7, 5, 3, first=6, count=2),
        at_speed_lane(9, 4, 4, first=1, count=3, ack_delay=(1, 3)),
        loc_lane(11, 4, 2, first=0, count=2),
        loc_lane(13, 3, 1, first=4, count=1),
    ])


@cocotb.test()
async def overhead_by_procedure(dut):
    """Per-pattern overhead of launch-on-capture, launch-on-shift and mixed tests at L = 1, 2, 16."""
    kinds = {"LOC": (0, 1), "LOS": (2, 1), "mixed": (0, 4)}
    lanes = {}
    partition = 0
    for length in (1, 2, 16):
        for name, (first, count) in kinds.items():
            lanes[(name, length)] = at_speed_lane(partition, 8 if length < 16 else 4, length, first, count)
            partition += 1
    overheads = await run_lanes(dut, list(lanes.values()))
    for (name, length), lane_overheads in zip(lanes, overheads):
        dut._log.info("overhead %-5s L=%-2d %s", name, length, lane_overheads)


@cocotb.test()
async def concurrent_partitions(dut):
    """Several partitions at once, fastest capture handshakes, at speed with both launch modes."""
    await run_lanes(dut, [
        loc_lane(0, 6, 1, ack_delay=(1, 1)),
        at_speed_lane(5, 4, 3, first=1, count=2),
        loc_lane(9, 2, 8, ack_delay=(1, 2), first=4, count=1),
        at_speed_lane(15, 1, 4, first=5, count=1),
        at_speed_lane(2, 1, 1, first=2, count=1, ack_delay=(1, 1)),
    ])


@cocotb.test()
async def at_speed_waits_for_clock(dut):
    """An at-speed capture of either mode is requested, and a launch word placed, only once the
    clock is ready."""
    bench = Bench(dut)
    await bench.reset()
    bench.table = TABLE_MIXED
    bench.clock_ready = 0
    loc = Lane(7, random_seed(), patterns=2, chain_length=2, at_speed=1)
    los = at_speed_lane(10, 2, 2, first=3, count=1)
    for lane in (loc, los):
        bench.start(lane)
    for _ in range(60):
        await bench.step()
    for lane in (loc, los):
        assert lane.captures == [], "capture requested before the clock was ready"
        assert lane.trace[bench.cycle]["at_speed"] == 1
    assert len(loc.strobes) == 2 and len(los.strobes) == 1
    assert los.trace[bench.cycle]["scan_in"] == los.strobes[-1][1], "launch word placed before the request"
    bench.clock_ready = 1
    await bench.run_until_done()
    for lane in (loc, los):
        lane.check_run(clock_wait=True)
        assert lane.captures[0][0] > 60


@cocotb.test()
async def abort_runs(dut):
    """Abort in shift, in verdict wait, while waiting for the clock, and during a capture."""
    bench = Bench(dut)
    await bench.reset()
    bench.clock_ready = 0
    shift = loc_lane(1, 4, 6)
    shift.abort_on_strobe = 9
    capture = loc_lane(2, 4, 3, ack_delay=(6, 10))
    capture.abort_on_capture = 2
    clock = Lane(4, random_seed(), patterns=3, chain_length=2, at_speed=1)
    verdict = loc_lane(6, 2, 2)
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
async def abort_during_launch(dut):
    """An abort during a launch-on-shift capture, the first one of a one-flop chain included,
    completes the handshake with the launch word and scan enable held."""
    bench = Bench(dut)
    await bench.reset()
    bench.table = TABLE_MIXED
    later = at_speed_lane(3, 4, 2, first=2, count=2, ack_delay=(6, 10))
    later.abort_on_capture = 2
    first = at_speed_lane(5, 4, 1, first=5, count=1, ack_delay=(6, 10))
    first.abort_on_capture = 1
    first.abort_delay = 4
    for lane in (later, first):
        bench.start(lane)
    await bench.run_until_done()
    for lane in (later, first):
        lane.check_done(DONE_ABORTED, CAUSE_NONE, 0)
        lane.check_captures()
        request, ack = lane.captures[-1]
        assert ack is not None and ack > min(lane.abort_cycles)
        assert lane.done_cycles[0] == ack + 1
    assert len(later.captures) == 2 and len(first.captures) == 1
    assert first.strobes == [] and len(first.shifts()) == 1


@cocotb.test()
async def abort_ignored_when_idle_or_done(dut):
    bench = Bench(dut)
    await bench.reset()
    lane = loc_lane(8, 1, 2, ready_chance=0.0)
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
    bench.table = TABLE_MIXED
    shift = loc_lane(10, 5, 4)
    shift.fail_on_strobe = 10
    capture = at_speed_lane(11, 5, 4, first=2, count=2, ack_delay=(5, 8))
    capture.fail_on_capture = 3
    both = loc_lane(12, 5, 4)
    both.fail_on_strobe = 7
    both.abort_on_strobe = 7
    later = at_speed_lane(13, 5, 2, first=3, count=1, ack_delay=(6, 8))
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
    # entries 2 and 3 are both launch-on-shift, so each pattern has one strobe less
    assert len(capture.strobes) == 3 * (capture.chain_length - 1)


@cocotb.test()
async def capture_stuck(dut):
    """A stuck capture channel ends the run as a capture timeout, also after an abort and in a
    launch-on-shift capture."""
    bench = Bench(dut)
    await bench.reset()
    bench.table = TABLE_MIXED
    plain = loc_lane(13, 3, 3)
    plain.stuck_capture = 2
    aborted = loc_lane(14, 3, 3)
    aborted.stuck_capture = 1
    aborted.abort_on_capture = 1
    launch = at_speed_lane(15, 3, 1, first=5, count=1)
    launch.stuck_capture = 2
    for lane in (plain, aborted, launch):
        bench.start(lane)
    await bench.run_until_done()

    for lane in (plain, aborted, launch):
        lane.check_done(DONE_FAIL, CAUSE_CAPTURE_TIMEOUT, 0)
        lane.check_captures()
        assert lane.done_cycles[0] == lane.stuck_cycle + 1
        assert lane.captures[-1][1] is None
        assert all(not t["capture_req"] for c, t in lane.trace.items() if c > lane.stuck_cycle)


def seeded_lane(partition, patterns, chain_length, base, seeds, period_log, at_speed=1, first=0, count=1,
                **options):
    return Lane(partition, random_seed(), patterns, chain_length, at_speed=at_speed, first=first,
                count=count, seeding={"seed_base": base, "seed_count": seeds, "seed_period_log": period_log},
                **options)


class SeedProbe:
    """Per-cycle record of each lane's channel: stall cycles, legal flag and buffered seeds."""

    def __init__(self, dut, lanes):
        self.channels = {}
        for lane in lanes:
            channel = dut.g_channel[lane.partition].u_channel
            self.channels[lane.partition] = tuple(reader(signal) for signal in (
                channel.seed_wait_r, channel.seed_active_r, channel.legal_r, channel.seed_count_r))
        self.stalls = dict.fromkeys(self.channels, 0)
        self.legal = {p: set() for p in self.channels}
        self.most_buffered = dict.fromkeys(self.channels, 0)

    def __call__(self, cycle):
        for p, (wait, active, legal, count) in self.channels.items():
            self.stalls[p] += wait()
            if active():
                self.legal[p].add(legal())
            self.most_buffered[p] = max(self.most_buffered[p], count())


def check_reload_cost(lane, overheads):
    """A reloaded pattern has no more overhead than the other patterns of its procedure."""
    period = 1 << lane.seeding["seed_period_log"]
    reloaded = {lane.patterns + i * period for i in range(lane.seeding["seed_count"])}
    plain = {}
    for pattern in range(1, lane.total):
        if pattern not in reloaded:
            procedure = lane.procedure(pattern)
            plain[procedure] = max(plain.get(procedure, overheads[pattern]), overheads[pattern])
    for pattern in sorted(reloaded):
        worst = plain.get(lane.procedure(pattern))
        if worst is not None:
            assert overheads[pattern] <= worst, \
                f"partition {lane.partition}: reload of pattern {pattern} costs {overheads[pattern]} cycles"


async def seeded_bench(dut, table=TABLE_MIXED):
    bench = Bench(dut)
    await bench.reset()
    bench.table = table
    await bench.load_seeds()
    return bench


def check_reloads_matter(lane):
    """The expected stream with the reloads differs from the plain PRPG stream."""
    shifts = (lane.total + 1) * lane.chain_length
    assert lane.reloads and min(lane.reloads) == lane.patterns * lane.chain_length
    assert lbist.scan_in_stream(lane.seed, shifts, reloads=lane.reloads) != lbist.scan_in_stream(lane.seed, shifts)


async def run_seeded(dut, lanes, limit=20000, clock_wait=False):
    """Runs seeded lanes together, checks each run and that no legal one stalled."""
    bench = await seeded_bench(dut)
    probe = SeedProbe(dut, lanes)
    bench.watchers.append(probe)
    for lane in lanes:
        bench.start(lane)
        check_reloads_matter(lane)
    await bench.run_until_done(limit)
    overheads = [lane.check_run(clock_wait) for lane in lanes]
    for lane, lane_overheads in zip(lanes, overheads):
        check_reload_cost(lane, lane_overheads)
    for lane in lanes:
        assert probe.legal[lane.partition] == {1}, f"partition {lane.partition}: run not marked legal"
        assert probe.stalls[lane.partition] == 0, f"partition {lane.partition}: stalled for a seed"
    return overheads, probe


@cocotb.test()
async def reseed_one_seed(dut):
    """One seed after N patterns, launch-on-capture off speed and mixed procedures at L = 1."""
    await run_seeded(dut, [
        seeded_lane(2, 3, 5, base=17, seeds=1, period_log=1, at_speed=0),
        seeded_lane(6, 8, 1, base=300, seeds=1, period_log=3, first=0, count=4),
    ])


@cocotb.test()
async def reseed_several_seeds(dut):
    """Several seeds with the capture procedures changing across the reloads, a reload on the
    launch shift of one-flop chains, and one seed per pattern."""
    overheads, probe = await run_seeded(dut, [
        seeded_lane(0, 4, 3, base=0, seeds=5, period_log=2, first=0, count=4),
        seeded_lane(3, 8, 1, base=100, seeds=6, period_log=3, first=2, count=1),
        seeded_lane(5, 2, 6, base=200, seeds=3, period_log=1, first=3, count=3),
        seeded_lane(9, 9, 1, base=250, seeds=4, period_log=4, first=0, count=3),
        seeded_lane(12, 1, 8, base=504, seeds=7, period_log=0, at_speed=0),
        seeded_lane(14, 3, 4, base=102, seeds=4, period_log=1, first=5, count=3),
    ])
    assert any(count == 2 for count in probe.most_buffered.values()), "never two seeds buffered"
    dut._log.info("largest per-pattern overhead of the reseeded runs: %d", max(max(o) for o in overheads))


@cocotb.test()
async def reseed_field_limits(dut):
    """P = 256 at L = 1, all 512 seeds at P = 1 and N * L = 8, and the top seed address alone."""
    await run_seeded(dut, [
        seeded_lane(1, 8, 1, base=510, seeds=2, period_log=8, first=0, count=2),
        seeded_lane(4, 1, 8, base=0, seeds=512, period_log=0, at_speed=0, ack_delay=(1, 2)),
        seeded_lane(7, 4, 2, base=511, seeds=1, period_log=2, first=2, count=2),
    ], limit=40000)


@cocotb.test()
async def sixteen_reseeded_partitions(dut):
    """All 16 partitions at N * L = 8, L = 1 and P * L = 8, released together by the clock, with
    the fastest capture handshakes: no stall and at most four cycles of overhead a pattern."""
    bench = await seeded_bench(dut)
    bench.clock_ready = 0
    lanes = []
    for p in range(rec.NUM_PARTITIONS):
        first, count = random.choice([(0, 1), (2, 1), (0, 4), (1, 3), (4, 4)])
        lanes.append(seeded_lane(p, 8, 1, base=random.randrange(SEED_DEPTH - 8), seeds=random.randint(4, 8),
                                 period_log=3, first=first, count=count, ack_delay=(1, 1)))
    probe = SeedProbe(dut, lanes)
    bench.watchers.append(probe)
    for lane in lanes:
        bench.start(lane)
    while bench.pending_starts or bench.cycle < lanes[-1].start_cycle + 4:
        await bench.step()
    bench.clock_ready = 1
    await bench.run_until_done()

    overheads = [lane.check_run(clock_wait=True) for lane in lanes]
    for lane, lane_overheads in zip(lanes, overheads):
        check_reload_cost(lane, lane_overheads)
    for lane in lanes:
        assert probe.legal[lane.partition] == {1}, f"partition {lane.partition}: run not marked legal"
        assert probe.stalls[lane.partition] == 0, f"partition {lane.partition}: stalled for a seed"
    worst = max(max(o[1:]) for o in overheads)
    dut._log.info("16 reseeded partitions: worst per-pattern overhead %d cycles", worst)
    assert worst <= MAX_OVERHEAD


@cocotb.test()
async def reseed_retry(dut):
    """A seeded run that fails after its first reload, and runs aborted while their first seed
    reads are in flight and restarted at once, start again from the record seed and seed base."""
    bench = await seeded_bench(dut)

    # failure after the first reload, then the retry
    failing = seeded_lane(10, 4, 2, base=40, seeds=3, period_log=2, first=0, count=4)
    failing.fail_on_strobe = 4 * 2 + 3
    failing.ready_chance = 1.0
    bench.start(failing)
    await bench.run_until_done()
    failing.check_done(DONE_FAIL, CAUSE_MISMATCH, failing.result)

    # early aborts at several offsets, each followed at once by its retry
    for offset in (1, 2, 3, 4):
        aborted = Lane(10, failing.seed, 4, 2, at_speed=1, first=0, count=4, ready_chance=1.0,
                       seeding=failing.seeding)
        bench.lanes = []
        bench.start(aborted)
        while aborted.start_cycle is None:
            await bench.step()
        aborted.abort_cycles.add(aborted.start_cycle + offset)
        while aborted.done is None:
            await bench.step()
        aborted.check_done(DONE_ABORTED, CAUSE_NONE, 0)

    retry = Lane(10, failing.seed, 4, 2, at_speed=1, first=0, count=4, seeding=failing.seeding)
    bench.lanes = []
    bench.start(retry)
    await bench.run_until_done()
    retry.check_run()


@cocotb.test()
async def reseed_abort(dut):
    """Aborts in the shift and in a capture of seeded patterns stop cleanly, and the next seeded
    run of each partition starts with an empty buffer."""
    bench = await seeded_bench(dut)
    shift = seeded_lane(8, 2, 4, base=60, seeds=4, period_log=1, first=0, count=2)
    shift.abort_on_strobe = 2 * 4 + 2 * 4 + 3
    capture = seeded_lane(11, 8, 1, base=70, seeds=3, period_log=3, first=0, count=2, ack_delay=(6, 10))
    capture.abort_on_capture = 8 + 8 + 2
    for lane in (shift, capture):
        lane.ready_chance = 1.0
        bench.start(lane)
    await bench.run_until_done()
    for lane in (shift, capture):
        lane.check_done(DONE_ABORTED, CAUSE_NONE, 0)
        lane.check_captures()
        assert all(s[0] <= min(lane.abort_cycles) for s in lane.strobes), "strobe after the abort"
    assert shift.done_cycles[0] - min(shift.abort_cycles) <= ABORT_BOUND, "abort took too long"
    request, ack = capture.captures[-1]
    assert ack is not None and capture.done_cycles[0] == ack + 1

    # the shifts before the abort followed the reloads
    for lane in (shift, capture):
        shifts = len(lane.shifts())
        assert shifts > min(lane.reloads)
        lane.check_stream(shifts)

    bench.lanes = []
    following = [seeded_lane(8, 3, 4, base=80, seeds=2, period_log=1),
                 seeded_lane(11, 8, 1, base=90, seeds=2, period_log=3, first=2, count=1)]
    for lane in following:
        bench.start(lane)
    await bench.run_until_done()
    for lane in following:
        lane.check_run()


@cocotb.test()
async def late_seed_stalls(dut):
    """A seed held back by boot writes on the port stalls the first shift of its pattern, and the
    run then goes on with the right words."""
    bench = await seeded_bench(dut)
    lane = seeded_lane(13, 2, 4, base=5, seeds=2, period_log=1, at_speed=0)
    probe = SeedProbe(dut, [lane])
    bench.watchers.append(probe)
    bench.start(lane)
    while lane.start_cycle is None:
        await bench.step()
    bench.seed_hold = set(range(lane.start_cycle, lane.start_cycle + 120))
    await bench.run_until_done()

    assert probe.stalls[13] > 20, f"stalled {probe.stalls[13]} cycles"
    assert 0 in probe.legal[13], "a run with the port held still counted as legal"
    lane.check_stream((lane.total + 1) * lane.chain_length)
    lane.check_spacing()
    lane.check_responses()
    lane.check_captures()
    lane.check_done(DONE_PASS, CAUSE_NONE, lane.result)
    reload_strobe = [cycle for cycle, _, _ in lane.strobes][lane.patterns * lane.chain_length]
    assert reload_strobe > lane.start_cycle + 120, "the reloaded pattern shifted before its seed"


def burst_hold(on_chance=0.2, off_chance=0.12):
    """A hold rule of random bursts, as the dump unit gives them while its FIFO fills."""
    state = {"on": False}

    def rule(lane, cycle):
        if random.random() < (off_chance if state["on"] else on_chance):
            state["on"] = not state["on"]
        return state["on"] and random.random() < 0.9

    return rule


@cocotb.test()
async def held_strobes_and_requests(dut):
    """Random hold bursts on runs of both launch modes: the scan-in words and responses of the
    model, no strobe or launch-on-shift request under the hold, and held cycles exactly where one
    was due."""
    bench = Bench(dut)
    await bench.reset()
    bench.table = TABLE_MIXED
    bench.sample_held = True
    lanes = [
        loc_lane(0, 5, 6),
        at_speed_lane(2, 6, 4, first=2, count=1),
        at_speed_lane(5, 8, 3, first=0, count=4, ack_delay=(1, 2)),
        at_speed_lane(9, 6, 1, first=3, count=1),
        at_speed_lane(14, 7, 5, first=4, count=4),
    ]
    for lane in lanes:
        lane.hold_rule = burst_hold()
        bench.start(lane)
    await bench.run_until_done(40000)

    los_held = loc_rose_under_hold = 0
    for lane in lanes:
        lane.check_stream((lane.total + 1) * lane.chain_length)
        lane.check_responses()
        lane.check_captures()
        lane.check_done(DONE_PASS, CAUSE_NONE, lane.result)
        lane.check_holds()
        assert lane.held, f"partition {lane.partition}: never held"
        expected = lane.due_held()
        assert lane.held == expected, \
            f"partition {lane.partition}: held {sorted(lane.held ^ expected)} differ from the due cycles"
        for index, (request, los) in enumerate(lane.rises()):
            if los and request - 2 in lane.held:
                los_held += 1
            if not los and lane.holds.get(request - 1):
                loc_rose_under_hold += 1
        dut._log.info("partition %d: %d held cycles", lane.partition, len(lane.held))
    assert los_held > 0, "no launch-on-shift request was held"
    assert loc_rose_under_hold > 0, "no launch-on-capture request rose under the hold"


@cocotb.test()
async def held_sequencer_takes_abort_and_fail(dut):
    """A sequencer held for good, in shift or before a launch-on-shift request, still ends on an
    abort or a failing verdict within the usual bound."""
    bench = Bench(dut)
    await bench.reset()
    bench.table = TABLE_MIXED
    bench.sample_held = True
    shift_abort = loc_lane(1, 3, 6)
    shift_fail = loc_lane(3, 3, 6)
    launch_abort = at_speed_lane(6, 4, 4, first=2, count=1)
    launch_fail = at_speed_lane(8, 4, 4, first=2, count=1)
    lanes = (shift_abort, shift_fail, launch_abort, launch_fail)
    for lane in lanes:
        lane.hold_rule = lambda lane, cycle: len(lane.strobes) >= 3
        bench.start(lane)

    ended = {}

    def end_when_held(cycle):
        for lane in lanes:
            if len(lane.held) == 10 and lane.partition not in ended:
                ended[lane.partition] = cycle + 1
                if lane in (shift_abort, launch_abort):
                    lane.abort_cycles.add(cycle + 1)
                else:
                    lane.verdict = ("fail", cycle + 1)

    bench.watchers.append(end_when_held)
    await bench.run_until_done()

    for lane in lanes:
        assert len(lane.strobes) == 3, f"partition {lane.partition}: strobe under the hold"
        assert lane.captures == [], f"partition {lane.partition}: request under the hold"
        assert lane.done_cycles[0] - ended[lane.partition] <= ABORT_BOUND, "end took too long"
        lane.check_holds()
    for lane in (shift_abort, launch_abort):
        lane.check_done(DONE_ABORTED, CAUSE_NONE, 0)
    for lane in (shift_fail, launch_fail):
        lane.check_done(DONE_FAIL, CAUSE_MISMATCH, lane.result)
