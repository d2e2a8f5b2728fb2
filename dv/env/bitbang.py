import shutil
import socket
import subprocess
import time

from cocotb.triggers import Timer

from model import debug
from model import tap as tapmodel

HOST = "127.0.0.1"
RECEIVE_BYTES = 4096
POLL_SECONDS = 0.2

# command set of the OpenOCD 0.12 remote_bitbang driver
WRITE_FIRST = ord("0")
WRITE_LAST = ord("7")
READ = ord("R")
RESET_FIRST = ord("r")
RESET_LAST = ord("u")
LED_ON = ord("B")
LED_OFF = ord("b")
QUIT = ord("Q")
DEBUG_INSTRUCTIONS = (debug.IR_DBG_CTRL, debug.IR_DBG_ACCESS)


class BitbangError(AssertionError):
    pass


class Scan:
    """A DR scan as seen on the pins, complete at its Update-DR. Edges are counted over the
    whole session, so capture_edge minus the update_edge of an earlier scan is the edge of
    this capture after that update. idle_edges is the number of rising edges in Run-Test/Idle
    between the last Update-DR before this scan and its capture."""

    __slots__ = ("instruction", "length", "tdi", "tdo", "capture_edge", "update_edge", "idle_edges")

    def __repr__(self):
        return (f"Scan(ir={self.instruction:#07b}, {self.length} bits, tdi={self.tdi:#x}, tdo={self.tdo:#x}, "
                f"capture at edge {self.capture_edge} after {self.idle_edges} in Run-Test/Idle, "
                f"update at edge {self.update_edge})")


class TckReset:
    """TRST asserted, or Test-Logic-Reset entered with TMS."""

    __slots__ = ("edge", "cause")

    def __init__(self, edge, cause):
        self.edge = edge
        self.cause = cause

    def __repr__(self):
        return f"TckReset({self.cause} at edge {self.edge})"


class PinTracker:
    """Follows the TAP through the pin changes and records every DR scan and tck reset in
    the order they happen."""

    def __init__(self, idcode):
        self.tap = tapmodel.Tap(idcode)
        self.edges = 0
        self.idle_edges = 0
        self.events = []
        self.scan = None

    @property
    def state(self):
        return self.tap.state

    def trst(self):
        self.tap.reset()
        self.scan = None
        self.events.append(TckReset(self.edges, "trst"))

    def rising(self, tms, tdi, tdo):
        """One rising edge of TCK with TDO as it was before the edge; returns the scan that
        this edge updates, if any."""
        state = self.tap.state
        done = None
        if state == tapmodel.IDLE:
            self.idle_edges += 1
        elif state == tapmodel.CAPTURE_DR:
            scan = Scan()
            scan.instruction = self.tap.instruction
            scan.length = 0
            scan.tdi = 0
            scan.tdo = 0
            scan.capture_edge = self.edges
            scan.idle_edges = self.idle_edges
            self.scan = scan
        elif state == tapmodel.SHIFT_DR and self.scan is not None:
            scan = self.scan
            scan.tdi |= tdi << scan.length
            scan.tdo |= tdo << scan.length
            scan.length += 1
        elif state == tapmodel.UPDATE_DR:
            self.idle_edges = 0
            if self.scan is not None:
                done = self.scan
                done.update_edge = self.edges
                self.events.append(done)
                self.scan = None
        self.tap.step(tms, tdi)
        if self.tap.state == tapmodel.RESET and state != tapmodel.RESET:
            self.scan = None
            self.events.append(TckReset(self.edges, "tms"))
        self.edges += 1
        return done


class OpenOcd:
    """OpenOCD as a subprocess with its output in a file, ended by kill after wall_seconds."""

    def __init__(self, arguments, log_path, wall_seconds):
        binary = shutil.which("openocd")
        if binary is None:
            raise BitbangError("openocd is not installed, so the JTAG debug test cannot run")
        self.log_path = log_path
        self.log = open(log_path, "w")
        self.started = time.monotonic()
        self.deadline = self.started + wall_seconds
        self.process = subprocess.Popen(
            [binary, *arguments], stdin=subprocess.DEVNULL, stdout=self.log, stderr=subprocess.STDOUT,
            cwd=log_path.parent,
        )

    def running(self):
        return self.process.poll() is None

    def overdue(self):
        return time.monotonic() > self.deadline

    def finish(self, seconds):
        """Exit code once OpenOCD has ended by itself within seconds; killed otherwise."""
        try:
            return self.process.wait(timeout=max(0.1, min(seconds, self.deadline - time.monotonic())))
        except subprocess.TimeoutExpired:
            self.stop()
            raise BitbangError(f"OpenOCD still running {time.monotonic() - self.started:.0f} s after its start")
        finally:
            self.log.close()

    def stop(self):
        if self.running():
            self.process.kill()
            self.process.wait(timeout=10)
        if not self.log.closed:
            self.log.close()

    def output(self):
        return self.log_path.read_text(errors="replace")

    def tail(self, lines=15):
        self.log.flush()
        return "\n".join(self.output().splitlines()[-lines:])


