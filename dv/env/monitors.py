import logging

from cocotb.triggers import FallingEdge, First, ValueChange

from model import image, lbist
from model import records as rec

from .scan import bits

CHAIN_MASK = (1 << rec.NUM_CHAINS) - 1
# cycles a partition may go on with scan activity after its quiesce acknowledge falls (synchronizer and abort)
QUIESCE_GRACE = 8
# the trim outputs follow i_fuse_trim for a few cycles after reset
SETTLE_CYCLES = 8

STATUS_RUNS = {
    rec.STATUS_PASS: (1,),
    rec.STATUS_RETRIED: (2,),
    rec.STATUS_FAIL: (1, 2),
    rec.STATUS_TIMEOUT: (1, 2),
    rec.STATUS_SKIPPED: (0, 1, 2),
}

WATCHED = ("o_scan_en", "o_cap_req", "o_mem_test", "o_quiesce_req", "i_quiesce_ack", "o_clamp",
           "o_trim_coarse", "o_trim_fine", "o_trim_temp")


class Session:
    """Entries of one session and the records popped for it."""

    def __init__(self, online, target, entries, started):
        self.online = online
        self.target = target
        self.entries = list(entries)
        self.started = started
        self.records = {}
        self.unknown = 0
        self.checked = False
        self.lbist_runs = {}
        self.reported = set()

    def name(self):
        if not self.online:
            return "off-line session"
        return f"on-line session of target {self.target}"

    def missing(self):
        return [entry for entry in self.entries if entry not in self.records]


class Run:
    """A run seen at the ports, from its first activity to its last."""

    def __init__(self, kind, target, entry, start):
        self.kind = kind
        self.target = target
        self.entry = entry
        self.start = start
        self.end = start


