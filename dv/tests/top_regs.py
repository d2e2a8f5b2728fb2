import logging
from dataclasses import replace

import cocotb

from env import offline
from env.bench import Bench
from env.scenario import MbistEntry, Scenario
from env.scoreboard import compare
from model import image
from model import records as rec

CYCLE_NS = 2.5
KEY_FAULT = 1 << rec.FAULT_KEY_SEQUENCE
PARITY_FAULT = 1 << rec.FAULT_PARITY
INJECTED_REC = 1 << 30
INJECTED_UNREC = 1 << 31
log = logging.getLogger("cocotb.top")


class Problems(list):
    def expect(self, condition, message):
        if not condition:
            self.append(message)


def quiet_scenario():
    scenario = Scenario(rec.DEFAULT_BUILD, bypass=1)
    scenario.add(MbistEntry(2, last_macro=0, address_bits=2, column_bits=0, offline=True))
    scenario.fuse_codes = (3, 99, 5)
    scenario.fuse_words = [image.fuse_word(33, rows=[1]), image.corrupt_fuse_crc(image.fuse_word(40, columns=[2]))]
    return scenario


async def locked(bench):
    return await bench.apb.read(rec.REG_LOCK) & 1


async def key_faults(bench):
    """Whether the key-sequence source is set. The source is cleared afterwards, which needs
    an unlocked block, so a locked block is unlocked for the clear and locked again."""
    status = await bench.apb.fault_status()
    if status & KEY_FAULT:
        was_locked = await locked(bench)
        if was_locked:
            await bench.apb.write(rec.REG_KEY, rec.KEY_FIRST)
            await bench.apb.write(rec.REG_KEY, rec.KEY_SECOND)
        await bench.apb.write(rec.REG_FAULT_STATUS, KEY_FAULT)
        if was_locked:
            await bench.apb.lock()
    return bool(status & KEY_FAULT)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def registers_and_key_sequence(dut):
    bench = Bench(dut, seed=41)
    bench.unmeasured_counter_clocks()
    scenario = quiet_scenario()
    scenario.configure(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 5_000)
    problems = Problems()
    apb = bench.apb

    # reset values
    boot = scenario.boot()
    resets = dict(rec.REGISTER_RESET)
    resets[rec.REG_BOOT_STATUS] = boot.boot_status()
    resets[rec.REG_SESSION_STATUS] = rec.SESSION_IDLE
    resets[rec.REG_FAULT_STATUS] = 1 << rec.FAULT_FUSE_CRC
    resets[rec.REG_FUSE_STATUS] = rec.FUSE_STATUS_LAYOUT.pack(done=1, corrupt=1)
    resets[rec.REG_TRIM_STATUS] = scenario.fuse_trim
    resets[rec.REG_BUILD] = rec.DEFAULT_BUILD.build_register()
    del resets[rec.REG_EVENT_STATUS]
    for address in rec.WRITE_ONLY_REGISTERS:
        resets[address] = 0
    for address, value in sorted(resets.items()):
        seen = await apb.read(address)
        problems.expect(seen == value, f"register {address:#05x} reads {seen:#x}, expected {value:#x}")
    problems.expect(bench.lines.level("o_fault_rec") == 1, "o_fault_rec low with the corrupt fuse word source set")
    await apb.unlock()
    await apb.write(rec.REG_FAULT_STATUS, 1 << rec.FAULT_FUSE_CRC)
    await apb.lock()

    # unmapped and unaligned
    for address in (0x090, 0x0F0, 0x400, 0xFFC, 0x002, 0x019, 0x08A):
        data = await apb.read(address, error=True)
        problems.expect(data == 0, f"read of {address:#x}: data {data:#x}")
        await apb.write(address, 0xFFFFFFFF, error=True)

    # writes while locked change nothing
    for address in (rec.REG_BUDGET, rec.REG_FAULT_CLASS0, rec.REG_FAULT_CLASS1, rec.REG_FAULT_IRQ_EN,
                    rec.REG_RQ_THRESHOLD, rec.REG_FUSE_CTRL, rec.REG_DUMP_LIMIT, rec.REG_DUMP_TIMEOUT):
        before = await apb.read(address)
        await apb.write(address, before ^ 0x3, error=True)
        problems.expect(await apb.read(address) == before, f"register {address:#x} changed while locked")
    await apb.write(rec.REG_FAULT_INJECT, 1, error=True)
    problems.expect(await apb.fault_status() == 0, "FAULT_INJECT took effect while locked")
    await apb.write(rec.REG_LOCK, 1, error=False)
    problems.expect(await locked(bench) == 1, "LOCK cleared by writing 1 while locked")

    # key sequences
    await apb.write(rec.REG_KEY, 0x1234)
    problems.expect(await key_faults(bench), "a wrong first key raised no key-sequence fault")

    await apb.write(rec.REG_KEY, rec.KEY_FIRST)
    await apb.read(rec.REG_ID)
    await apb.write(rec.REG_KEY, rec.KEY_SECOND)
    problems.expect(await locked(bench) == 0, "key sequence with a read between the writes did not unlock")
    problems.expect(not await key_faults(bench), "a correct key sequence raised the key-sequence fault")
    await apb.lock()
    problems.expect(await locked(bench) == 1, "writing 1 to LOCK did not lock")

    await apb.write(rec.REG_KEY, rec.KEY_FIRST)
    budget = await apb.read(rec.REG_BUDGET)
    await apb.write(rec.REG_BUDGET, 0x55, error=True)
    problems.expect(await apb.read(rec.REG_BUDGET) == budget, "a write between the keys changed BUDGET while locked")
    await apb.write(rec.REG_KEY, rec.KEY_SECOND)
    problems.expect(await locked(bench) == 1, "a write between the two keys did not restart the sequence")
    problems.expect(await key_faults(bench), "a write between the two keys raised no key-sequence fault")

    await apb.write(rec.REG_KEY, rec.KEY_FIRST)
    await apb.write(rec.REG_KEY, rec.KEY_FIRST)
    await apb.write(rec.REG_KEY, rec.KEY_SECOND)
    problems.expect(await locked(bench) == 1, "the first key written twice armed the sequence again")
    problems.expect(await key_faults(bench), "the first key written twice raised no key-sequence fault")

    await apb.write(rec.REG_KEY, rec.KEY_FIRST, error=False, strobe=0x7)
    await apb.write(rec.REG_KEY, rec.KEY_SECOND)
    problems.expect(await locked(bench) == 1, "a partial-strobe first key armed the sequence")
    problems.expect(await key_faults(bench), "a partial-strobe key raised no key-sequence fault")

    await apb.write(rec.REG_KEY, rec.KEY_FIRST)
    await apb.write(rec.REG_KEY, rec.KEY_SECOND)
    problems.expect(await locked(bench) == 0, "key sequence after the errors did not unlock")
    await apb.write(rec.REG_KEY, 0xBAD)
    problems.expect(await locked(bench) == 0, "a wrong key locked the block while unlocked")
    problems.expect(await key_faults(bench), "a wrong key while unlocked raised no key-sequence fault")

    # unlocked: writes, strobes, write-only registers
    await apb.write(rec.REG_BUDGET, 0x123, error=False)
    problems.expect(await apb.read(rec.REG_BUDGET) == 0x123, "BUDGET write not taken")
    await apb.write(rec.REG_BUDGET, 0x456, error=True, strobe=0x3)
    problems.expect(await apb.read(rec.REG_BUDGET) == 0x123, "a partial-strobe write changed BUDGET")
    await apb.write(rec.REG_RQ_THRESHOLD, 5, error=False)
    problems.expect(await apb.read(rec.REG_RQ_THRESHOLD) == 5, "RQ_THRESHOLD write not taken")
    await apb.write(rec.REG_SESSION_CTRL, 3, error=False)
    problems.expect(await apb.session_state() == rec.SESSION_IDLE, "SESSION_CTRL without start changed the state")
    await apb.write(rec.REG_RQ_POP, 1, error=True)
    for address in rec.WRITE_ONLY_REGISTERS:
        problems.expect(await apb.read(address) == 0, f"write-only register {address:#x} does not read 0")

    # fault fields of all eighteen sources
    sources = (1 << rec.NUM_FAULT_SOURCES) - 1
    for address, stored in ((rec.REG_FAULT_CLASS1, 0xF), (rec.REG_FAULT_IRQ_EN, sources | 3 << 29)):
        before = await apb.read(address)
        await apb.write(address, 0xFFFFFFFF)
        seen = await apb.read(address)
        problems.expect(seen == stored, f"register {address:#x} reads {seen:#x} after writing ones, expected {stored:#x}")
        await apb.write(address, before)

    # dump registers: alignment, buffer end, limit, timeout and pointer rules
    dump_writes = (
        (rec.REG_DUMP_BASE, 0x1040, True),
        (rec.REG_DUMP_SIZE, 0x1001, True),
        (rec.REG_DUMP_BASE, 0xFFFF_0000, False),
        (rec.REG_DUMP_SIZE, 0x0001_0080, True),
        (rec.REG_DUMP_SIZE, 0x0001_0000, False),
        (rec.REG_DUMP_BASE, 0xFFFF_0080, True),
        (rec.REG_DUMP_LIMIT, rec.MAX_DUMP_LIMIT + 1, True),
        (rec.REG_DUMP_LIMIT, rec.MAX_DUMP_LIMIT, False),
        (rec.REG_DUMP_TIMEOUT, 0x1_0000, True),
        (rec.REG_DUMP_TIMEOUT, 0xFFFF, False),
        (rec.REG_DUMP_PTR, 0x80, True),
        (rec.REG_DUMP_PTR, 0, False),
    )
    values = {rec.REG_DUMP_PTR: 0}
    for address, value, error in dump_writes:
        await apb.write(address, value, error=error)
        if not error:
            values[address] = value
        seen = await apb.read(address)
        want = values.get(address, rec.REGISTER_RESET[address])
        problems.expect(seen == want, f"dump register {address:#x} reads {seen:#x} after {value:#x}, expected {want:#x}")
    problems.expect(await apb.read(rec.REG_DUMP_STATUS) == 0, "DUMP_STATUS not 0 without a dump")
    for address in (rec.REG_DUMP_BASE, rec.REG_DUMP_SIZE, rec.REG_DUMP_LIMIT, rec.REG_DUMP_TIMEOUT):
        await apb.write(address, rec.REGISTER_RESET[address])

    await apb.write(rec.REG_RQ_THRESHOLD, 0)
    await apb.write(rec.REG_BUDGET, 0xFFF)
    problems.expect(await apb.fault_status() == 0, "unexpected fault sources after the register checks")
    offline.conclude(bench, problems)