class BitbangServer:
    """remote_bitbang server on the loopback address, on a free port, driving the JTAG pins.

    Each pin write lasts half a TCK period of simulated time. Simulated time stands still
    while the server waits for OpenOCD, so reads block, with a timeout. on_update, when
    given, is awaited at the Update-DR edge of every DR scan, with the pins still at that
    edge. Every check failure ends in a BitbangError raised by serve or check.

    With other_half_period_ns, pin writes take that long while the instruction is neither
    DBG_CTRL nor DBG_ACCESS. IDCODE and BYPASS scans stay in the TCK domain, so their rate
    changes nothing in the design."""

    def __init__(self, dut, half_period_ns, idcode, on_update=None, command_limit=2_000_000, quiet_seconds=30,
                 other_half_period_ns=None):
        self.dut = dut
        self.half_period_ns = half_period_ns
        self.other_half_period_ns = other_half_period_ns or half_period_ns
        self.on_update = on_update
        self.command_limit = command_limit
        self.quiet_seconds = quiet_seconds
        self.tracker = PinTracker(idcode)
        self.commands = 0
        self.led_changes = 0
        self.errors = []
        self.pins = {"tck": 0, "tms": 1, "tdi": 0}
        self.listener = socket.create_server((HOST, 0), backlog=1)
        self.port = self.listener.getsockname()[1]

    @property
    def events(self):
        return self.tracker.events

    def close(self):
        self.listener.close()

    def half_period(self):
        if self.tracker.tap.instruction in DEBUG_INSTRUCTIONS:
            return self.half_period_ns
        return self.other_half_period_ns

    def error(self, message):
        if len(self.errors) < 50:
            self.errors.append(f"edge {self.tracker.edges}: {message}")

    def check(self):
        if self.errors:
            raise BitbangError(f"{len(self.errors)} JTAG pin check failures, first: " + "; ".join(self.errors[:5]))

    async def serve(self, openocd):
        """Serve one OpenOCD connection until its quit command."""
        dut = self.dut
        dut.i_tck.value = self.pins["tck"]
        dut.i_tms.value = self.pins["tms"]
        dut.i_tdi.value = self.pins["tdi"]
        connection = self._accept(openocd)
        try:
            await self._serve(connection, openocd)
        finally:
            connection.close()
            self.close()

    def _accept(self, openocd):
        self.listener.settimeout(POLL_SECONDS)
        while True:
            try:
                connection, _ = self.listener.accept()
                connection.settimeout(POLL_SECONDS)
                return connection
            except socket.timeout:
                if not openocd.running():
                    raise BitbangError("OpenOCD ended without connecting:\n" + openocd.tail()) from None
                if openocd.overdue():
                    openocd.stop()
                    raise BitbangError("OpenOCD did not connect in time") from None

    def _receive(self, connection, openocd):
        quiet_since = time.monotonic()
        while True:
            try:
                data = connection.recv(RECEIVE_BYTES)
            except socket.timeout:
                if openocd.overdue() or time.monotonic() - quiet_since > self.quiet_seconds:
                    openocd.stop()
                    raise BitbangError("OpenOCD session over its time limit:\n" + openocd.tail()) from None
                continue
            if not data:
                raise BitbangError("OpenOCD closed the connection without the quit command:\n" + openocd.tail())
            return data

    async def _serve(self, connection, openocd):
        while True:
            data = self._receive(connection, openocd)
            replies = bytearray()
            for position, code in enumerate(data):
                self.commands += 1
                if self.commands > self.command_limit:
                    openocd.stop()
                    raise BitbangError(f"more than {self.command_limit} remote_bitbang commands")
                if WRITE_FIRST <= code <= WRITE_LAST:
                    await self._write(code - WRITE_FIRST)
                elif code == READ:
                    replies.append(ord("1") if int(self.dut.o_tdo.value) else ord("0"))
                elif RESET_FIRST <= code <= RESET_LAST:
                    await self._reset(code - RESET_FIRST)
                elif code in (LED_ON, LED_OFF):
                    self.led_changes += 1
                elif code == QUIT:
                    if position != len(data) - 1:
                        raise BitbangError(f"commands {data[position + 1:]!r} after the quit command")
                    if replies:
                        connection.sendall(replies)
                    return
                else:
                    openocd.stop()
                    raise BitbangError(f"unknown remote_bitbang command {chr(code)!r} ({code:#04x})")
            if replies:
                connection.sendall(replies)

    async def _write(self, bits):
        dut = self.dut
        tck, tms, tdi = bits >> 2 & 1, bits >> 1 & 1, bits & 1
        done = None
        if tck and not self.pins["tck"]:
            enable = int(dut.o_tdo_en.value)
            expected = int(self.tracker.state in tapmodel.SHIFT_STATES)
            if enable != expected:
                self.error(f"o_tdo_en {enable} in {self.tracker.state}")
            done = self.tracker.rising(tms, tdi, int(dut.o_tdo.value))
        for name, value in (("tck", tck), ("tms", tms), ("tdi", tdi)):
            if self.pins[name] != value:
                getattr(dut, f"i_{name}").value = value
                self.pins[name] = value
        if done is not None and self.on_update is not None:
            await self.on_update(done)
        await Timer(self.half_period(), "ns")

    async def _reset(self, bits):
        trst, srst = bits >> 1 & 1, bits & 1
        if srst:
            self.error("SRST asserted, but the adapter is configured with TRST only")
        self.dut.i_trst_n.value = 0 if trst else 1
        if trst:
            self.tracker.trst()
        await Timer(self.half_period(), "ns")
