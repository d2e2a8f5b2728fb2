from dataclasses import replace

from model import records as rec
from model import sched

from . import offline
from .bench import ALL_PARTITIONS, Bench
from .corner_models import FactoryMemoryBank, HeldScanBank
from .offline import POLL_CYCLES, SESSION_DONE_IRQ

WINDOW_PORTS = ("o_part_rst_req", "o_clamp", "o_quiesce_req", "i_quiesce_ack", "o_cap_req", "i_cap_done", "o_scan_en")


def corner_bench(dut, seed):
    """A Bench whose scan and memory models take capture holds and macro factories."""
    bench = Bench(dut, seed=seed)
    bench.scan = HeldScanBank(bench)
    bench.memory = FactoryMemoryBank(bench)
    return bench


async def start(bench, scenario, data=None, fuse_program=False, irq=SESSION_DONE_IRQ):
    """offline.start with a flash image of the test's own."""
    await offline.start(bench, scenario, fuse_program=fuse_program, irq=irq, data=data)


def aborted_record(index, entry, cause, runs=1, online=0, detail=0):
    """Record of a test whose last run was aborted, with the status the model gives the cause."""
    status, _ = sched.ABORTS[cause]
    return rec.ResultRecord(index, entry.kind, entry.target, status, runs, cause, online, detail)


def skipped_record(index, entry, cause, online=0):
    return rec.ResultRecord(index, entry.kind, entry.target, rec.STATUS_SKIPPED, 0, cause, online, 0)


async def run_online(bench, target, limit):
    """Start an on-line session for a partition or the clock unit and wait until it is idle
    again. The caller has unlocked the block."""
    if target < rec.NUM_PARTITIONS:
        bench.online_mask = 1 << target
    await bench.apb.write(rec.REG_SESSION_CTRL, rec.SESSION_CTRL_LAYOUT.pack(target=target, start=1))
    started = bench.cycle
    for _ in range(0, limit, POLL_CYCLES):
        await bench.cycles(POLL_CYCLES)
        if await bench.apb.session_state() == rec.SESSION_IDLE:
            break
    else:
        raise AssertionError(f"on-line session for target {target} not idle within {limit} cycles")
    bench.online_mask = 0
    return started


async def fault_sources(bench):
    return rec.FAULT_STATUS_LAYOUT.unpack(await bench.apb.fault_status())["sources"]


async def clear_faults(bench):
    status = await bench.apb.fault_status()
    if status:
        await bench.apb.write(rec.REG_FAULT_STATUS, status)


async def queue_poller(bench, stop, polls):
    """Read RQ_STATUS until stop() holds, logging (cycle, level)."""
    while not stop():
        level = rec.RQ_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_RQ_STATUS))["level"]
        polls.append((bench.cycle, level))


def offline_window_problems(log, partition, session_start):
    """Checks of the off-line window of one partition from a SignalLog of WINDOW_PORTS:
    opening raises the clamp before the reset is released, and at the end of the session the
    reset is asserted before the clamp falls, then every partition is released together."""
    problems = []
    clamp_rises = log.edges("o_clamp", partition, 1, session_start)
    reset_falls = log.edges("o_part_rst_req", partition, 0, session_start)
    reset_rises = log.edges("o_part_rst_req", partition, 1, session_start)
    clamp_falls = log.edges("o_clamp", partition, 0, session_start)
    if len(clamp_rises) != 1 or len(clamp_falls) != 1:
        problems.append(f"partition {partition}: clamp rises {clamp_rises} and falls {clamp_falls}, expected one each")
        return problems
    if not reset_falls or reset_falls[0] <= clamp_rises[0]:
        problems.append(f"partition {partition}: reset released at {reset_falls} before the clamp rose at {clamp_rises[0]}")
    if len(reset_rises) != 1:
        problems.append(f"partition {partition}: reset asserted at {reset_rises} during the session, expected once at its end")
        return problems
    if not reset_rises[0] <= clamp_falls[0]:
        problems.append(f"partition {partition}: clamp fell at {clamp_falls[0]} before the reset rose at {reset_rises[0]}")
    if len(reset_falls) != 2 or reset_falls[1] < clamp_falls[0]:
        problems.append(f"partition {partition}: reset falls {reset_falls}, expected the opening and one release after "
                        f"the clamp fell at {clamp_falls[0]}")
    final = [(cycle, value) for cycle, value in log.changes["o_part_rst_req"] if cycle >= session_start]
    if final:
        before = [value for cycle, value in final[:-1]]
        if final[-1][1] != 0 or not before or before[-1] != ALL_PARTITIONS:
            problems.append(f"partitions not released together: last changes {final[-3:]}")
    return problems


def online_close_problems(log, partition, since):
    """Closing of an on-line window: reset asserted, clamp dropped, reset released and quiesce
    request dropped, one step per cycle."""
    steps = (
        ("reset asserted", log.edges("o_part_rst_req", partition, 1, since)),
        ("clamp dropped", log.edges("o_clamp", partition, 0, since)),
        ("reset released", log.edges("o_part_rst_req", partition, 0, since)),
        ("quiesce request dropped", log.edges("o_quiesce_req", partition, 0, since)),
    )
    problems = []
    for name, cycles in steps:
        if len(cycles) != 1:
            problems.append(f"partition {partition}: {name} at cycles {cycles}, expected once")
    if problems:
        return problems, None
    first = steps[0][1][0]
    seen = [cycles[0] - first for _, cycles in steps]
    if seen != [0, 1, 2, 3]:
        problems.append(f"partition {partition}: closing steps at offsets {seen} from cycle {first}, expected 0, 1, 2, 3")
    return problems, first


def with_online(records):
    return {index: replace(record, online=1) for index, record in records.items()}


async def finish_offline(bench, scenario, expected, checks=None, extra_sources=0, boot=None, limit=200_000,
                         stuck=0):
    """The env's off-line session checks, after waiting for idle; returns the records and the
    problems found."""
    await offline.wait_idle(bench, limit)
    records, problems = await offline.finish_session(
        bench, scenario, expected, checks, boot=boot, extra_sources=extra_sources, stuck=stuck
    )
    return records, list(problems)


async def empty_offline(bench, scenario):
    """Boot and an off-line session without entries, before an on-line session."""
    await offline.wait_boot(bench, 20_000)
    _, problems = await finish_offline(bench, scenario, {})
    assert not problems, "off-line session without entries:\n  " + "\n  ".join(problems)
