import logging
import math
import re
import time
from collections import deque
from dataclasses import dataclass, replace
from pathlib import Path

import cocotb
from cocotb.utils import get_sim_time

from env import offline
from env.bench import Bench
from env.bitbang import BitbangError, BitbangServer, OpenOcd, TckReset
from env.scenario import MbistEntry, Scenario
from env.scoreboard import compare
from model import debug
from model import records as rec

CYCLE_NS = 2.5
CASES = Path(__file__).resolve().parent / "cases"
CONFIG = CASES / "openocd_mbst.cfg"
SCRIPT = CASES / "openocd_mbst.tcl"
IDCODE = debug.IDCODE_DEFAULT
log = logging.getLogger("cocotb.openocd")


# edges in Run-Test/Idle that an access needs at 50 MHz between its request and its capture
IDLE_NEEDED = 4
IDLE_COUNTS = tuple(range(IDLE_NEEDED + 1))
IDLE_LABELS = {f"idle{count}": count for count in IDLE_COUNTS}
IDLE_THRESHOLD = 0x60

# parts of the script, with the scans and testbench actions that each must show
SECTIONS = {
    "identification": (("id", "build"), ()),
    "locked": (("locked/budget", "locked/budget_back"), ()),
    "unlock": (("key/lock", "threshold"), ("apb_threshold",)),
    "disabled": (("disabled/budget", "disabled/budget_after", "disabled/faults"), ("dbg_off", "dbg_on")),
    "busy": (("busy", "busy/ignored", "busy/late", "busy/threshold"), ()),
    "idle": (tuple(f"{label}{part}" for label in IDLE_LABELS for part in ("/before", "", "/clear", "/late")), ()),
    "online": (("online/start", "online/poll", "online/rq_status", "online/data3", "online/pop_other", "online/pop",
                "online/rq_status_after"), ("online_start", "online_end")),
    "trst": (("trst/result", "trst/id"), ()),
    "reset": (("reset", "reset/id", "reset/lock"), ("arm_core_reset",)),
}


@dataclass(frozen=True)
class Form:
    name: str
    half_period_ns: int
    poll_idle: int
    sections: tuple
    # half period while neither debug register is selected
    other_half_period_ns: int = None

    @property
    def khz(self):
        return round(1e6 / (2 * self.half_period_ns))

    def labels(self):
        return [label for section in self.sections for label in SECTIONS[section][0]]

    def actions(self):
        return [action for section in self.sections for action in SECTIONS[section][1]]


# The slow form leaves out the parts that do not depend on the TCK rate, to keep its run short,
# and runs OpenOCD's chain scans and the other IDCODE and BYPASS scans at the fast rate.
FAST = Form("50mhz", 10, 20, tuple(SECTIONS))
SLOW = Form("10mhz", 50, 10, ("identification", "busy", "trst", "reset"), other_half_period_ns=FAST.half_period_ns)

# edges in Run-Test/Idle asked of OpenOCD with runtest; it adds one, the edge that leaves
WAIT = IDLE_NEEDED - 1
RESET_WAIT = 16
WAITS = {"busy": 0, "reset": RESET_WAIT}
POLL_LIMIT = 100

# Edge, counted from the Update-DR that starts an access, of the capture that is bound to
# see busy or the result. The acknowledge passes two synchronizer flops before the result
# is taken, so a capture at the third edge still sees busy, and 4 edges in Run-Test/Idle
# (capture at the sixth) always suffice. Outstanding has cleared long before the 30th.
BUSY_EDGE = 3
RESULT_EDGE = IDLE_NEEDED + 2
SETTLED_EDGE = 30

# testbench actions asked for by BYPASS scans of MARKER_BITS bits, tag in the top byte
MARKER_TAG = 0xB5
MARKER_BITS = 16
ACTIONS = ("apb_threshold", "dbg_off", "dbg_on", "online_start", "online_end", "arm_core_reset")

