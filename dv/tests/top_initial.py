import cocotb

from env import offline
from env.bench import Bench
from env.scenario import MbistEntry, Scenario
from model import records as rec

CYCLE_NS = 2.5


@cocotb.test(timeout_time=40_000 * CYCLE_NS, timeout_unit="ns")
async def leaves_reset_from_random_state(dut):
    """From the random initial state of the seed, the design must reach reset without an
    assertion failure, hold its ports idle in reset, and boot a one-test image."""
    bench = Bench(dut, seed=71)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.add(MbistEntry(0, last_macro=0, address_bits=2, column_bits=0))
    await offline.start(bench, scenario)
    status = await offline.wait_boot(bench, 20_000)
    problems = []
    if not status["valid"]:
        problems.append(f"BOOT_STATUS {status}")
    await offline.wait_idle(bench, 10_000)
    records, found = await offline.finish_session(bench, scenario, scenario.expected(bench))
    offline.conclude(bench, problems + found)
