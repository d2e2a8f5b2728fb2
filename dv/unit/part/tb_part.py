import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_steps, get_sim_time

from env.unit_bench import bit_edges, edges, lowest, word_changes
from model import records as rec
from model.records import (FAULT_QUIESCE_LOSS, FAULT_QUIESCE_TIMEOUT, GLOBAL_RESET_CYCLES, NUM_PARTITIONS,
                           POLICY_ALWAYS, POLICY_NONE, POLICY_ON_FAIL)

TIMEOUT_UNIT = 1024
CLOCK_PS = 2500
SYNC_STAGES = 2
ALL = (1 << NUM_PARTITIONS) - 1

PART_SIGNALS = ["part_rst_req", "clamp", "quiesce_req", "window_open", "quiesce_lost",
                "quiesce_timeout"]
GLOBAL_SIGNALS = ["global_rst_req", "release_done"]
OUTPUTS = PART_SIGNALS + GLOBAL_SIGNALS + ["fault_events"]
INPUT_PORTS = {
    "rst_n": "i_rst_n",
    "session_online": "i_session_online",
    "window_request": "i_window_request",
    "busy": "i_partition_busy",
    "stuck": "i_capture_stuck",
    "session_end": "i_session_end",
    "failed": "i_partition_failed",
    "tested": "i_partition_tested",
    "quiesce_ack": "i_quiesce_ack",
}


def clamp_cycle(ack_rise, debounce):
    """Cycle in which the clamps rise for an acknowledge written in cycle ack_rise and held high.
    The write lands half a cycle before a rising edge, so the synchronizer shows it SYNC_STAGES
    cycles later, and a count of 0 needs one high cycle like a count of 1."""
    return ack_rise + SYNC_STAGES + max(debounce, 1)


def pack_config(**values):
    """Pack config_t, unused fields random so that the unit must ignore them."""
    return rec.pack_config(random, **values)


def policies(**by_partition):
    word = 0
    for key, policy in by_partition.items():
        word |= policy << (2 * int(key[1:]))
    return word


class PartitionModel:
    """One partition: held in reset until the off-line session ends, windows, quiesce."""

    RESET = {"held", "off_clamp", "off_close", "on_reset", "on_unclamp", "dead"}
    CLAMP = {"off_clamp", "off_release", "off_open", "off_wait", "off_close", "on_clamp", "on_open",
             "on_wait", "on_reset", "dead"}
    QUIESCE = {"on_quiesce", "on_clamp", "on_open", "on_wait", "on_reset", "on_unclamp",
               "on_release"}
    OPEN = {"off_open", "on_open"}
    CLOSED = {"held", "functional", "spent", "dead"}

    def __init__(self, online_en, debounce, timeout):
        self.online_en = online_en
        self.debounce = max(debounce, 1)
        self.timeout = timeout * TIMEOUT_UNIT
        self.state = "held"
        self.dead_quiesced = False
        self.dead_reported = False
        self.count = 0
        self.elapsed = 0
        self.lost = 0
        self.timed_out = 0

    def closed(self):
        return self.state in self.CLOSED

    def step(self, request, online, busy, stuck, ack, closing, releasing):
        self.lost = 0
        self.timed_out = 0
        state = self.state
        online_request = self.online_en and request and online and not closing

        if state == "held":
            if releasing:
                state = "functional"
            elif request and not online and not closing:
                state = "off_clamp"
        elif state == "off_clamp":
            state = "off_release"
        elif state == "off_release":
            state = "off_open"
        elif state == "off_open":
            if closing:
                state = "off_wait"
        elif state in ("off_wait", "on_wait"):
            if not busy:
                if stuck:
                    self.dead_quiesced = state == "on_wait"
                    state = "dead"
                else:
                    state = "off_close" if state == "off_wait" else "on_reset"
        elif state == "off_close":
            state = "held"
        elif state == "functional":
            if online_request:
                state = "on_quiesce"
                self.count = 0
                self.elapsed = 0
        elif state == "on_quiesce":
            if closing:
                state = "functional"
            else:
                self.count = self.count + 1 if ack else 0
                self.elapsed += 1
                if self.count >= self.debounce:
                    state = "on_clamp"
                elif self.elapsed > self.timeout:
                    self.timed_out = 1
                    state = "spent"
        elif state in ("on_clamp", "on_open"):
            if not ack:
                self.lost = 1
                state = "on_wait"
            elif closing:
                state = "on_wait"
            elif state == "on_clamp":
                state = "on_open"
        elif state == "on_reset":
            state = "on_unclamp"
        elif state == "on_unclamp":
            state = "on_release"
        elif state == "on_release":
            state = "spent"
        elif state == "spent":
            if closing:
                state = "functional"
        elif state == "dead":
            # a dead partition answers an on-line request as a quiesce timeout
            if closing:
                self.dead_reported = False
            elif online_request and not self.dead_reported:
                self.dead_reported = True
                self.timed_out = 1
        self.state = state

    def outputs(self):
        return {
            "part_rst_req": int(self.state in self.RESET),
            "clamp": int(self.state in self.CLAMP),
            "quiesce_req": int(self.state in self.QUIESCE or (self.state == "dead" and self.dead_quiesced)),
            "window_open": int(self.state in self.OPEN),
            "quiesce_lost": self.lost,
            "quiesce_timeout": self.timed_out,
        }

    def key(self):
        return self.state, self.dead_quiesced and self.state == "dead", self.lost, self.timed_out


