import logging

import cocotb

from env import offline
from env.bench import Bench
from env.scenario import MbistEntry, Scenario
from model import march, tcam
from model import records as rec
from top_classes import CYCLE_NS, TWO_PORT_PAIR, describe, run_session

log = logging.getLogger("cocotb.top")


def report(records, results, scenario):
    for index, entry in enumerate(scenario.entries):
        record = next((record for record in records if record.entry == index), None)
        result = results[index]
        log.info("entry %d, group %d, macros %d to %d: %s, model %s", index, entry.group, entry.first_macro,
                 entry.last_macro, record.describe() if record else "no record",
                 describe(result["status"], result["runs"], result["cause"], result["detail"]))


@cocotb.test(timeout_time=60_000 * CYCLE_NS, timeout_unit="ns")
async def class_end_at_first_element(dut):
    """A program whose first element the class of a macro lacks is refused on entry to that
    macro, both on the first macro of the range and after the program has run on earlier
    macros (whose unwritten words fail the first reads)."""
    bench = Bench(dut, seed=61)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    walk = (march.tcam("up", "wd1", "wm0", solid=True), march.bit_walk("up", "s1-miss"))
    common = {"address_bits": 3, "column_bits": 1, "builtin": False}
    # the program runs on two register files, then the TCAM lacks the two-port element
    scenario.add(MbistEntry(2, first_macro=12, last_macro=14, elements=TWO_PORT_PAIR, program_start=0,
                            latency=1, **common))
    # an SRAM lacks the TCAM element that starts the program
    scenario.add(MbistEntry(4, first_macro=11, last_macro=12, elements=walk, program_start=2, latency=2,
                            **common))
    records, results, _, problems = await run_session(bench, scenario, 30_000)
    report(records, results, scenario)
    causes = [results[index]["cause"] for index in range(2)]
    if causes != [rec.CAUSE_CLASS_ELEMENT] * 2:
        problems.append(f"the model gives causes {causes}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=60_000 * CYCLE_NS, timeout_unit="ns")
async def search_hit_with_multiple_hit(dut):
    """Searches expecting a hit with the multiple-hit flag pass while a higher entry also
    matches and fail at the highest entry, and a TCAM whose multiple-hit flag is stuck at 0
    fails at the first search."""
    bench = Bench(dut, seed=62)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    searches = (march.tcam("up", "wd0", "wm0", solid=True), march.tcam("up", "s0-multi", "wd1", solid=True))
    common = {"address_bits": 3, "column_bits": 1, "builtin": False, "elements": searches, "program_start": 0}
    scenario.add(MbistEntry(3, first_macro=14, last_macro=15, latency=1, **common))
    scenario.add(MbistEntry(5, first_macro=14, last_macro=14, latency=3, data_width=16,
                            faults={14: [tcam.multi_hit(0)]}, **common))
    records, results, _, problems = await run_session(bench, scenario, 30_000)
    report(records, results, scenario)
    details = [rec.mbist_detail_fields(results[index]["detail"]) for index in range(2)]
    if [detail["search"] for detail in details] != [1, 1]:
        problems.append(f"the model finds no failing search: {details}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=60_000 * CYCLE_NS, timeout_unit="ns")
async def class_end_each_lacking_element(dut):
    """Bit walks reach an SRAM as the first element and a register file after one-port elements,
    and a two-port element reaches a TCAM after its plane writes, each refused with cause 16 at
    that macro."""
    bench = Bench(dut, seed=63)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    walk = (march.bit_walk("up", "s1-miss"),)
    checked_walk = (march.element("up", "w0"), march.element("down", "r0", "w1")) + walk
    planes_then_pair = (march.tcam("up", "wd0", "wm0", solid=True),) + TWO_PORT_PAIR
    common = {"address_bits": 3, "column_bits": 1, "builtin": False}
    scenario.add(MbistEntry(1, first_macro=10, last_macro=11, elements=walk, program_start=0, latency=3, **common))
    scenario.add(MbistEntry(6, first_macro=12, last_macro=14, elements=checked_walk, program_start=1, latency=1,
                            **common))
    scenario.add(MbistEntry(7, first_macro=14, last_macro=15, elements=planes_then_pair, program_start=4,
                            latency=2, data_width=12, **common))
    records, results, _, problems = await run_session(bench, scenario, 30_000)
    report(records, results, scenario)

    # the macro and element type that end each test, by the model
    wanted = [(10, rec.ELEMENT_BIT_WALK), (12, rec.ELEMENT_BIT_WALK), (14, rec.ELEMENT_TWO_PORT)]
    for index, entry in enumerate(scenario.entries):
        result = results[index]
        lacks = result["run_results"][0].run.lacks
        ending = None if lacks is None else (lacks[0], march.Element.of(entry.elements[lacks[1]]).kind)
        if result["cause"] != rec.CAUSE_CLASS_ELEMENT or ending != wanted[index]:
            problems.append(f"entry {index}: the model ends with cause {result['cause']} at {ending}, "
                            f"not cause {rec.CAUSE_CLASS_ELEMENT} at {wanted[index]}")
    offline.conclude(bench, problems)
