from dataclasses import replace
from pathlib import Path

import pytest

from env import builds
from model import bira
from model import records as rec
from top_fuse import macro_id, model
from top_fuse_words import (
    FUSE_CTRL_CASES,
    column_scenario,
    field_repair_scenario,
    program_scenario,
    reserved_scenario,
    row_scenario,
    two_words_scenario,
)

MODULE = Path(__file__).resolve().parent / "top_fuse_words.py"
# its five cases run as items of their own
FUSE_CTRL = "fuse_ctrl_around_verifying_run"


def summary(outcome):
    return outcome["status"], outcome["runs"], outcome["cause"], rec.MBIST_DETAIL.get(outcome["detail"], "repair")


def programmed(outcome):
    return {rec.Repair.unpack(word).macro: rec.Repair.unpack(word) for word in outcome["fuse_programs"]}


def without_word(scenario, macro):
    other = replace(scenario.entries[0])
    scenario.fuse_words = [word for word in scenario.fuse_words if rec.REPAIR_LAYOUT.get(word, "macro") != macro]
    return other


def test_reserved_cases_model():
    scenario, _ = reserved_scenario()
    load = bira.load_fuses(scenario.fuse_words)
    assert load.corrupt == 5 and list(load.reasons.values()).count(bira.FUSE_RESERVED) == 4
    assert sorted(load.stored) == [macro_id(3, 3)]
    outcome = model(scenario.entries[0], scenario)
    assert summary(outcome) == (rec.STATUS_RETRIED, 2, rec.CAUSE_NONE, rec.REPAIR_REPAIRED)
    words = programmed(outcome)
    assert sorted(words) == [macro_id(3, number) for number in (0, 1, 2, 4)]
    assert words[macro_id(3, 0)].rows == [2, None] and words[macro_id(3, 2)].rows == [5, None]
    assert all(rec.REPAIR_LAYOUT.get(word, "reserved_high") == 0 for word in outcome["fuse_programs"])
    outcome = model(scenario.entries[1], scenario)
    assert summary(outcome) == (rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH, rec.REPAIR_DISABLED)


def test_column_cases_model():
    scenario, _ = column_scenario()
    load = bira.load_fuses(scenario.fuse_words)
    assert load.corrupt == 3 and set(load.reasons.values()) == {bira.FUSE_COLUMN}
    assert load.chain_word(macro_id(5, 4)) == scenario.fuse_words[4] & (1 << rec.REPAIR_W) - 1
    assert load.repairs[macro_id(5, 4)].rows == [None, None]
    assert load.repairs[macro_id(5, 5)].columns == [30, 30, None, None]
    outcome = model(scenario.entries[0], scenario)
    assert outcome["status"] == rec.STATUS_RETRIED
    assert sorted(programmed(outcome)) == [macro_id(5, number) for number in (0, 1, 2, 5)]

    # the column past the narrow width takes the spare that the six cells need
    outcome = model(scenario.entries[1], scenario)
    assert summary(outcome)[:3] == (rec.STATUS_FAIL, 1, rec.CAUSE_UNREPAIRABLE)
    entry = without_word(scenario, macro_id(6, 1))
    assert model(entry, scenario)["status"] == rec.STATUS_RETRIED


def test_row_cases_model():
    scenario, _ = row_scenario()
    load = bira.load_fuses(scenario.fuse_words)
    assert load.corrupt == 0 and len(load.stored) == 3
    outcome = model(scenario.entries[0], scenario)
    assert summary(outcome)[:3] == (rec.STATUS_FAIL, 1, rec.CAUSE_UNREPAIRABLE)
    outcome = model(scenario.entries[1], scenario)
    assert summary(outcome) == (rec.STATUS_RETRIED, 2, rec.CAUSE_NONE, rec.REPAIR_REPAIRED)
    assert programmed(outcome)[macro_id(7, 2)].rows == [16, 0]
    entry = without_word(scenario, macro_id(7, 0))
    assert model(entry, scenario)["status"] == rec.STATUS_RETRIED


def test_two_words_model():
    scenario, _ = two_words_scenario()
    load = bira.load_fuses(scenario.fuse_words)
    assert load.corrupt == 4
    assert sorted(load.reasons.values()) == [bira.FUSE_CONFLICT] * 3 + [bira.FUSE_CRC]
    repairs = load.repairs
    assert (repairs[macro_id(8, 0)].rows, repairs[macro_id(8, 0)].columns) == ([3, None], [20, None, None, None])
    assert repairs[macro_id(8, 1)].used_rows() == [] and repairs[macro_id(8, 1)].used_columns() == []
    assert repairs[macro_id(8, 2)].columns == [None, None, 12, None]
    assert repairs[macro_id(8, 3)].columns == [13, None, None, None]
    assert repairs[macro_id(8, 4)].rows == [None, 7]
    assert repairs[macro_id(8, 5)].used_columns() == []
    outcome = model(scenario.entries[0], scenario)
    assert outcome["status"] == rec.STATUS_RETRIED
    assert sorted(programmed(outcome)) == [macro_id(8, number) for number in (1, 2, 5)]
    assert programmed(outcome)[macro_id(8, 2)].columns == [11, None, 12, None]


def test_field_repair_model():
    scenario, _ = field_repair_scenario()
    outcome = model(scenario.entries[0], scenario)
    [word] = outcome["fuse_programs"]
    repair = rec.Repair.unpack(word)
    assert (repair.rows, repair.columns) == ([5, None], [77, None, None, None])
    scenario.fuse_words.append(word)
    load = bira.load_fuses(scenario.fuse_words)
    assert load.corrupt == 0 and load.stored[macro_id(9, 2)] == word
    outcome = model(scenario.entries[0], scenario)
    assert outcome["status"] == rec.STATUS_PASS and not outcome["fuse_programs"]


def test_program_case_model():
    for macros in ((0, 1), (0, 7)):
        scenario = program_scenario(macros=macros)
        outcome = model(scenario.entries[0], scenario)
        assert outcome["status"] == rec.STATUS_RETRIED
        [word] = outcome["fuse_programs"]
        repair = rec.Repair.unpack(word)
        assert repair.rows[1] == 9 and repair.columns[0] == 99


@pytest.mark.parametrize("tests", [item for item in builds.items(MODULE) if item.id != FUSE_CTRL])
def test_top_fuse_words(tests):
    builds.run(MODULE, seed=29, tests=tests)


@pytest.mark.parametrize("case", range(len(FUSE_CTRL_CASES)), ids=FUSE_CTRL_CASES)
def test_top_fuse_ctrl(case):
    builds.run_case(MODULE, f"{FUSE_CTRL}/case={case}", seed=29)