class PartModel:
    """Session end hand-off: close every window, release, global reset, release done."""

    def __init__(self, online_en, debounce, timeout, policy):
        self.online_en = online_en
        self.debounce = debounce
        self.timeout = timeout
        self.policy = policy
        self.reset()

    def reset(self):
        self._last_key = None
        self._last_outputs = None
        self.phase = "run"
        self.online_end = False
        self.count = 0
        self.pipe = deque([0] * SYNC_STAGES)
        self.parts = [PartitionModel(self.online_en, self.debounce, self.timeout)
                      for _ in range(NUM_PARTITIONS)]

    def global_needed(self, tested, failed):
        for p in range(NUM_PARTITIONS):
            policy = (self.policy >> (2 * p)) & 3
            if (tested >> p) & 1 and (policy == POLICY_ALWAYS or (policy == POLICY_ON_FAIL and (failed >> p) & 1)):
                return True
        return False

    def step(self, inputs):
        if not inputs["rst_n"]:
            self.reset()
            return
        ack = self.pipe.popleft() if self.online_en else 0
        self.pipe.append(inputs["quiesce_ack"])
        online = bool(inputs["session_online"]) and self.online_en
        closing = self.phase == "close"
        releasing = self.phase == "release"
        all_closed = all(part.closed() for part in self.parts)
        for p, part in enumerate(self.parts):
            part.step((inputs["window_request"] >> p) & 1, online, (inputs["busy"] >> p) & 1,
                      (inputs["stuck"] >> p) & 1, (ack >> p) & 1, closing, releasing)

        if self.phase == "run":
            if inputs["session_end"]:
                self.phase = "close"
                self.online_end = online
        elif self.phase == "close":
            if all_closed:
                self.phase = "done" if self.online_end else "release"
        elif self.phase == "release":
            if self.global_needed(inputs["tested"], inputs["failed"]):
                self.phase = "global"
                self.count = GLOBAL_RESET_CYCLES
            else:
                self.phase = "done"
        elif self.phase == "global":
            self.count -= 1
            if self.count == 0:
                self.phase = "done"
        elif self.phase == "done":
            self.phase = "run"

    def outputs(self):
        # most cycles repeat the outputs of the cycle before, so they are packed once per state
        key = (self.phase, tuple(part.key() for part in self.parts))
        if key == self._last_key:
            return self._last_outputs
        parts = [part.outputs() for part in self.parts]
        out = {name: sum(values[name] << p for p, values in enumerate(parts)) for name in PART_SIGNALS}
        out["global_rst_req"] = int(self.phase == "global")
        out["release_done"] = int(self.phase == "done")
        out["fault_events"] = (int(out["quiesce_timeout"] != 0) << FAULT_QUIESCE_TIMEOUT) | (
            int(out["quiesce_lost"] != 0) << FAULT_QUIESCE_LOSS)
        self._last_key = key
        self._last_outputs = out
        return out


def compare_edges(label, expected, observed):
    assert len(expected) == len(observed), (
        f"{label}: model has {len(expected)} edges, RTL {len(observed)}\n"
        f"  model {expected[:12]}\n  rtl   {observed[:12]}")
    for (model_cycle, model_value), (rtl_cycle, rtl_value) in zip(expected, observed):
        assert model_value == rtl_value and rtl_cycle == model_cycle, (
            f"{label}: model edge {model_value} at {model_cycle}, RTL {rtl_value} at {rtl_cycle}")