CORE_RESET_CYCLES = 8
# cycles after the core reset ends at which a request struck by it is answered
RESET_ANSWER_CYCLES = 24
ONLINE_TARGET = 6
OFFLINE_GROUP = 2
BUDGET = 0x80
LOCKED_BUDGET = 0x123
DISABLED_BUDGET = 0x456
THRESHOLD = 0x2A
IGNORED_THRESHOLD = 0x15

OPENOCD_SECONDS = 240
COMMAND_LIMIT = 100_000

ALLOWED_WARNINGS = (
    'Warn : Transport "jtag" was already selected',
    "Warn : gdb services need one or more targets defined",
)
FOUND = re.compile(r"Info : JTAG tap: mbst\.tap tap/device found: (0x[0-9a-f]{8}) ")


class Problems(list):
    def expect(self, condition, message):
        if not condition:
            self.append(message)


def session_scenario():
    scenario = Scenario(rec.DEFAULT_BUILD, budget=BUDGET)
    scenario.add(MbistEntry(OFFLINE_GROUP, last_macro=0, address_bits=2, column_bits=0, memory_seed=5))
    scenario.add(MbistEntry(ONLINE_TARGET, last_macro=0, address_bits=8, column_bits=0, memory_seed=7,
                            offline=False, online=True))
    return scenario


def register_model(scenario, popped):
    """The register block after the off-line session, with its records popped."""
    boot = scenario.boot()
    registers = debug.Registers(scenario.build)
    registers.config.update(boot.config)
    registers.stored_parity = debug.parity(registers.config_word())
    registers.session_state = rec.SESSION_IDLE
    registers.fault_status = boot.fault_sources() | offline.record_sources(popped)
    for record in popped:
        registers.push(record.pack())
        registers.apply("pop")
    return registers


def marker_action(scan):
    if scan.instruction != debug.IR_BYPASS or scan.length != MARKER_BITS or scan.tdi >> 8 != MARKER_TAG:
        return None
    code = scan.tdi & 0xFF
    return ACTIONS[code - 1] if 1 <= code <= len(ACTIONS) else f"unknown action {code}"


def tcl_settings(values):
    return "; ".join([f"set {name} {value}" for name, value in values.items()] + ["list"])


def idle_edges(label):
    """Edges in Run-Test/Idle that the script puts between the request of an access and the
    capture of its result."""
    if label in IDLE_LABELS:
        return IDLE_LABELS[label]
    return WAITS.get(label, WAIT) + 1


def script_settings(form):
    registers = {
        "id": rec.REG_ID, "build": rec.REG_BUILD, "key": rec.REG_KEY, "lock": rec.REG_LOCK,
        "budget": rec.REG_BUDGET, "rq_threshold": rec.REG_RQ_THRESHOLD, "fault_status": rec.REG_FAULT_STATUS,
        "session_ctrl": rec.REG_SESSION_CTRL, "session_status": rec.REG_SESSION_STATUS,
        "rq_status": rec.REG_RQ_STATUS, "rq_data0": rec.REG_RQ_DATA0, "rq_pop": rec.REG_RQ_POP,
    }
    values = {
        "locked_budget": LOCKED_BUDGET, "disabled_budget": DISABLED_BUDGET, "key_first": rec.KEY_FIRST,
        "key_second": rec.KEY_SECOND, "threshold": THRESHOLD, "ignored_threshold": IGNORED_THRESHOLD,
        "ctrl_clear": debug.ctrl_clear_value(), "session_idle": rec.SESSION_IDLE,
        "session_start": rec.SESSION_CTRL_LAYOUT.pack(target=ONLINE_TARGET, start=1),
        **{f"idle{count}": IDLE_THRESHOLD + count for count in IDLE_COUNTS},
    }
    instructions = {"idcode": debug.IR_IDCODE, "ctrl": debug.IR_DBG_CTRL, "access": debug.IR_DBG_ACCESS,
                    "bypass": debug.IR_BYPASS}
    settings = {f"mbst_reg({name})": f"{value:#x}" for name, value in registers.items()}
    settings.update({f"mbst_value({name})": f"{value:#x}" for name, value in values.items()})
    settings.update({f"mbst_ir({name})": f"{value:#x}" for name, value in instructions.items()})
    settings.update({f"mbst_action({name})": code for code, name in enumerate(ACTIONS, 1)})
    settings.update(mbst_marker=f"{MARKER_TAG:#x}", mbst_wait=WAIT, mbst_reset_wait=RESET_WAIT,
                    mbst_poll_limit=POLL_LIMIT, mbst_poll_idle=form.poll_idle,
                    mbst_idle_counts="{" + " ".join(map(str, IDLE_COUNTS)) + "}",
                    mbst_sections="{" + " ".join(form.sections) + "}")
    return tcl_settings(settings)


