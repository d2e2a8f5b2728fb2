from model import image, march
from model import records as rec

from .offline import wait_boot
from .scenario import LbistEntry, MbistEntry, Scenario, TrimEntry


def boot_scenario(build=rec.DEFAULT_BUILD):
    scenario = Scenario(build, budget=0x200, reset_policy=0)
    scenario.add(LbistEntry(2, patterns=12, length=4, interval_log=2, sig_base=0))
    scenario.add(MbistEntry(4, last_macro=1, address_bits=5, column_bits=1, builtin=False, program_start=8))
    scenario.xmasks[2] = 1 << 3
    scenario.ranges[0] = rec.pack_range(first=1, last=2, chain=1, partition=2)
    if build.osc_en:
        scenario.trim_table = [8] * rec.TRIM_TABLE_ENTRIES
        scenario.add(TrimEntry(target_count=900))
    return scenario


def configure_fallback_memories(bench, faults=None):
    """Every group as the built-in schedule programs it: 4,096-word macros, read latency 1."""
    for group in range(rec.NUM_GROUPS):
        bench.memory.configure(group, 12, 2, 1, (faults or {}).get(group), seed=200 + group)


async def boot_case(bench, name, data, boot, sources=None, limit=20_000):
    """Cold-restart with an image and compare BOOT_STATUS and FAULT_STATUS with the model.
    Returns a list of problems."""
    problems = []
    bench.flash.load(data)
    await bench.core_reset()
    status = await wait_boot(bench, limit)
    word = rec.BOOT_STATUS_LAYOUT.pack(**status)
    if word != boot.boot_status():
        problems.append(f"{name}: BOOT_STATUS {status}, model {rec.BOOT_STATUS_LAYOUT.unpack(boot.boot_status())}")
    await bench.cycles(8)
    wanted = boot.fault_sources() if sources is None else sources
    seen = await bench.apb.fault_status()
    if seen != wanted:
        problems.append(f"{name}: FAULT_STATUS {seen:#x}, expected {wanted:#x}")
    if bench.lines.level("o_fault_rec") != int(bool(wanted)):
        problems.append(f"{name}: o_fault_rec {bench.lines.level('o_fault_rec')} with sources {wanted:#x}")
    bench.log.info("%s: BOOT_STATUS %s", name, status)
    return problems


def builtin_operations(group, count):
    """First operations of the built-in schedule's test of a group, from its first macro, as
    (macro, address, write, data), data None for a read or search."""
    desc = image.builtin_schedule(rec.DEFAULT_BUILD)[group]
    test = march.MarchTest.from_desc(desc)
    operations = []
    for macro, is_read, address, data in march.march_operations(test, rec.group_classes(group)):
        write = is_read is False
        operations.append((macro, address, int(write), data if write else None))
        if len(operations) == count:
            break
    return operations
