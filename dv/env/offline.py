from model import records as rec

from .scoreboard import compare

SESSION_DONE_IRQ = 1 << 29
POLL_CYCLES = 200

STATUS_SOURCES = {
    (rec.KIND_LBIST, rec.STATUS_FAIL): rec.FAULT_LBIST_FAIL,
    (rec.KIND_LBIST, rec.STATUS_TIMEOUT): rec.FAULT_LBIST_TIMEOUT,
    (rec.KIND_MBIST, rec.STATUS_FAIL): rec.FAULT_MBIST_FAIL,
    (rec.KIND_MBIST, rec.STATUS_TIMEOUT): rec.FAULT_MBIST_TIMEOUT,
    (rec.KIND_TRIM, rec.STATUS_FAIL): rec.FAULT_OSC_FAIL,
    (rec.KIND_TRIM, rec.STATUS_TIMEOUT): rec.FAULT_OSC_TIMEOUT,
    (rec.KIND_TRACE, rec.STATUS_FAIL): rec.FAULT_OSC_FAIL,
    (rec.KIND_TRACE, rec.STATUS_TIMEOUT): rec.FAULT_OSC_TIMEOUT,
}


def record_sources(records):
    """Fault sources that the pushed records raise."""
    sources = 0
    for record in records:
        source = STATUS_SOURCES.get((record.kind, record.status))
        if source is not None:
            sources |= 1 << source
    return sources


def failing_partitions(records):
    mask = 0
    for record in records:
        if record.kind in (rec.KIND_LBIST, rec.KIND_MBIST) and record.status in (rec.STATUS_FAIL, rec.STATUS_TIMEOUT):
            mask |= 1 << record.target
    return mask


def tested_partitions(records):
    mask = 0
    for record in records:
        if record.kind in (rec.KIND_LBIST, rec.KIND_MBIST) and record.runs:
            mask |= 1 << record.target
    return mask


def global_reset_expected(policy, records):
    tested = tested_partitions(records)
    failed = failing_partitions(records)
    for partition in range(rec.NUM_PARTITIONS):
        code = (policy >> (2 * partition)) & 3
        if tested >> partition & 1 and (code == rec.POLICY_ALWAYS or (code == rec.POLICY_ON_FAIL and failed >> partition & 1)):
            return True
    return False


async def start(bench, scenario, fuse_program=False, irq=SESSION_DONE_IRQ, data=None):
    """Power on with the scenario's image (or data) and fuses, then unlock and enable the
    interrupt while the boot runs."""
    scenario.configure(bench, data)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await bench.apb.unlock()
    if irq:
        await bench.apb.write(rec.REG_FAULT_IRQ_EN, irq)
    if fuse_program:
        await bench.apb.write(rec.REG_FUSE_CTRL, 1)


async def wait_boot(bench, limit):
    for _ in range(0, limit, POLL_CYCLES):
        status = await bench.apb.boot_status()
        if status["done"]:
            return status
        await bench.cycles(POLL_CYCLES)
    raise AssertionError(f"boot not done within {limit} cycles")


async def wait_idle(bench, limit):
    """Wait for the session state to reach idle; returns the cycle it was seen."""
    for _ in range(0, limit, POLL_CYCLES):
        if await bench.apb.session_state() == rec.SESSION_IDLE:
            return bench.cycle
        await bench.cycles(POLL_CYCLES)
    raise AssertionError(f"session not idle within {limit} cycles")


async def finish_session(bench, scenario, expected, checks=None, boot=None, extra_sources=0, stuck=0):
    """Checks after an off-line session: boot status, records, fault status and lines,
    interrupt, partition release and the global reset request. The partitions of stuck capture
    channels stay in reset with their clamps on. Every check runs; the records and the list of
    problems are returned."""
    dut = bench.dut
    problems = []

    def expect(condition, message):
        if not condition:
            problems.append(message)

    boot = boot or scenario.boot()
    status = await bench.apb.read(rec.REG_BOOT_STATUS)
    expect(status == boot.boot_status(), f"BOOT_STATUS {status:#x}, model {boot.boot_status():#x}")

    # release and global reset after the session
    await bench.cycles(rec.GLOBAL_RESET_CYCLES + 16)
    resets = dut.o_part_rst_req.value.to_unsigned()
    clamps = dut.o_clamp.value.to_unsigned()
    expect(resets == stuck, f"partitions {resets:#06x} in reset after the session, expected {stuck:#06x}")
    expect(clamps == stuck, f"clamps {clamps:#06x} on after the session, expected {stuck:#06x}")

    records = await bench.apb.drain()
    problems += compare(records, expected, checks)

    policy = boot.config["reset_policy"] if boot.valid else 0
    pulses = bench.lines.pulses("o_global_rst_req")
    if global_reset_expected(policy, records):
        expect([width for _, width in pulses] == [rec.GLOBAL_RESET_CYCLES], f"global reset pulses {pulses}")
    else:
        expect(not pulses, f"global reset pulses {pulses} without a policy asking for one")

    sources = record_sources(records) | boot.fault_sources() | extra_sources
    fault_status = await bench.apb.fault_status()
    expect(fault_status == sources, f"FAULT_STATUS {fault_status:#x}, expected {sources:#x}")
    await bench.cycles(4)
    expect(bench.lines.level("o_fault_rec") == int(bool(sources)), "o_fault_rec does not follow the sticky sources")
    expect(bench.lines.level("o_fault_unrec") == 0, "o_fault_unrec high without an unrecoverable source")

    # session-done event and its interrupt
    expect(await bench.apb.read(rec.REG_EVENT_STATUS) == 1, "session-done event not set")
    expect(bench.lines.level("o_irq") == 1, "o_irq low with the session-done event enabled and set")
    await bench.apb.write(rec.REG_EVENT_STATUS, 1)
    await bench.cycles(4)
    expect(bench.lines.level("o_irq") == 0, "o_irq high after the session-done event was cleared")
    if fault_status:
        await bench.apb.write(rec.REG_FAULT_STATUS, fault_status)
        await bench.cycles(4)
        expect(await bench.apb.fault_status() == 0, "FAULT_STATUS not cleared by writing ones")
        expect(bench.lines.level("o_fault_rec") == 0, "o_fault_rec high after the sources were cleared")

    return records, problems


def conclude(bench, problems):
    problems = list(problems) + bench.errors[:10]
    assert not problems, "problems found:\n  " + "\n  ".join(problems)