class Hooks:
    """The testbench's part of the session, taken at the Update-DR of the scans that ask for it."""

    def __init__(self, bench):
        self.bench = bench
        self.actions = []
        self.apb_reads = deque()
        self.reset_armed = False
        self.reset_struck = []

    async def on_update(self, scan):
        action = marker_action(scan)
        if action is not None:
            self.actions.append(action)
            await self.act(action)
        elif self.reset_armed and scan.instruction == debug.IR_DBG_ACCESS and scan.length == debug.ACCESS_W:
            op, _, _ = debug.unpack_access_update(scan.tdi)
            if op in (debug.OP_READ, debug.OP_WRITE):
                self.reset_armed = False
                self.reset_struck.append(scan)
                self.bench.start_task(self.bench.core_reset(CORE_RESET_CYCLES))

    async def act(self, action):
        bench = self.bench
        if action == "apb_threshold":
            self.apb_reads.append(await bench.apb.read(rec.REG_RQ_THRESHOLD))
        elif action == "dbg_off":
            bench.dut.i_dbg_en.value = 0
        elif action == "dbg_on":
            bench.dut.i_dbg_en.value = 1
        elif action == "online_start":
            bench.online_mask = 1 << ONLINE_TARGET
            bench.monitors.external_start(ONLINE_TARGET)
        elif action == "online_end":
            bench.online_mask = 0
        elif action == "arm_core_reset":
            self.reset_armed = True


class Line:
    __slots__ = ("kind", "label", "request", "captured", "text")

    def __init__(self, kind, label=None, request=None, captured=None, text=""):
        self.kind = kind
        self.label = label
        self.request = request
        self.captured = captured
        self.text = text


def parse_mbst(text):
    words = text.split()
    try:
        if words[1] in ("access", "ctrl") and len(words) == 5:
            return Line(words[1], words[2], int(words[3], 16), int(words[4], 16), text)
        if words[1] == "idcode" and len(words) == 4:
            return Line("idcode", words[2], None, int(words[3], 16), text)
        if words[1] == "tb" and len(words) == 3:
            return Line("tb", words[2], text=text)
        if words[1] in ("trst", "end") and len(words) == 2:
            return Line(words[1], text=text)
    except ValueError:
        return None
    return None


def parse_output(output, problems):
    """The script's lines and the IDCODEs that OpenOCD found at its chain scans."""
    lines = []
    found = []
    for text in output.splitlines():
        text = text.strip()
        if not text:
            continue
        match = FOUND.match(text)
        if text.startswith("mbst "):
            line = parse_mbst(text)
            if line is None:
                problems.append(f"unparsed script line: {text}")
            else:
                lines.append(line)
        elif match:
            found.append(int(match.group(1), 16))
        elif text.startswith("Error") or (text.startswith("Warn") and text not in ALLOWED_WARNINGS):
            problems.append(f"OpenOCD: {text}")
        elif not (text.startswith(("Info :", "Open On-Chip Debugger", "Licensed under", "For bug reports",
                                   "http://openocd.org/")) or text in ALLOWED_WARNINGS
                  or text == "shutdown command invoked"):
            problems.append(f"unparsed OpenOCD line: {text}")
    return lines, found