async def pready_cycle(bench, count):
    """Cycle of o_pready of the transfer recorded at position count (setup cycle plus two)."""
    return bench.apb.transfers[count].cycle + 2


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def fault_classes_injection_and_parity(dut):
    bench = Bench(dut, seed=42)
    bench.unmeasured_counter_clocks()
    scenario = quiet_scenario()
    scenario.fuse_words = []
    scenario.configure(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await offline.wait_boot(bench, 20_000)
    problems = Problems()
    apb = bench.apb
    lines = bench.lines
    await apb.unlock()

    # injected bits drive the lines directly
    count = len(apb.transfers)
    await apb.write(rec.REG_FAULT_INJECT, 1)
    ready = await pready_cycle(bench, count)
    await bench.cycles(4)
    problems.expect(await apb.fault_status() == INJECTED_REC, "FAULT_INJECT[0] did not set the injected recoverable bit")
    rises = [cycle for cycle, value in lines.changes["o_fault_rec"] if value]
    problems.expect(rises and 1 <= rises[-1] - ready <= 3, f"o_fault_rec rose at {rises}, o_pready at {ready}")
    problems.expect(lines.level("o_fault_unrec") == 0, "o_fault_unrec high for an injected recoverable fault")
    await apb.write(rec.REG_FAULT_STATUS, INJECTED_REC)
    await bench.cycles(4)
    problems.expect(lines.level("o_fault_rec") == 0, "o_fault_rec high after the injected bit was cleared")
    await apb.write(rec.REG_FAULT_INJECT, 2)
    await bench.cycles(4)
    problems.expect(await apb.fault_status() == INJECTED_UNREC, "FAULT_INJECT[1] did not set the injected unrecoverable bit")
    problems.expect((lines.level("o_fault_rec"), lines.level("o_fault_unrec")) == (0, 1), "lines for an injected unrecoverable fault")
    await apb.write(rec.REG_FAULT_STATUS, INJECTED_UNREC)
    await bench.cycles(4)
    problems.expect(lines.level("o_fault_unrec") == 0, "o_fault_unrec high after the injected bit was cleared")

    # the key-sequence source under each class
    class0 = await apb.read(rec.REG_FAULT_CLASS0)
    for fault_class, line in ((0, None), (1, "o_fault_rec"), (2, "o_fault_unrec"), (3, None)):
        value = (class0 & ~(3 << 28)) | fault_class << 28
        await apb.write(rec.REG_FAULT_CLASS0, value)
        problems.expect(await apb.read(rec.REG_FAULT_CLASS0) == value, f"FAULT_CLASS0 write {value:#x} not taken")
        await apb.write(rec.REG_KEY, 0x77)
        await bench.cycles(4)
        problems.expect(await apb.fault_status() == KEY_FAULT, f"class {fault_class}: key-sequence source not sticky")
        levels = (lines.level("o_fault_rec"), lines.level("o_fault_unrec"))
        want = (int(line == "o_fault_rec"), int(line == "o_fault_unrec"))
        problems.expect(levels == want, f"class {fault_class}: fault lines {levels}, expected {want}")
        await apb.write(rec.REG_FAULT_STATUS, KEY_FAULT)
        await bench.cycles(4)
    await apb.write(rec.REG_FAULT_CLASS0, class0)

    # interrupt per source
    await apb.write(rec.REG_FAULT_IRQ_EN, KEY_FAULT)
    await apb.write(rec.REG_KEY, 0x77)
    await bench.cycles(4)
    problems.expect(lines.level("o_irq") == 1, "o_irq low with an enabled sticky source")
    await apb.write(rec.REG_FAULT_STATUS, KEY_FAULT)
    await bench.cycles(4)
    problems.expect(lines.level("o_irq") == 0, "o_irq high after the enabled source was cleared")
    await apb.write(rec.REG_FAULT_IRQ_EN, INJECTED_REC)
    await apb.write(rec.REG_FAULT_INJECT, 1)
    await bench.cycles(4)
    problems.expect(lines.level("o_irq") == 0, "o_irq high for a bit outside the source enables")
    await apb.write(rec.REG_FAULT_STATUS, INJECTED_REC)
    await apb.write(rec.REG_FAULT_IRQ_EN, 0)

    # parity is unrecoverable whatever its class, and a write recomputes it
    await apb.write(rec.REG_FAULT_CLASS0, (class0 & ~(3 << 30)) | 1 << 30)
    lines.clear()
    count = len(apb.transfers)
    await apb.write(rec.REG_PARITY_INJECT, 1)
    ready = await pready_cycle(bench, count)
    await bench.cycles(6)
    problems.expect(await apb.fault_status() & PARITY_FAULT, "PARITY_INJECT raised no parity fault")
    rises = [cycle for cycle, value in lines.changes["o_fault_unrec"] if value]
    problems.expect(rises and 3 <= rises[0] - ready <= 5, f"o_fault_unrec rose at {rises}, o_pready of PARITY_INJECT at {ready}")
    problems.expect(lines.level("o_fault_rec") == 0, "parity fault drove o_fault_rec with class 1")
    await apb.write(rec.REG_FAULT_CLASS0, class0)
    await apb.write(rec.REG_FAULT_STATUS, PARITY_FAULT)
    await bench.cycles(6)
    problems.expect(await apb.fault_status() == 0, "parity fault set again after a write recomputed the parity")
    problems.expect(lines.level("o_fault_unrec") == 0, "o_fault_unrec high after the parity fault was cleared")
    offline.conclude(bench, problems)


def queue_scenario():
    scenario = Scenario(rec.DEFAULT_BUILD, budget=0x10)
    for index in range(60):
        scenario.add(MbistEntry(index % 16, last_macro=0, address_bits=1, column_bits=0, memory_seed=7))
    scenario.add(MbistEntry(9, last_macro=0, address_bits=1, column_bits=0, memory_seed=7, weight=0x20))
    for _ in range(8):
        scenario.add(MbistEntry(6, last_macro=0, address_bits=1, column_bits=0, memory_seed=7, offline=False, online=True))
    return scenario


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def queue_full_online_session(dut):
    """61 off-line records are left in the queue; an on-line session of eight tests fills it,
    waits while no reservation is free and resumes as records are popped (DR-8)."""
    bench = Bench(dut, seed=43)
    bench.unmeasured_counter_clocks()
    scenario = queue_scenario()
    await offline.start(bench, scenario, irq=0)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    problems = Problems()
    apb = bench.apb
    level = rec.RQ_STATUS_LAYOUT.unpack(await apb.read(rec.REG_RQ_STATUS))
    problems.expect(level == {"level": 61, "empty": 0, "full": 0, "sequence": 0},
                    f"RQ_STATUS after the off-line session {level}")

    # tagged pop: a wrong number and a repeated number are refused and remove nothing
    await apb.write(rec.REG_RQ_POP, 1, error=True)
    head = await apb.record_words()
    await apb.write(rec.REG_RQ_POP, 0xFFFFFF00, error=False)
    await apb.write(rec.REG_RQ_POP, 0, error=True)
    second = rec.ResultRecord.unpack(sum(value << (32 * i) for i, value in enumerate(await apb.record_words())))
    level = rec.RQ_STATUS_LAYOUT.unpack(await apb.read(rec.REG_RQ_STATUS))
    problems.expect(level == {"level": 60, "empty": 0, "full": 0, "sequence": 1},
                    f"RQ_STATUS after one tagged pop and two refused {level}")
    first = rec.ResultRecord.unpack(sum(value << (32 * i) for i, value in enumerate(head)))
    problems.expect(first.entry != second.entry, f"record of entry {first.entry} still at the head after its pop")

    await apb.write(rec.REG_RQ_THRESHOLD, 63)
    await apb.write(rec.REG_FAULT_IRQ_EN, 1 << 30)
    bench.online_mask = 1 << 6
    await apb.write(rec.REG_SESSION_CTRL, 6 | 1 << 8)
    await bench.until(lambda: bench.memory.reads[6] > 0, 5_000, "on-line test start")
    for _ in range(40):
        status = rec.RQ_STATUS_LAYOUT.unpack(await apb.read(rec.REG_RQ_STATUS))
        if status["full"]:
            break
        await bench.cycles(100)
    problems.expect(status == {"level": 64, "empty": 0, "full": 1, "sequence": 1},
                    f"RQ_STATUS while the session waits {status}")
    problems.expect(bench.lines.level("o_irq") == 1, "queue alert interrupt low at a level above the threshold")
    reads = bench.memory.reads[6]
    await bench.cycles(2_000)
    problems.expect(bench.memory.reads[6] == reads, "an on-line test started with the queue full")
    problems.expect(await apb.session_state() == rec.SESSION_ONLINE, "the on-line session did not wait on the full queue")

    records = [first]
    for _ in range(200):
        record = await apb.pop()
        if record is None:
            if await apb.session_state() == rec.SESSION_IDLE:
                break
            await bench.cycles(100)
            continue
        records.append(record)
    bench.online_mask = 0
    problems.expect(bench.lines.level("o_irq") == 0, "queue alert interrupt high with the queue drained")

    expected = scenario.expected(bench)
    expected[60] = rec.ResultRecord(60, rec.KIND_MBIST, 9, rec.STATUS_SKIPPED, 0, rec.CAUSE_OVER_BUDGET, 0, 0)
    for index in range(61, 69):
        expected[index] = replace(scenario.entries[index].expect(index, scenario), online=1)
    problems += compare(records, expected)
    log.info("%d records drained", len(records))
    offline.conclude(bench, problems)
