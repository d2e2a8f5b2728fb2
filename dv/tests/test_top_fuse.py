from pathlib import Path

import pytest

from env import builds
from model import bira, image
from model import records as rec
from top_fuse import CLASS_GROUPS, macro_id, model, program_scenario, soft_repair_scenario
from top_memory_faults import variants

MODULE = Path(__file__).resolve().parent / "top_fuse.py"


def outcomes_of(scenario):
    return {index: model(entry, scenario) for index, entry in enumerate(scenario.entries)}


def repair_field(outcome):
    return rec.MBIST_DETAIL.get(outcome["detail"], "repair")


def allocator_problems(scenario, outcomes):
    """Each macro analysis against the exhaustive allocator, where the CAM did not overflow: a
    repair covers every failing cell, and unrepairable means that no assignment of the free
    spares covers them."""
    problems = []
    repairs = bira.load_fuses(scenario.fuse_words).repairs
    for index, entry in enumerate(scenario.entries):
        existing = {
            number: repairs.get(macro_id(entry.group, number), rec.Repair.empty()) for number in range(rec.GROUP_MACROS)
        }
        for run in outcomes[index]["run_results"]:
            for number, analysis in run.outcomes.items():
                reads = run.run.failures_of(number)
                if analysis.overflow:
                    continue
                if analysis.outcome == rec.REPAIR_UNREPAIRABLE:
                    if bira.brute_force(existing[number], reads, entry.column_bits) is not None:
                        problems.append(f"group {entry.group} macro {number}: unrepairable, the allocator finds spares")
                elif not bira.covers(analysis.repair, reads, entry.column_bits):
                    problems.append(f"group {entry.group} macro {number}: {analysis.repair} leaves cells uncovered")
                if analysis.outcome == rec.REPAIR_REPAIRED:
                    existing[number] = analysis.repair
    return problems


def test_program_cases_model():
    scenario, notes = program_scenario()
    outcomes = outcomes_of(scenario)
    assert not allocator_problems(scenario, outcomes)
    classes = len(variants())
    assert len(scenario.entries) == classes + 4
    by_group = {entry.group: index for index, entry in enumerate(scenario.entries) if entry.group >= CLASS_GROUPS}
    assert sorted(by_group) == list(range(CLASS_GROUPS, rec.NUM_GROUPS))

    # every variant of every class repaired and verified, each in macros of its own
    assert sorted(notes[index] for index in range(classes)) == sorted(
        f"{variant.name} {variant.direction} {variant.distance}".replace(" -", "") for variant in variants())
    used = set()
    for index in range(classes):
        entry = scenario.entries[index]
        outcome = outcomes[index]
        assert outcome["status"] == rec.STATUS_RETRIED and outcome["runs"] == 2, notes[index]
        assert len(outcome["fuse_programs"]) == 1, notes[index]
        macros = {(entry.group, number) for number in range(entry.first_macro, entry.last_macro + 1)}
        assert not macros & used, notes[index]
        used |= macros

    # the group's other faults lie outside each entry's macros
    for entry in scenario.entries[:classes]:
        assert len(entry.faults) == 3
        inside = [number for number in entry.faults if entry.first_macro <= number <= entry.last_macro]
        assert len(inside) == 1

    # unrepairable alone, retried because the record asks for it
    outcome = outcomes[by_group[12]]
    assert (outcome["status"], outcome["runs"], outcome["cause"]) == (rec.STATUS_FAIL, 2, rec.CAUSE_UNREPAIRABLE)
    assert not outcome["run_results"][0].new_repair and not outcome["fuse_programs"]

    # a new repair beside an unrepairable macro is verified, fails and is dropped
    outcome = outcomes[by_group[13]]
    first = outcome["run_results"][0]
    assert first.new_repair and first.outcomes[2].outcome == rec.REPAIR_UNREPAIRABLE
    assert (outcome["status"], outcome["runs"], outcome["cause"]) == (rec.STATUS_FAIL, 2, rec.CAUSE_UNREPAIRABLE)
    assert not outcome["fuse_programs"]

    # the verifying run finds a fault of its own, and allocates a repair for it
    outcome = outcomes[by_group[14]]
    first, second = outcome["run_results"]
    assert first.new_repair and second.new_repair
    assert (outcome["status"], outcome["runs"], outcome["cause"]) == (rec.STATUS_FAIL, 2, rec.CAUSE_MISMATCH)
    assert repair_field(outcome) == rec.REPAIR_REPAIRED and not outcome["fuse_programs"]

    # two macros of one test, each programmed once
    outcome = outcomes[by_group[15]]
    assert outcome["status"] == rec.STATUS_RETRIED
    programmed = sorted(rec.Repair.unpack(word).macro for word in outcome["fuse_programs"])
    assert programmed == [macro_id(15, 3), macro_id(15, 5)]


def test_soft_repair_cases_model():
    scenario, _ = soft_repair_scenario()
    outcomes = {entry.group: outcome for entry, outcome in zip(scenario.entries, outcomes_of(scenario).values())}
    assert not allocator_problems(scenario, outcomes_of(scenario))
    load = bira.load_fuses(scenario.fuse_words)
    repairs = load.repairs
    assert load.corrupt == 2

    # faults covered by the fuse spares
    outcome = outcomes[2]
    assert (outcome["status"], outcome["runs"], repair_field(outcome)) == (rec.STATUS_PASS, 1, rec.REPAIR_NONE)
    assert not outcome["fuse_programs"]

    # a corrupt word: repaired afresh and programmed with a row of its own
    outcome = outcomes[5]
    assert macro_id(5, 1) not in repairs
    assert outcome["status"] == rec.STATUS_RETRIED
    [word] = outcome["fuse_programs"]
    assert rec.repair_crc_ok(word)
    assert rec.Repair.unpack(word).rows == [4, None]

    # the new column joins the fuse's row and column
    outcome = outcomes[7]
    [word] = outcome["fuse_programs"]
    repair = rec.Repair.unpack(word)
    assert (repair.macro, repair.rows, repair.columns) == (macro_id(7, 2), [2, None], [40, 90, None, None])

    # CAM overflow on the fuse-repaired macro, and a repair of the next macro that is dropped
    outcome = outcomes[9]
    first, second = outcome["run_results"]
    assert first.outcomes[3].overflow and first.outcomes[3].outcome == rec.REPAIR_UNREPAIRABLE
    assert first.outcomes[4].outcome == rec.REPAIR_REPAIRED and second.outcomes[3].overflow
    assert (outcome["status"], outcome["cause"]) == (rec.STATUS_FAIL, rec.CAUSE_UNREPAIRABLE)
    assert rec.MBIST_DETAIL.get(outcome["detail"], "cam_overflow") == 1
    assert not outcome["fuse_programs"]
    kept = outcome["memories"][3].repair
    assert (kept.rows, kept.columns) == (repairs[macro_id(9, 3)].rows, repairs[macro_id(9, 3)].columns)

    # the new row and column fill the lowest empty slots of the fuse word
    outcome = outcomes[13]
    [word] = outcome["fuse_programs"]
    repair = rec.Repair.unpack(word)
    assert (repair.rows, repair.columns) == ([3, 9], [7, 30, None, 100])

    # repair off in the record: the macro of the corrupt word fails
    outcome = outcomes[11]
    assert (outcome["status"], repair_field(outcome)) == (rec.STATUS_FAIL, rec.REPAIR_DISABLED)
    assert rec.MBIST_DETAIL.get(outcome["detail"], "macro") == 3


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_fuse(tests):
    builds.run(MODULE, seed=19, tests=tests)