class Pending:
    __slots__ = ("edge", "outcome", "needed")

    def __init__(self, edge, outcome, needed):
        self.edge = edge
        self.outcome = outcome
        self.needed = needed


SESSION_RUNNING = "session running"
# a capture that may see busy or the pending result
OPEN = "busy or the result"


class DebugMirror:
    """Expected DBG_CTRL and DBG_ACCESS captures: the debug bridge as the specification gives
    it, in front of the register model. Accesses take effect in the model at their Update-DR,
    and their results are taken at the edge from which the specification guarantees them."""

    def __init__(self, registers, reset_edge):
        self.registers = registers
        self.reset_edge = reset_edge
        self.result = (debug.STATUS_NONE, 0)
        self.sticky = False
        self.pending = None
        self.last_start = None
        self.enabled = True
        self.session_running = False
        self.session_states = []
        self.reset_armed = False

    def tck_reset(self):
        # the access in flight, if any, stays outstanding; its answer is dropped
        self.result = (debug.STATUS_NONE, 0)
        self.sticky = False
        self.pending = None

    def settle(self, edge):
        if self.pending is not None and edge - self.pending.edge >= self.pending.needed:
            self.result = self.pending.outcome
            self.pending = None

    def outstanding(self, edge):
        if self.last_start is None or edge - self.last_start >= SETTLED_EDGE:
            return 0
        if edge - self.last_start <= 2:
            return 1
        return None

    def capture_ctrl(self, edge):
        self.settle(edge)
        outstanding = self.outstanding(edge)
        if outstanding is None:
            return None
        return debug.pack_ctrl_capture(int(self.sticky), outstanding)

    def update_ctrl(self, value):
        if value >> debug.CTRL_CLEAR_BIT & 1:
            self.sticky = False

    def capture_access(self, edge):
        """Expected (status, data), SESSION_RUNNING or OPEN."""
        self.settle(edge)
        if self.sticky:
            return debug.STATUS_BUSY, 0
        if self.pending is not None:
            if edge - self.pending.edge <= BUSY_EDGE:
                self.sticky = True
                return debug.STATUS_BUSY, 0
            return OPEN
        return self.result

    def resolve(self, busy):
        """An OPEN capture as it was seen."""
        if busy:
            self.sticky = True
        else:
            self.result = self.pending.outcome
            self.pending = None

    def update_access(self, edge, value):
        """Returns False where the specification leaves open whether the access starts."""
        op, address, data = debug.unpack_access_update(value)
        if op not in (debug.OP_READ, debug.OP_WRITE) or self.sticky:
            return True
        outstanding = self.outstanding(edge)
        if outstanding is None:
            return False
        if outstanding:
            self.sticky = True
            return True
        needed = RESULT_EDGE
        if self.reset_armed:
            # struck by a core reset before the core could take it: not performed
            self.reset_armed = False
            self.registers.reset()
            self.registers.session_state = rec.SESSION_BOOT
            self.registers.fault_status = 0
            self.session_running = False
            outcome = (debug.STATUS_RESET, 0)
            needed = self.reset_edge
        elif self.session_running and op == debug.OP_READ and address == rec.REG_SESSION_STATUS and self.enabled:
            outcome = SESSION_RUNNING
        else:
            outcome = self.registers.debug_access(op, address, data, self.enabled)
            start = rec.SESSION_CTRL_LAYOUT.unpack(data)["start"]
            if op == debug.OP_WRITE and address == rec.REG_SESSION_CTRL and start and outcome[0] == debug.STATUS_DONE:
                self.registers.session_state = rec.SESSION_ONLINE
                self.session_running = True
        self.pending = Pending(edge, outcome, needed)
        self.last_start = edge
        return True