class PortMonitors:
    """Checks at the ports that hold in every top-level test: running power weights within
    BUDGET, LBIST of a partition apart from MBIST of its group, one record per scheduled entry
    with at most two runs, and on-line scan activity only inside an acknowledged, clamped window.

    The running tests are told apart by their port activity. An LBIST run is named by the scan-in
    word of its first shift, which is the phase-shifted seed, and an MBIST by its group, at the
    lowest weight the session gives that group. A trim is counted only in the cycles its trial
    codes change, and a trace, which shows nothing at these ports, not at all."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.log = logging.getLogger("cocotb.monitors")
        self.handles = [getattr(self.dut, name) for name in WATCHED]
        self.boot = None
        self.schedule = []
        self.budget = rec.REGISTER_RESET[rec.REG_BUDGET]
        self.sessions = []
        self.record_index = 0
        self.transfer_index = 0
        self.words = {}
        self.sequence = 0
        self.head_seen = False
        self.last_start = -1
        self.last_idle = -1
        self.released_at = None
        self.first_words = {}
        self._clear_ports()
        self.over_budget = False
        self.overlap = 0
        self.highest = 0
        self.runs = []
        self.checked = 0

    def _clear_ports(self):
        count = rec.NUM_PARTITIONS
        self.previous = dict.fromkeys(WATCHED, 0)
        self.pending = 0
        self.captured = 0
        self.after_loss = 0
        self.lbist_entry = [None] * count
        self.lbist_run = [None] * count
        self.mbist_run = [None] * rec.NUM_GROUPS
        self.scan_rise = [0] * count
        self.ack_fall = [None] * count
        self.overlap = 0

    def start(self):
        self.bench.start_task(self._watch_reset())
        self.bench.start_task(self._watch_ports())
        self.bench.start_task(self._watch_bus())

    def error(self, message):
        self.bench.error(f"monitor: {message}")

    @property
    def session(self):
        return self.sessions[-1] if self.sessions else None

    # boot and sessions
    async def _watch_reset(self):
        handle = self.dut.i_rst_n
        while True:
            await ValueChange(handle)
            if int(handle.value):
                self._load_boot()
            else:
                self._cold_reset()

    def _cold_reset(self):
        self.sessions = []
        self.record_index = 0
        self.last_idle = -1
        self.words = {}
        self.sequence = 0
        self.head_seen = False
        self.released_at = None
        self._clear_ports()
        self.transfer_index = len(self.bench.apb.transfers)

    def _load_boot(self):
        self.released_at = self.bench.cycle
        self.boot = image.boot(self.bench.flash.image, self.bench.build)
        self._use_schedule(self.boot.schedule)
        self.budget = self.boot.config["budget"] if self.boot.valid else rec.REGISTER_RESET[rec.REG_BUDGET]
        self.sessions = [Session(0, None, self.boot.offline_entries(), self.bench.cycle)]
        self.record_index = 0

    def _use_schedule(self, schedule):
        self.schedule = [rec.unpack_desc(desc) for desc in schedule]
        self.first_words = {}
        for index, fields in enumerate(self.schedule):
            if fields["kind"] == rec.KIND_LBIST:
                self.first_words[index] = lbist.phase_shift(fields["seed"])

    def _boot_status(self, value):
        status = rec.BOOT_STATUS_LAYOUT.unpack(value)
        if not status["done"] or self.boot is None:
            return
        if status["fallback"] and self.boot.valid:
            # an AXI error or the boot watchdog, which the image alone does not show
            self.boot = image.BootResult(cause=status["cause"], schedule=image.builtin_schedule(self.bench.build),
                                         config=dict(image.RESET_CONFIG))
            self._use_schedule(self.boot.schedule)
            self.budget = rec.REGISTER_RESET[rec.REG_BUDGET]
            offline = self.sessions[0] if self.sessions and not self.sessions[0].online else None
            if offline is not None and not offline.records:
                offline.entries = self.boot.offline_entries()
        elif not status["fallback"] and self.boot.fallback:
            self.error(f"BOOT_STATUS {value:#x} reports a valid schedule, the flash image fails with cause {self.boot.cause}")

    def _entries_of(self, kind, target):
        session = self.session
        if session is None:
            return []
        return [index for index in session.entries
                if self.schedule[index]["kind"] == kind and self.schedule[index]["target"] == target]

    # port activity
    async def _watch_ports(self):
        dut = self.dut
        while True:
            triggers = [ValueChange(handle) for handle in self.handles]
            if self.pending or self.after_loss:
                triggers.append(ValueChange(dut.o_shift))
            await First(*triggers)
            await FallingEdge(dut.i_clk)
            if self.bench.core_in_reset:
                self._clear_ports()
                continue
            self._evaluate()

    def _evaluate(self):
        dut = self.dut
        now = self.bench.cycle
        values = {name: handle.value.to_unsigned() for name, handle in zip(WATCHED, self.handles)}
        previous = self.previous
        scan_en = values["o_scan_en"]
        cap_req = values["o_cap_req"]
        quiesce = values["o_quiesce_req"]
        ack = values["i_quiesce_ack"]
        clamp = values["o_clamp"]
        mem_test = values["o_mem_test"]
        scan_rise = scan_en & ~previous["o_scan_en"]
        scan_fall = previous["o_scan_en"] & ~scan_en
        cap_rise = cap_req & ~previous["o_cap_req"]
        ack_fall = previous["i_quiesce_ack"] & ~ack

        for partition in bits(ack_fall):
            self.ack_fall[partition] = now
        self.after_loss |= ack_fall & quiesce & scan_en
        self.after_loss &= scan_en
        for partition in bits(scan_rise):
            self.scan_rise[partition] = now
        self.pending = (self.pending | scan_rise) & scan_en

        shift = dut.o_shift.value.to_unsigned() if self.pending or self.after_loss else 0
        self._quiesce(now, scan_rise | cap_rise | (shift & self.after_loss), quiesce, ack, clamp)
        if shift & self.pending:
            self._identify(shift & self.pending)
        # a launch-on-shift first pattern of one bit requests its capture before any strobe,
        # with the first scan-in word as its launch word
        if cap_rise & self.pending:
            self._identify(cap_rise & self.pending)
        self.captured = (self.captured & ~scan_fall) | cap_rise

        overlap = (scan_en | cap_req) & mem_test
        if overlap & ~self.overlap:
            self.error(f"LBIST activity on partitions {overlap & ~self.overlap:#06x} while MBIST runs in their groups")
        self.overlap = overlap

        self._log_runs(now, scan_en | cap_req, mem_test & ~previous["o_mem_test"], previous["o_mem_test"] & ~mem_test)

        codes = (values["o_trim_coarse"], values["o_trim_fine"], values["o_trim_temp"])
        old_codes = (previous["o_trim_coarse"], previous["o_trim_fine"], previous["o_trim_temp"])
        trimming = codes != old_codes and self.released_at is not None and now - self.released_at > SETTLE_CYCLES
        self._weights((scan_en | cap_req) & ~self.pending, mem_test, trimming)
        self.previous = values

    def _quiesce(self, now, starts, quiesce, ack, clamp):
        """New scan activity inside an on-line window needs the acknowledge up and the clamps on."""
        for partition in bits(starts & quiesce):
            if not clamp >> partition & 1:
                self.error(f"partition {partition}: on-line scan activity with the clamps off")
            if ack >> partition & 1:
                continue
            fell = self.ack_fall[partition]
            if fell is None or now - fell > QUIESCE_GRACE:
                self.error(f"partition {partition}: on-line scan activity without the quiesce acknowledge"
                           f" (acknowledge low since cycle {fell})")
                self.after_loss &= ~(1 << partition)

    def _identify(self, partitions):
        session = self.session
        scan_in = self.dut.o_scan_in.value.to_unsigned()
        for partition in bits(partitions):
            word = (scan_in >> (rec.NUM_CHAINS * partition)) & CHAIN_MASK
            matches = [index for index in self._entries_of(rec.KIND_LBIST, partition) if self.first_words[index] == word]
            if matches:
                lightest = min(matches, key=lambda index: self.schedule[index]["weight"])
                self.lbist_entry[partition] = lightest
                self.lbist_run[partition] = Run(rec.KIND_LBIST, partition, lightest, self.bench.cycle)
                self.runs.append(self.lbist_run[partition])
                key = (partition, word)
                runs = session.lbist_runs.get(key, 0) + 1
                session.lbist_runs[key] = runs
                if runs > 2 * len(matches):
                    self.error(f"partition {partition}: run {runs} of LBIST entries {matches} in the {session.name()}")
            elif not self.captured >> partition & 1 or self.lbist_entry[partition] is None:
                self.error(f"partition {partition}: first scan-in word {word:#x} matches no LBIST entry of the "
                           f"{session.name() if session else 'boot'}")
                self.lbist_entry[partition] = None
        self.pending &= ~partitions
        self.captured &= ~partitions

    def _log_runs(self, now, scanning, mem_rise, mem_fall):
        for partition in bits(scanning):
            run = self.lbist_run[partition]
            if run is not None:
                run.end = now
        for group in bits(mem_rise):
            candidates = self._entries_of(rec.KIND_MBIST, group)
            entry = min(candidates, key=lambda index: self.schedule[index]["weight"]) if candidates else None
            self.mbist_run[group] = Run(rec.KIND_MBIST, group, entry, now)
            self.runs.append(self.mbist_run[group])
        for group in bits(mem_fall):
            if self.mbist_run[group] is not None:
                self.mbist_run[group].end = now
                self.mbist_run[group] = None

    def _weights(self, scanning, mem_test, trimming):
        session = self.session
        if session is None:
            return
        running = []
        for partition in bits(scanning):
            index = self.lbist_entry[partition]
            if index is not None:
                running.append((index, self.schedule[index]["weight"]))
        for group in bits(mem_test):
            candidates = self._entries_of(rec.KIND_MBIST, group)
            if not candidates:
                if ("mbist", group) not in session.reported:
                    session.reported.add(("mbist", group))
                    self.error(f"group {group} in test mode, but the {session.name()} has no MBIST entry for it")
                continue
            lightest = min(candidates, key=lambda index: self.schedule[index]["weight"])
            running.append((lightest, self.schedule[lightest]["weight"]))
        if trimming:
            trims = [index for index in session.entries if self.schedule[index]["kind"] == rec.KIND_TRIM]
            if trims:
                lightest = min(trims, key=lambda index: self.schedule[index]["weight"])
                running.append((lightest, self.schedule[lightest]["weight"]))
        total = sum(weight for _, weight in running)
        self.highest = max(self.highest, total)
        if total > self.budget and not self.over_budget:
            self.error(f"running weights {total} above BUDGET {self.budget}: entries and weights {running}")
        self.over_budget = total > self.budget

    # register traffic and records
    async def _watch_bus(self):
        handle = self.dut.o_pready
        while True:
            await ValueChange(handle)
            if not int(handle.value):
                self._take_transfers()

    def _take_transfers(self):
        transfers = self.bench.apb.transfers
        while self.transfer_index < len(transfers):
            transfer = transfers[self.transfer_index]
            self.transfer_index += 1
            if transfer.error:
                if transfer.write and transfer.address == rec.REG_RQ_POP:
                    self._refused_pop(transfer)
                continue
            if transfer.write:
                self._write(transfer)
            else:
                self._read(transfer)

    def _write(self, transfer):
        if transfer.strobe != 0xF:
            return
        if transfer.address == rec.REG_BUDGET:
            self.budget = transfer.data & 0xFFF
        elif transfer.address == rec.REG_SESSION_CTRL and transfer.data >> 8 & 1:
            target = transfer.data & 0x1F
            entries = self.boot.online_entries(target) if self.boot is not None else []
            self.sessions.append(Session(1, target, entries, transfer.cycle))
            self.last_start = transfer.cycle
        elif transfer.address == rec.REG_RQ_POP:
            number = rec.RQ_POP_LAYOUT.get(transfer.data, "sequence")
            if number != self.sequence and not self.bench.debugger:
                self.error(f"pop with number {number} taken, head sequence number {self.sequence}")
            self.sequence = (number + 1) % rec.RQ_SEQ_MODULO
            self.head_seen = False
            if len(self.words) == 4:
                word = sum(value << (32 * i) for i, value in self.words.items())
                self._take_record(rec.ResultRecord.unpack(word))
            elif self.record_index < len(self.sessions):
                self.sessions[self.record_index].unknown += 1
            self.words = {}

    def _read(self, transfer):
        address = transfer.address
        if rec.REG_RQ_DATA0 <= address <= rec.REG_RQ_DATA3:
            self.words[(address - rec.REG_RQ_DATA0) // 4] = transfer.read_data
        elif address == rec.REG_BOOT_STATUS:
            self._boot_status(transfer.read_data)
        elif address == rec.REG_SESSION_STATUS:
            if rec.SESSION_STATUS_LAYOUT.get(transfer.read_data, "state") == rec.SESSION_IDLE:
                self.last_idle = transfer.cycle
        elif address == rec.REG_RQ_STATUS:
            empty = rec.RQ_STATUS_LAYOUT.get(transfer.read_data, "empty")
            sequence = rec.RQ_STATUS_LAYOUT.get(transfer.read_data, "sequence")
            if self.bench.debugger:
                self.sequence = sequence
            elif sequence != self.sequence:
                self.error(f"RQ_STATUS head sequence number {sequence}, expected {self.sequence}")
            self.head_seen = not empty
            if empty and self.last_idle > self.last_start:
                self._all_recorded()

    def external_start(self, target):
        """An on-line session started outside APB, by a debugger."""
        entries = self.boot.online_entries(target) if self.boot is not None else []
        self.sessions.append(Session(1, target, entries, self.bench.cycle))
        self.last_start = self.bench.cycle

    def external_pop(self, record=None):
        """A pop made outside APB, by a debugger, with its record when the test read it."""
        self.sequence = (self.sequence + 1) % rec.RQ_SEQ_MODULO
        self.head_seen = False
        if record is not None:
            self._take_record(record)
        elif self.record_index < len(self.sessions):
            self.sessions[self.record_index].unknown += 1

    def _refused_pop(self, transfer):
        # the words read for this pop belong to a record that may be gone
        number = rec.RQ_POP_LAYOUT.get(transfer.data, "sequence")
        if self.head_seen and number == self.sequence and not self.bench.debugger:
            self.error(f"pop with the head sequence number {number} refused while the queue holds records")
        self.words = {}

    def _fits(self, session, record):
        return (record.online == session.online and record.entry in session.entries
                and record.entry not in session.records)

    def _take_record(self, record):
        while self.record_index < len(self.sessions):
            session = self.sessions[self.record_index]
            if self._fits(session, record):
                session.records[record.entry] = record
                self._check_record(session, record)
                return
            later = self.sessions[self.record_index + 1 :]
            if not session.missing() or (later and self._fits(later[0], record)):
                self._close(session)
                self.record_index += 1
                continue
            break
        session = self.sessions[min(self.record_index, len(self.sessions) - 1)] if self.sessions else None
        if session is not None and record.entry in session.records:
            self.error(f"second record for entry {record.entry} in the {session.name()}: {record.describe()}")
        else:
            where = session.name() if session is not None else "reset"
            self.error(f"record for entry {record.entry}, which is not in the {where}: {record.describe()}")

    def _close(self, session):
        if session.checked:
            return
        session.checked = True
        missing = session.missing()
        if len(missing) > session.unknown:
            self.error(f"entries {missing} of the {session.name()} have no record")
        elif missing:
            self.log.info("%s: %d records popped unread, entries %s not checked", session.name(), session.unknown, missing)

    def _all_recorded(self):
        for session in self.sessions[self.record_index :]:
            self._close(session)
        self.record_index = len(self.sessions)

    def _check_record(self, session, record):
        fields = self.schedule[record.entry]
        self.checked += 1
        problems = []
        if record.kind != fields["kind"]:
            problems.append(f"kind {record.kind}, schedule {fields['kind']}")
        target = fields["target"] if fields["kind"] in (rec.KIND_LBIST, rec.KIND_MBIST) else 0
        if record.target != target:
            problems.append(f"target {record.target}, schedule {target}")
        if record.reserved:
            problems.append(f"reserved bits {record.reserved:#x}")
        allowed = STATUS_RUNS.get(record.status)
        if allowed is None:
            problems.append(f"status {record.status}")
        elif record.runs not in allowed:
            problems.append(f"{record.runs} runs with status {rec.STATUS_NAMES[record.status]}")
        repair = fields["kind"] == rec.KIND_MBIST and fields["repair_enable"]
        if record.runs == 2 and not (fields["retry"] or repair):
            problems.append("two runs without a retry flag or repair")
        if record.status == rec.STATUS_SKIPPED and record.runs == 0 and record.detail:
            problems.append(f"detail {record.detail:#x} of a skip without a run")
        for problem in problems:
            self.error(f"entry {record.entry} in the {session.name()}: {problem}: {record.describe()}")

    def finish(self):
        """Checks that need the end of the test: scan activity still running after a quiesce loss."""
        now = self.bench.cycle
        scan_en = self.dut.o_scan_en.value.to_unsigned() if not self.bench.core_in_reset else 0
        quiesce = self.dut.o_quiesce_req.value.to_unsigned() if not self.bench.core_in_reset else 0
        for partition in bits(scan_en & quiesce & ~self.dut.i_quiesce_ack.value.to_unsigned()):
            fell = self.ack_fall[partition]
            if fell is not None and fell >= self.scan_rise[partition] and now - fell > QUIESCE_GRACE:
                self.error(f"partition {partition}: scan enable high {now - fell} cycles after the quiesce "
                           f"acknowledge fell")
        self.log.info("%d runs seen, %d records checked, highest running weight %d", len(self.runs), self.checked,
                      self.highest)