class Bench:
    """Drives the unit once per cycle from agents and keeps the input and output traces."""

    def __init__(self, dut, debounce=16, timeout=2, policy=0):
        self.dut = dut
        self.online_en = int(dut.ONLINE_EN.value)
        self.debounce = debounce
        self.timeout = timeout
        self.policy = policy
        self.inputs = {"rst_n": 0, "session_online": 0, "window_request": 0, "busy": 0, "stuck": 0,
                       "session_end": 0, "failed": 0, "tested": 0, "quiesce_ack": 0}
        self.in_trace = []
        self.out_trace = []
        self.agents = []
        self.cycle = 0
        self.driven = {}
        self.started = False
        dut.i_config.value = pack_config(quiesce_debounce=debounce, quiesce_timeout=timeout,
                                         reset_policy=policy)
        self.drive()
        Clock(dut.i_clk, CLOCK_PS, unit="ps").start()

    def drive(self):
        for name, value in self.inputs.items():
            if self.driven.get(name) != value:
                getattr(self.dut, INPUT_PORTS[name]).value = value
                self.driven[name] = value

    def sample(self):
        dut = self.dut
        return {
            "part_rst_req": int(dut.o_part_rst_req.value),
            "clamp": int(dut.o_clamp.value),
            "quiesce_req": int(dut.o_quiesce_req.value),
            "window_open": int(dut.o_window_open.value),
            "quiesce_lost": int(dut.o_quiesce_lost.value),
            "quiesce_timeout": int(dut.o_quiesce_timeout.value),
            "global_rst_req": int(dut.o_global_rst_req.value),
            "release_done": int(dut.o_release_done.value),
            "fault_events": int(dut.o_fault_events.value),
        }

    async def run(self, cycles):
        # The outputs of a rising edge hold until the next one, so they are read at the falling
        # edge that follows it, before the inputs change.
        if not self.started and cycles:
            await RisingEdge(self.dut.i_clk)
            self.started = True
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            out = self.sample()
            self.out_trace.append(out)
            for agent in self.agents:
                agent.step(self, out)
            self.drive()
            self.in_trace.append(dict(self.inputs))
            self.cycle += 1

    async def steady(self, cycles):
        """The same trace as run(cycles) over a stretch in which no input changes, with the
        clock running alone. The agents step on the last sample, and the first output change
        ends the stretch in the cycle that shows it, so the trace stays exact."""
        dut = self.dut
        out = self.out_trace[-1]
        inputs = dict(self.inputs)
        period = get_sim_steps(CLOCK_PS, "ps")
        start = get_sim_time("step")
        end = Timer(cycles * period - period // 4, "step")
        fired = await First(end, *[ValueChange(getattr(dut, f"o_{name}")) for name in OUTPUTS])
        quiet = cycles if fired is end else (get_sim_time("step") - start - period // 2) // period
        for _ in range(quiet):
            for agent in self.agents:
                agent.step(self, out)
            assert self.inputs == inputs, f"cycle {self.cycle}: an input changed in a steady stretch"
            self.out_trace.append(out)
            self.in_trace.append(dict(self.inputs))
            self.cycle += 1
        if fired is end:
            await FallingEdge(dut.i_clk)
            assert self.sample() == out, f"cycle {self.cycle}: outputs changed at the end of a steady stretch"
            return

        # the rest of the changing cycle as run() takes it
        await FallingEdge(dut.i_clk)
        changed = self.sample()
        self.out_trace.append(changed)
        for agent in self.agents:
            agent.step(self, changed)
        self.drive()
        self.in_trace.append(dict(self.inputs))
        self.cycle += 1

    async def run_until(self, condition, limit):
        for _ in range(limit):
            await self.run(1)
            if condition(self.out_trace[-1]):
                return
        raise AssertionError("condition not reached")

    async def reset(self, cycles=4):
        # the change is driven at the next falling edge, so the trace stays exact
        self.inputs["rst_n"] = 0
        await self.run(cycles)
        self.inputs["rst_n"] = 1

    def set_bit(self, key, bit, value):
        if value:
            self.inputs[key] |= 1 << bit
        else:
            self.inputs[key] &= ~(1 << bit)

    def check(self):
        """Compare every output against the model run over the same input trace."""
        model = PartModel(self.online_en, self.debounce, self.timeout, self.policy)
        expected = [model.outputs()]
        for inputs in self.in_trace[:-1]:
            model.step(inputs)
            expected.append(model.outputs())
        model = {name: word_changes(expected, name) for name in OUTPUTS}
        rtl = {name: word_changes(self.out_trace, name) for name in OUTPUTS}
        for name in GLOBAL_SIGNALS:
            compare_edges(name, bit_edges(model[name]), bit_edges(rtl[name]))
        for bit in (FAULT_QUIESCE_TIMEOUT, FAULT_QUIESCE_LOSS):
            compare_edges(f"fault {bit}", bit_edges(model["fault_events"], bit), bit_edges(rtl["fault_events"], bit))
        other = ((1 << rec.NUM_FAULT_SOURCES) - 1) & ~((1 << FAULT_QUIESCE_TIMEOUT) | (1 << FAULT_QUIESCE_LOSS))
        assert all(value & other == 0 for _, value in rtl["fault_events"])
        for p in range(NUM_PARTITIONS):
            for name in PART_SIGNALS:
                compare_edges(f"{name}[{p}]", bit_edges(model[name], p), bit_edges(rtl[name], p))
        self.check_invariants()

    def check_invariants(self):
        """Isolation order rules that hold cycle by cycle, whatever the latency."""
        trace = self.out_trace
        for cycle, out in enumerate(trace):
            in_reset = cycle == 0 or not self.in_trace[cycle - 1]["rst_n"]
            if in_reset:
                assert out["part_rst_req"] == ALL and out["clamp"] == 0 and out["quiesce_req"] == 0
                assert out["window_open"] == 0 and out["global_rst_req"] == 0
            if not self.online_en:
                assert out["quiesce_req"] == 0
            assert out["window_open"] & ~out["clamp"] == 0, cycle
            if in_reset:
                continue

            # an on-line window is open only on an acknowledge the unit has seen
            online_open = out["window_open"] & out["quiesce_req"]
            if online_open and cycle > 1 + SYNC_STAGES:
                missing = online_open & ~self.in_trace[cycle - 1 - SYNC_STAGES]["quiesce_ack"]
                assert not missing, (lowest(missing), cycle)

            # the order rules, on every partition at once
            before = trace[cycle - 1]
            if out == before:
                continue
            clamp, reset, quiesce = out["clamp"], out["part_rst_req"], out["quiesce_req"]
            clamp_before, reset_before = before["clamp"], before["part_rst_req"]
            wrong = clamp & ~clamp_before & ~(reset | quiesce)
            assert not wrong, (lowest(wrong), cycle)
            wrong = clamp_before & ~clamp & ~reset
            assert not wrong, (lowest(wrong), cycle)
            wrong = reset_before & ~reset & clamp & ~clamp_before
            assert not wrong, (lowest(wrong), cycle)
            wrong = before["quiesce_req"] & ~quiesce & (clamp | reset)
            assert not wrong, (lowest(wrong), cycle)

    def released_at(self):
        """First cycle at which a partition reset falls without its clamps (the release)."""
        for cycle, out in enumerate(self.out_trace):
            if ~out["part_rst_req"] & ~out["clamp"] & ALL:
                return cycle
        return None

    def count(self, name, bit=None):
        return len(self.rises(name, bit))

    def rises(self, name, bit=None):
        return [cycle for cycle, value in edges(self.out_trace, name, bit) if value]

    def falls(self, name, bit=None):
        return [cycle for cycle, value in edges(self.out_trace, name, bit) if not value]


class Scheduler:
    """Scheduler side: window requests, one test per open window, then the session end."""

    def __init__(self, online, requests, test_length=(20, 60), failing=0, hold_busy=0,
                 stuck=0, end_after=None):
        self.online = online
        self.requests = dict(requests)
        self.test_length = test_length
        self.failing = failing
        self.hold_busy = hold_busy
        self.stuck = stuck
        self.end_after = end_after
        self.remaining = {}
        self.finished = set()
        self.ended = False
        self.released = False
        self.started = None

    def step(self, bench, out):
        if self.started is None:
            self.started = bench.cycle
            bench.inputs["session_online"] = int(self.online)
            bench.inputs["tested"] = 0
            bench.inputs["failed"] = 0
        elapsed = bench.cycle - self.started
        bench.inputs["session_end"] = 0
        if self.ended:
            if out["release_done"]:
                self.released = True
                bench.inputs["window_request"] = 0
                bench.inputs["busy"] = 0
            return
        for p, at in self.requests.items():
            if elapsed >= at and p not in self.finished:
                bench.set_bit("window_request", p, 1)
        for p in list(self.requests):
            is_open = (out["window_open"] >> p) & 1
            if is_open and p not in self.remaining and p not in self.finished:
                self.remaining[p] = random.randint(*self.test_length)
                bench.set_bit("tested", p, 1)
                bench.set_bit("busy", p, 1)
                if (self.stuck >> p) & 1:
                    bench.set_bit("stuck", p, 1)
            if p in self.remaining:
                self.remaining[p] -= 1
                lost = (out["quiesce_lost"] >> p) & 1
                if self.remaining[p] <= 0 or lost:
                    del self.remaining[p]
                    self.finished.add(p)
                    bench.set_bit("busy", p, (self.hold_busy >> p) & 1)
                    bench.set_bit("failed", p, ((self.failing >> p) & 1) or lost)
            if (out["quiesce_timeout"] >> p) & 1:
                self.finished.add(p)
        done = all(p in self.finished for p in self.requests)
        if done and (self.end_after is None or elapsed >= self.end_after):
            bench.inputs["session_end"] = 1
            self.ended = True


class QuiescePort:
    """Port logic: acknowledges the quiesce request after a delay, with optional faults."""

    def __init__(self, partition, delay=20, never=False, chatter=(), drop_after=None):
        self.partition = partition
        self.delay = delay
        self.never = never
        self.chatter = list(chatter)
        self.drop_after = drop_after
        self.since = None

    def step(self, bench, out):
        request = (out["quiesce_req"] >> self.partition) & 1
        self.since = (0 if self.since is None else self.since + 1) if request else None
        level = 0
        if self.since is not None and not self.never and self.since >= self.delay:
            t = self.since - self.delay
            level = 1
            for chatter_level, length in self.chatter:
                if t < length:
                    level = chatter_level
                    break
                t -= length
            if self.drop_after is not None and self.since - self.delay >= self.drop_after:
                level = 0
        bench.set_bit("quiesce_ack", self.partition, level)


async def start(dut, **config):
    random.seed(cocotb.RANDOM_SEED)
    bench = Bench(dut, **config)
    await bench.reset()
    return bench


async def offline_session(bench, scheduler, limit=3000):
    bench.agents = [scheduler] + [agent for agent in bench.agents if not isinstance(agent, Scheduler)]
    await bench.run_until(lambda out: scheduler.released, limit)
    await bench.run(5)


@cocotb.test()
async def offline_session_with_global_reset(dut):
    """Off-line windows open and close in order and a failed ON_FAIL partition asks for a global reset."""
    policy = policies(p1=POLICY_NONE, p6=POLICY_ON_FAIL, p13=POLICY_NONE, p0=POLICY_ALWAYS)
    bench = await start(dut, policy=policy)
    scheduler = Scheduler(online=False, requests={1: 10, 6: 40, 13: 41}, failing=1 << 6)
    await bench.run(30)
    await offline_session(bench, scheduler)
    await bench.run(200)
    bench.check()
    release = bench.released_at()
    assert all(out["part_rst_req"] == ALL for out in bench.out_trace[:30])
    assert bench.out_trace[release]["part_rst_req"] == 0
    for out in bench.out_trace[:release]:
        assert out["part_rst_req"] | out["clamp"] == ALL
    assert bench.count("global_rst_req") == 1 and bench.count("release_done") == 1
    start_cycle, end_cycle = [cycle for cycle, _ in edges(bench.out_trace, "global_rst_req")]
    assert end_cycle - start_cycle == GLOBAL_RESET_CYCLES
    done = edges(bench.out_trace, "release_done")[0][0]
    assert start_cycle >= release and done >= end_cycle
    assert all(out["part_rst_req"] == 0 for out in bench.out_trace[release:])
    for p in (1, 6, 13):
        assert bench.count("window_open", p) == 1


@cocotb.test()
async def offline_session_without_global_reset(dut):
    """No global reset when the ON_FAIL partition passed and the ALWAYS partition was not tested."""
    policy = policies(p2=POLICY_ON_FAIL, p9=POLICY_ALWAYS, p4=POLICY_NONE)
    bench = await start(dut, policy=policy)
    scheduler = Scheduler(online=False, requests={2: 5, 4: 5}, failing=1 << 4)
    await offline_session(bench, scheduler)
    bench.check()
    assert bench.count("global_rst_req") == 0 and bench.count("release_done") == 1


@cocotb.test()
async def offline_close_waits_for_busy_and_stuck(dut):
    """Closing waits for the partition to be idle, and a stuck capture keeps it in reset."""
    bench = await start(dut, policy=policies(p8=POLICY_ALWAYS))
    scheduler = Scheduler(online=False, requests={3: 5, 8: 5, 10: 5}, hold_busy=1 << 3, stuck=1 << 8)
    bench.agents = [scheduler]
    await bench.run_until(lambda out: scheduler.ended, 1000)
    await bench.run(60)
    assert (bench.out_trace[-1]["window_open"] >> 3) & 1 == 0
    assert (bench.out_trace[-1]["part_rst_req"] >> 3) & 1 == 0 and bench.count("release_done") == 0
    bench.set_bit("busy", 3, 0)
    await bench.run_until(lambda out: scheduler.released, 300)
    await bench.run(100)
    bench.check()
    last = bench.out_trace[-1]
    assert (last["part_rst_req"] >> 8) & 1 and (last["clamp"] >> 8) & 1
    assert last["part_rst_req"] == 1 << 8 and last["clamp"] == 1 << 8
    assert bench.count("global_rst_req") == 1


@cocotb.test()
async def bypass_releases_at_once(dut):
    """A session end with no window releases every partition together, without a global reset."""
    bench = await start(dut, policy=policies(**{f"p{p}": POLICY_ALWAYS for p in range(NUM_PARTITIONS)}))
    scheduler = Scheduler(online=False, requests={})
    await offline_session(bench, scheduler, limit=50)
    bench.check()
    release = bench.released_at()
    assert bench.out_trace[release]["part_rst_req"] == 0
    assert bench.count("global_rst_req") == 0 and bench.count("release_done") == 1
    assert bench.count("clamp", 0) == 0


async def released(dut, **config):
    bench = await start(dut, **config)
    await offline_session(bench, Scheduler(online=False, requests={}), limit=50)
    return bench


@cocotb.test()
async def online_window(dut):
    """An on-line window quiesces, debounces, clamps and closes through reset without a global reset."""
    bench = await released(dut, debounce=25, policy=policies(p7=POLICY_ALWAYS))
    bench.agents = [QuiescePort(7, delay=40)]
    await offline_session(bench, Scheduler(online=True, requests={7: 10}, test_length=(100, 100)))
    bench.check()
    assert bench.count("window_open", 7) == 1 and bench.count("quiesce_req", 7) == 1
    assert bench.count("global_rst_req") == 0 and bench.count("release_done") == 2
    request = bench.rises("quiesce_req", 7)[0]
    assert bench.rises("clamp", 7)[0] == clamp_cycle(request + 40, 25)
    # close: reset, clamps off, reset released, quiesce dropped, one step a cycle
    reset_on = bench.rises("part_rst_req", 7)[-1]
    clamp_off = bench.falls("clamp", 7)[-1]
    reset_off = bench.falls("part_rst_req", 7)[-1]
    quiesce_off = bench.falls("quiesce_req", 7)[-1]
    assert clamp_off == reset_on + 1 and reset_off == clamp_off + 1 and quiesce_off == reset_off + 1


@cocotb.test()
async def online_debounce_chatter(dut):
    """Every low acknowledge during the debounce restarts the count."""
    bench = await released(dut, debounce=30)
    chatter = [(1, 29), (0, 1), (1, 10), (0, 3), (1, 29), (0, 2)]
    bench.agents = [QuiescePort(11, delay=5, chatter=chatter)]
    await offline_session(bench, Scheduler(online=True, requests={11: 3}))
    bench.check()
    request = bench.rises("quiesce_req", 11)[0]
    last_rise = request + 5 + sum(length for _, length in chatter)
    assert bench.rises("clamp", 11)[0] == clamp_cycle(last_rise, 30)
    assert bench.count("quiesce_timeout") == 0 and bench.count("quiesce_lost") == 0


@cocotb.test()
async def online_debounce_limit(dut):
    """The largest debounce count holds the window shut until the acknowledge has been high that long."""
    debounce = (1 << 16) - 1
    bench = await released(dut, debounce=debounce, timeout=65)
    scheduler = Scheduler(online=True, requests={15: 2})
    bench.agents = [scheduler, QuiescePort(15, delay=5)]

    # the count runs with every input held once the acknowledge is through the synchronizer
    await bench.run(64)
    await bench.steady(debounce - 128)
    await offline_session(bench, scheduler, limit=3000)
    bench.check()
    request = bench.rises("quiesce_req", 15)[0]
    assert bench.rises("clamp", 15)[0] == clamp_cycle(request + 5, debounce)
    assert bench.count("window_open", 15) == 1 and bench.count("quiesce_timeout") == 0


@cocotb.test()
async def online_debounce_short(dut):
    """A count of 2 lets single high cycles pass and qualifies on the second cycle of a steady acknowledge."""
    bench = await released(dut, debounce=2)
    chatter = [(1, 1), (0, 2), (1, 1), (0, 1)]
    bench.agents = [QuiescePort(12, delay=6, chatter=chatter)]
    await offline_session(bench, Scheduler(online=True, requests={12: 4}))
    bench.check()
    request = bench.rises("quiesce_req", 12)[0]
    last_rise = request + 6 + sum(length for _, length in chatter)
    assert bench.rises("clamp", 12)[0] == clamp_cycle(last_rise, 2)
    assert bench.count("window_open", 12) == 1


@cocotb.test()
async def online_debounce_zero(dut):
    """A count of 0 qualifies on the first high cycle of the synchronized acknowledge."""
    bench = await released(dut, debounce=0)
    bench.agents = [QuiescePort(1, delay=3), QuiescePort(10, delay=0)]
    await offline_session(bench, Scheduler(online=True, requests={1: 2, 10: 2}))
    bench.check()
    for partition, ack_rise in ((1, 3), (10, 0)):
        request = bench.rises("quiesce_req", partition)[0]
        assert bench.rises("clamp", partition)[0] == clamp_cycle(request + ack_rise, 0)
        assert bench.count("window_open", partition) == 1


@cocotb.test()
async def quiesce_timeout(dut):
    """No acknowledge: timeout pulse and fault, request dropped, no retry in the session."""
    bench = await released(dut, timeout=1)
    port = QuiescePort(4, never=True)
    bench.agents = [port, QuiescePort(5, delay=10)]
    scheduler = Scheduler(online=True, requests={4: 2, 5: 2}, end_after=1500)
    await offline_session(bench, scheduler)
    bench.check()
    assert bench.count("quiesce_timeout", 4) == 1 and bench.count("window_open", 4) == 0
    assert bench.count("quiesce_req", 4) == 1 and bench.count("window_open", 5) == 1

    # A qualification in the last cycle of the timeout still opens the window, so the fault
    # comes one cycle after it.
    request = bench.rises("quiesce_req", 4)[0]
    assert bench.rises("quiesce_timeout", 4) == [request + TIMEOUT_UNIT + 1]
    assert bench.falls("quiesce_req", 4)[0] == request + TIMEOUT_UNIT + 1
    # a later session can quiesce the partition again
    port.never = False
    await offline_session(bench, Scheduler(online=True, requests={4: 2}))
    bench.check()
    assert bench.count("window_open", 4) == 1


@cocotb.test()
async def quiesce_timeout_boundary(dut):
    """An acknowledge qualified in the last cycle of the timeout opens the window, one cycle later
    it does not."""
    debounce = 16
    bench = await released(dut, debounce=debounce, timeout=1)
    latest = TIMEOUT_UNIT + 1 - SYNC_STAGES - debounce
    bench.agents = [QuiescePort(3, delay=latest), QuiescePort(12, delay=latest + 1)]
    await offline_session(bench, Scheduler(online=True, requests={3: 2, 12: 2}))
    bench.check()
    request = bench.rises("quiesce_req", 3)[0]
    assert bench.rises("quiesce_req", 12) == [request]
    assert bench.rises("clamp", 3) == [clamp_cycle(request + latest, debounce)] == [request + TIMEOUT_UNIT + 1]
    assert bench.count("window_open", 3) == 1 and bench.count("quiesce_timeout", 3) == 0
    assert bench.rises("quiesce_timeout", 12) == [request + TIMEOUT_UNIT + 1]
    assert bench.count("window_open", 12) == 0 and bench.count("clamp", 12) == 0


@cocotb.test()
async def quiesce_loss(dut):
    """An acknowledge lost while open pulses once and closes once the partition is idle."""
    bench = await released(dut, debounce=8)
    port = QuiescePort(9, delay=10, drop_after=40)
    bench.agents = [port, QuiescePort(2, delay=12)]
    scheduler = Scheduler(online=True, requests={9: 2, 2: 2}, test_length=(300, 300), hold_busy=1 << 9,
                          end_after=600)
    bench.agents.append(scheduler)
    await bench.run_until(lambda out: (out["quiesce_lost"] >> 9) & 1, 500)
    lost = bench.cycle
    await bench.run(1)
    assert (bench.out_trace[-1]["window_open"] >> 9) & 1 == 0
    await bench.run(30)
    assert (bench.out_trace[-1]["clamp"] >> 9) & 1 and (bench.out_trace[-1]["quiesce_req"] >> 9) & 1
    port.drop_after = None
    bench.set_bit("busy", 9, 0)
    await bench.run_until(lambda out: scheduler.released, 1000)
    await bench.run(10)
    bench.check()
    assert bench.count("quiesce_lost", 9) == 1 and bench.count("window_open", 9) == 1
    assert bench.count("fault_events", FAULT_QUIESCE_LOSS) == 1
    close = bench.rises("part_rst_req", 9)[-1]
    assert close > lost + 30
    assert bench.out_trace[-1]["quiesce_req"] == 0 and bench.out_trace[-1]["clamp"] == 0


@cocotb.test()
async def quiesce_loss_with_stuck_capture(dut):
    """A partition with a stuck capture stays in reset with clamps on after a loss."""
    bench = await released(dut, debounce=4)
    bench.agents = [QuiescePort(14, delay=6, drop_after=60)]
    scheduler = Scheduler(online=True, requests={14: 1}, test_length=(100, 100), stuck=1 << 14)
    await offline_session(bench, scheduler)
    bench.check()
    last = bench.out_trace[-1]
    assert (last["part_rst_req"] >> 14) & 1 and (last["clamp"] >> 14) & 1
    assert bench.count("quiesce_lost", 14) == 1
    # a later on-line request for the dead partition ends as a quiesce timeout
    await offline_session(bench, Scheduler(online=True, requests={14: 1}))
    bench.check()
    assert bench.count("quiesce_timeout", 14) == 1 and bench.count("window_open", 14) == 1


@cocotb.test()
async def reset_in_mid_online_window(dut):
    """A cold reset with an on-line window open puts every partition back in reset at once."""
    bench = await released(dut, debounce=4)
    bench.agents = [QuiescePort(6, delay=5)]
    scheduler = Scheduler(online=True, requests={6: 1}, test_length=(500, 500))
    bench.agents.append(scheduler)
    await bench.run_until(lambda out: (out["window_open"] >> 6) & 1, 200)
    await bench.run(20)
    await bench.reset(2)
    bench.agents = [QuiescePort(6, delay=5)]
    bench.inputs.update(window_request=0, busy=0, tested=0, failed=0, session_online=0)
    await bench.run(50)
    bench.check()
    assert all(out["part_rst_req"] == ALL for out in bench.out_trace[-50:])
    await offline_session(bench, Scheduler(online=False, requests={6: 3}))
    bench.check()


@cocotb.test()
async def online_disabled(dut):
    """Without ONLINE_EN the quiesce request stays low and the off-line flow is unchanged."""
    bench = await released(dut, debounce=4, policy=policies(p3=POLICY_ALWAYS))
    bench.agents = [QuiescePort(p, delay=3) for p in range(NUM_PARTITIONS)]
    bench.inputs["window_request"] = 1 << 3
    await offline_session(bench, Scheduler(online=True, requests={}, end_after=300))
    bench.check()
    assert all(out["quiesce_req"] == 0 and out["window_open"] == 0 for out in bench.out_trace)
    assert bench.count("release_done") == 2 and bench.count("global_rst_req") == 0