def describe_capture(value):
    try:
        status, data = debug.unpack_access_capture(value)
    except ValueError as error:
        return str(error)
    name = debug.STATUS_NAMES[status] if status < len(debug.STATUS_NAMES) else f"status {status}"
    return f"{name}, data {data:#x}"


def check_session_status(label, value, mirror, problems):
    try:
        status, data = debug.unpack_access_capture(value)
    except ValueError as error:
        problems.append(f"{label}: {error}")
        return
    fields = rec.SESSION_STATUS_LAYOUT.unpack(data)
    mirror.session_states.append(fields["state"])
    if status != debug.STATUS_DONE:
        problems.append(f"{label}: {describe_capture(value)}, expected done")
    elif fields["state"] not in (rec.SESSION_ONLINE, rec.SESSION_CLOSING, rec.SESSION_IDLE):
        problems.append(f"{label}: SESSION_STATUS {data:#x} during the on-line session")
    elif fields["state"] != rec.SESSION_IDLE and fields["target"] != ONLINE_TARGET:
        problems.append(f"{label}: SESSION_STATUS target {fields['target']}, started for {ONLINE_TARGET}")


class SessionCheck:
    """Replays the scans seen on the pins, in order, against the script's lines and the
    models."""

    def __init__(self, form, mirror, hooks, online_record, problems):
        self.form = form
        self.mirror = mirror
        self.hooks = hooks
        self.online_record = online_record
        self.problems = problems
        self.labels = set()
        self.idle_seen = {}

    def run(self, events, lines):
        problems = self.problems
        scan_lines = deque(line for line in lines if line.kind in ("access", "ctrl"))
        previous = None
        for event in events:
            if isinstance(event, TckReset):
                self.mirror.tck_reset()
                continue
            action = marker_action(event)
            if action is not None:
                self.action(action)
                continue
            if event.instruction not in (debug.IR_DBG_ACCESS, debug.IR_DBG_CTRL):
                continue
            if not scan_lines:
                problems.append(f"{event} has no line of the script")
                continue
            line = scan_lines.popleft()
            self.labels.add(line.label)
            kind = "access" if event.instruction == debug.IR_DBG_ACCESS else "ctrl"
            width = debug.ACCESS_W if kind == "access" else debug.CTRL_W
            if (line.kind, line.request, line.captured, event.length) != (kind, event.tdi, event.tdo, width):
                problems.append(f"{line.label}: the script printed '{line.text}' for {event}")
                continue
            if kind == "ctrl":
                self.ctrl(line, event)
            else:
                self.access(line, event, previous)
                previous = (line.label, event.update_edge)
        for line in scan_lines:
            problems.append(f"{line.label}: no such scan seen on the pins")
        missing = [label for label in self.form.labels() if label not in self.labels]
        self.problems.expect(not missing, f"scans missing from the session: {missing}")

    def ctrl(self, line, scan):
        expected = self.mirror.capture_ctrl(scan.capture_edge)
        if expected is None:
            self.problems.append(f"{line.label}: DBG_CTRL captured too close to an access to be predicted")
        elif scan.tdo != expected:
            self.problems.append(f"{line.label}: DBG_CTRL captured {debug.unpack_ctrl(scan.tdo)}, "
                                 f"expected {debug.unpack_ctrl(expected)}")
        self.mirror.update_ctrl(scan.tdi)

    def access(self, line, scan, previous):
        problems = self.problems
        mirror = self.mirror
        label = line.label
        started = previous is not None and previous[0] == f"{label}/start"
        if started:
            idle = idle_edges(label)
            edge = scan.capture_edge - previous[1]
            problems.expect(edge == idle + 2 and scan.idle_edges == idle,
                            f"{label}: capture at edge {edge} after the request, {scan.idle_edges} of them in "
                            f"Run-Test/Idle, expected edge {idle + 2} after {idle} in Run-Test/Idle")
        else:
            problems.expect(label not in IDLE_LABELS, f"{label}: no request scan just before the capture")
        expected = mirror.capture_access(scan.capture_edge)
        if expected == OPEN:
            self.open_capture(label, scan.tdo)
        elif expected == SESSION_RUNNING:
            check_session_status(label, scan.tdo, mirror, problems)
        elif scan.tdo != debug.pack_access_capture(*expected):
            problems.append(f"{label}: captured {describe_capture(scan.tdo)}, "
                            f"expected {describe_capture(debug.pack_access_capture(*expected))}")
        if started and label in IDLE_LABELS:
            self.idle_seen[label] = (scan.idle_edges, describe_capture(scan.tdo))
        earlier = mirror.pending.outcome if mirror.pending is not None else mirror.result
        if not mirror.update_access(scan.update_edge, scan.tdi):
            problems.append(f"{label}: request at a point the specification leaves open")
        if label.endswith("/start") and label.removesuffix("/start") in IDLE_LABELS:
            # a stale capture shows only if the result differs from the one before
            problems.expect(mirror.pending is not None and mirror.pending.outcome != earlier,
                            f"{label}: same result as the access before it, {earlier}, so a stale capture "
                            f"would pass")

    def open_capture(self, label, captured):
        mirror = self.mirror
        outcome = mirror.pending.outcome
        if captured == debug.pack_access_capture(debug.STATUS_BUSY, 0):
            mirror.resolve(True)
        elif outcome != SESSION_RUNNING and captured == debug.pack_access_capture(*outcome):
            mirror.resolve(False)
        elif outcome == SESSION_RUNNING:
            self.problems.append(f"{label}: SESSION_STATUS captured at a point the specification leaves open")
        else:
            stale = mirror.result != SESSION_RUNNING and captured == debug.pack_access_capture(*mirror.result)
            stale = " (the earlier result)" if stale else ""
            self.problems.append(f"{label}: captured {describe_capture(captured)}{stale}, expected busy or "
                                 f"{describe_capture(debug.pack_access_capture(*outcome))}")

    def action(self, name):
        mirror = self.mirror
        if name == "apb_threshold":
            expected = mirror.registers.read_value(rec.REG_RQ_THRESHOLD)
            seen = self.hooks.apb_reads.popleft() if self.hooks.apb_reads else None
            self.problems.expect(seen == expected, f"RQ_THRESHOLD reads {seen} over APB, expected {expected:#x}")
        elif name == "dbg_off":
            mirror.enabled = False
        elif name == "dbg_on":
            mirror.enabled = True
        elif name == "online_end":
            states = mirror.session_states
            self.problems.expect(states and states[-1] == rec.SESSION_IDLE,
                                 f"on-line session not idle after {len(states)} polls, last state {states[-1:]}")
            mirror.session_running = False
            mirror.registers.session_state = rec.SESSION_IDLE
            mirror.registers.push(self.online_record.pack())
        elif name == "arm_core_reset":
            mirror.reset_armed = True
        elif name != "online_start":
            self.problems.append(f"BYPASS scan asks for {name}")


