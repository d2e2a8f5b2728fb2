from collections import Counter
from pathlib import Path

from env import builds
from model import bira, march
from model import records as rec
from top_fuse import macro_id, model
from top_repair_contention import (
    CHAIN_BITS,
    PRESSURE_PLAN,
    READ_PRESSURE,
    SHAPES,
    contention_scenario,
    pressure_scenario,
    run_budgets,
)

MODULE = Path(__file__).resolve().parent / "top_repair_contention.py"


def test_contention_cases_model():
    scenario, patterns = contention_scenario()
    repairs = bira.load_fuses(scenario.fuse_words).repairs
    assert bira.load_fuses(scenario.fuse_words).corrupt == 0
    assert [entry.group for entry in scenario.entries] == list(range(rec.NUM_GROUPS))
    assert len(SHAPES) == rec.NUM_GROUPS
    analyses = []
    for entry in scenario.entries:
        outcome = model(entry, scenario)
        assert outcome["status"] == rec.STATUS_RETRIED and outcome["runs"] == 2, entry.group
        first, second = outcome["run_results"]
        assert not second.run.failures, entry.group

        # every macro is repaired, keeps its fuse spares, and covers every failing cell
        programmed = {rec.Repair.unpack(word).macro: rec.Repair.unpack(word) for word in outcome["fuse_programs"]}
        macros = range(entry.first_macro, entry.last_macro + 1)
        assert sorted(programmed) == [macro_id(entry.group, number) for number in macros]
        for number in macros:
            analysis = first.outcomes[number]
            reads = first.run.failures_of(number)
            existing = repairs.get(macro_id(entry.group, number), rec.Repair.empty())
            word = programmed[macro_id(entry.group, number)]
            assert bira.covers(word, reads, entry.column_bits)
            assert bira.brute_force(existing, reads, entry.column_bits) is not None
            assert all(old is None or old == new for old, new in zip(existing.rows, word.rows))
            assert all(old is None or old == new for old, new in zip(existing.columns, word.columns))
            analyses.append(analysis)

        # every read of the first run fails, but for rows under a fuse spare row
        reads = sum(1 for _, is_read, _, _ in march.march_operations(entry.march_test()) if is_read)
        assert len(first.run.failures) >= reads * 3 // 4, entry.group

        # the allowance of the first run exceeds the verifying run's
        budgets = run_budgets(entry, outcome, repairs)
        assert budgets[0][1] >= 2 * len(macros) and budgets[0][2] == len(macros)
        assert budgets[1][1:] == (0, 0)

    # the allocator's paths all taken
    assert any(analysis.must_rows for analysis in analyses)
    assert sum(len(analysis.must_columns) for analysis in analyses) >= 2 * len(analyses)
    assert any(analysis.chosen_rows for analysis in analyses)
    assert any(analysis.chosen_columns for analysis in analyses)
    assert max(analysis.cam_peak for analysis in analyses) >= 4
    assert set(Counter(patterns.values())) == {"none", "cells", "pair", "row"}
    assert any(repair.used_rows() for repair in repairs.values())
    assert any(repair.used_columns() for repair in repairs.values())


def test_pressure_cases_model():
    scenario, patterns = pressure_scenario()
    repairs = bira.load_fuses(scenario.fuse_words).repairs
    assert bira.load_fuses(scenario.fuse_words).corrupt == 0
    assert [entry.group for entry in scenario.entries] == list(range(rec.NUM_ENGINES + 1))
    outcomes = [model(entry, scenario) for entry in scenario.entries]
    analyses = []
    for entry, outcome, (_, _, kinds, _) in zip(scenario.entries, outcomes, PRESSURE_PLAN):
        assert not entry.builtin and tuple(entry.elements) == READ_PRESSURE
        first = outcome["run_results"][0]
        reads = sum(1 for _, is_read, _, _ in march.march_operations(entry.march_test()) if is_read)
        assert reads == 24 * (1 << entry.address_bits) * len(kinds)
        assert len(first.run.failures) >= reads * 9 // 10, entry.group
        analyses += list(first.outcomes.values())

        # outcome of the test from the kinds of its macros
        fields = rec.MBIST_DETAIL.unpack(outcome["detail"])
        if set(kinds) == {"repair"}:
            assert outcome["status"] == rec.STATUS_RETRIED and fields["repair"] == rec.REPAIR_REPAIRED
            assert len(outcome["fuse_programs"]) == len(kinds)
        else:
            assert outcome["status"] == rec.STATUS_FAIL and outcome["cause"] == rec.CAUSE_UNREPAIRABLE
            assert fields["repair"] == rec.REPAIR_UNREPAIRABLE and not outcome["fuse_programs"]
        last = outcome["run_results"][-1]
        assert fields["cam_overflow"] == any(analysis.overflow for analysis in last.outcomes.values())

        # the watchdog outlasts the run target and a chain shift
        for budget, _, _ in run_budgets(entry, outcome, repairs):
            assert budget + CHAIN_BITS < entry.watchdog * rec.WDOG_UNIT_CYCLES

    # both run counts, the allocator's paths and the outcomes beyond its limits
    assert {outcome["runs"] for outcome in outcomes} == {1, 2}
    assert any(outcome["status"] == rec.STATUS_FAIL and outcome["runs"] == 2 and outcome["run_results"][0].new_repair
               for outcome in outcomes)
    assert any(rec.MBIST_DETAIL.unpack(outcome["detail"])["cam_overflow"] for outcome in outcomes)
    assert any(analysis.must_rows for analysis in analyses)
    assert any(analysis.must_columns for analysis in analyses)
    assert any(analysis.chosen_rows for analysis in analyses)
    assert any(analysis.chosen_columns for analysis in analyses)
    unrepairable = [analysis for analysis in analyses if analysis.outcome == rec.REPAIR_UNREPAIRABLE]
    assert {analysis.overflow for analysis in unrepairable} == {False, True}
    assert {"overflow", "rows", "columns", "cells", "row", "pair"} <= set(patterns.values())
    assert any(repair.used_rows() for repair in repairs.values())
    assert any(repair.used_columns() for repair in repairs.values())


def test_top_repair_contention():
    builds.run(MODULE, seed=23, tests=["repair_ram_contention"])


def test_top_read_pressure():
    builds.run(MODULE, seed=29, tests=["read_pressure"])