def record_from_lines(lines):
    words = {line.label: (line.captured >> 14) & 0xFFFFFFFF for line in lines if line.kind == "access"}
    labels = [f"online/data{index}" for index in range(4)]
    if not all(label in words for label in labels):
        return None
    return rec.ResultRecord.unpack(sum(words[label] << (32 * index) for index, label in enumerate(labels)))


async def openocd_session(dut, form, seed):
    bench = Bench(dut, seed=seed, debugger=True)
    bench.unmeasured_counter_clocks()
    scenario = session_scenario()
    scenario.configure(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    dut.i_dbg_en.value = 1
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 50_000)
    problems = Problems()

    # off-line record popped over APB, so that the on-line one has sequence number 1
    expected = scenario.expected(bench)
    await bench.apb.unlock()
    records = await bench.apb.drain()
    await bench.apb.lock()
    problems += compare(records, expected)
    registers = register_model(scenario, [expected[index] for index in sorted(expected)])
    online_record = replace(scenario.entries[1].expect(1, scenario), online=1)

    # session
    hooks = Hooks(bench)
    server = BitbangServer(dut, form.half_period_ns, IDCODE, on_update=hooks.on_update, command_limit=COMMAND_LIMIT,
                           other_half_period_ns=form.other_half_period_ns)
    arguments = [
        "-c", tcl_settings({"mbst_port": server.port, "mbst_idcode": f"{IDCODE:#010x}", "mbst_khz": form.khz}),
        "-f", str(CONFIG),
        "-c", script_settings(form),
        "-f", str(SCRIPT),
    ]
    started = time.monotonic()
    start_ns = get_sim_time("ns")
    try:
        openocd = OpenOcd(arguments, Path.cwd() / f"openocd_{form.name}.log", OPENOCD_SECONDS)
    except BitbangError:
        server.close()
        raise
    try:
        await server.serve(openocd)
        exit_code = openocd.finish(30)
    finally:
        openocd.stop()
        server.close()
    log.info("%s: %d commands, %d TCK edges, %.1f us simulated, %.1f s", form.name, server.commands,
             server.tracker.edges, (get_sim_time("ns") - start_ns) / 1000, time.monotonic() - started)
    problems += server.errors
    problems.expect(exit_code == 0, f"OpenOCD exit code {exit_code}")

    # OpenOCD's output
    output = openocd.output()
    lines, found = parse_output(output, problems)
    trst = "trst" in form.sections
    chain_scans = 2 if trst else 1
    problems.expect(found == [IDCODE] * chain_scans,
                    f"IDCODEs found by OpenOCD's chain scans {[hex(code) for code in found]}, expected "
                    f"{IDCODE:#010x} {chain_scans} times")
    for line in lines:
        if line.kind == "idcode":
            problems.expect(line.captured == IDCODE, f"IDCODE scan {line.label}: {line.captured:#010x}")
    idcodes = [line.label for line in lines if line.kind == "idcode"]
    problems.expect(idcodes == ["first", "trst"][:chain_scans], f"IDCODE scans {idcodes}")
    problems.expect(any(line.kind == "trst" for line in lines) == trst, "TRST lines of the script")
    problems.expect(lines and lines[-1].kind == "end", "the script did not reach its end")
    problems.expect(hooks.actions == form.actions(), f"testbench actions {hooks.actions}, expected {form.actions()}")
    struck = 1 if "reset" in form.sections else 0
    problems.expect(len(hooks.reset_struck) == struck, "the armed core reset did not strike a request")

    # every scan against the models
    # the reset starts within 2 cycles of the request
    reset_cycles = 2 + CORE_RESET_CYCLES + RESET_ANSWER_CYCLES
    reset_edge = RESULT_EDGE + math.ceil(reset_cycles * CYCLE_NS / (2 * form.half_period_ns))
    assert RESET_WAIT + 3 >= reset_edge, "RESET_WAIT too short for the core reset"
    mirror = DebugMirror(registers, reset_edge)
    check = SessionCheck(form, mirror, hooks, online_record, problems)
    check.run(server.events, lines)
    for label, (edges, seen) in check.idle_seen.items():
        log.info("%s: %d edges in Run-Test/Idle, captured %s", label, edges, seen)
    record = record_from_lines(lines)
    if record is not None:
        problems += [f"on-line record read over JTAG: {problem}" for problem in compare([record], {1: online_record})]
    if problems:
        log.info("OpenOCD output:\n%s", output)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=3_000_000, timeout_unit="ns")
async def openocd_50mhz(dut):
    """OpenOCD at 50 MHz TCK, the highest rate."""
    await openocd_session(dut, FAST, seed=81)


@cocotb.test(timeout_time=6_000_000, timeout_unit="ns")
async def openocd_10mhz(dut):
    """OpenOCD at 10 MHz TCK on the debug registers, where the core answers well within the
    first TCK period."""
    await openocd_session(dut, SLOW, seed=82)
