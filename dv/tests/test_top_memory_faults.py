from collections import Counter
from pathlib import Path

import pytest

from env import builds
from model import records as rec
from model import march
from top_memory_faults import (
    BUILTIN,
    PROGRAMS,
    boots,
    coverage,
    covering_fuse_word,
    draw_cases,
    microcode_store,
    reduced_cases,
    table,
    variants,
)

HERE = Path(__file__).resolve().parent
MODULE = HERE / "top_memory_faults.py"


def test_memory_fault_cases_model():
    cases = draw_cases()
    outcomes = {case.number: case.outcome() for case in cases}
    print("\n".join(table(cases, outcomes)))

    # every value of every dimension is drawn
    counts = coverage(cases)
    assert set(counts["class"]) == {variant.name for variant in variants()}
    assert set(counts["direction"]) == {"-", "below", "above"}
    assert set(counts["distance"]) == {"-", "near", "far"}
    assert set(counts["order"]) == set(PROGRAMS)
    assert set(counts["addressing"]) == {"fast row", "fast column"}
    assert len(counts["background"]) == 4
    assert set(counts["latency"]) == {1, 2, 3}
    assert set(counts["data width"]) == {"full", "narrow"}
    assert set(counts["retry"]) == {False, True}
    assert set(counts["repair"]) == {False, True}
    assert max(Counter(case.boot for case in cases).values()) <= rec.MAX_OFFLINE_TESTS

    # the weaker programs let some of their own cases through
    for program in PROGRAMS:
        passed = [outcomes[case.number]["status"] == rec.STATUS_PASS for case in cases if case.program == program]
        print(f"{' '.join(program)}: {sum(passed)} of {len(passed)} cases escape")
        if program[0] in ("MATS+", "March X"):
            assert any(passed) and not all(passed), f"{program}: {sum(passed)} of {len(passed)} cases escape"

    # the same faults under each program of the ladder: every step finds faults the one below misses
    ladder = [(("MATS+", order), ("March X", order)) for order in ("up", "down")]
    ladder += [(("March X", order), BUILTIN) for order in ("up", "down")]
    detected = {}
    for case in cases:
        for program in {program for step in ladder for program in step}:
            detected[case.number, program] = case.outcome(program=program)["status"] != rec.STATUS_PASS
    for weak, strong in ladder:
        gaps = [case.number for case in cases if detected[case.number, strong] and not detected[case.number, weak]]
        assert gaps, f"{weak} finds every fault that {strong} finds"
        print(f"{' '.join(weak)}: {len(gaps)} of {len(cases)} faults found by {' '.join(strong)} only")


def test_reduced_share_model():
    cases = reduced_cases()
    outcomes = {case.number: case.outcome() for case in cases}
    print("\n".join(table(cases, outcomes)))

    # every fault class, with and without retry, and nothing the repair logic would decide
    counts = coverage(cases)
    assert set(counts["class"]) == {variant.name for variant in variants()}
    assert set(counts["retry"]) == {False, True}
    assert not any(case.repair for case in cases)
    assert any(case.repair for case in draw_cases() if case.number in outcomes)
    for case in cases:
        outcome = outcomes[case.number]
        repair = rec.MBIST_DETAIL.get(outcome["detail"], "repair")
        detected = outcome["status"] != rec.STATUS_PASS
        assert repair == (rec.REPAIR_DISABLED if detected else rec.REPAIR_NONE), f"case {case.number}: outcome {repair}"

    # the fuse words offered to the reduced build would hide most of the faults it finds
    hidden = []
    detected = [case for case in cases if outcomes[case.number]["status"] != rec.STATUS_PASS]
    for case in detected:
        test = march.MarchTest.from_desc(case.desc(), microcode_store())
        memories = {}
        for number in range(case.first_macro, case.last_macro + 1):
            repair = rec.Repair.unpack(covering_fuse_word(case)) if number == case.macro else None
            memories[number] = march.Macro(
                case.geometry.address_bits,
                column_bits=case.geometry.column_bits,
                repair=repair,
                seed=case.geometry.seed * 31 + number,
            )
        memories[case.macro].inject(case.fault)
        if march.mbist_test(memories, test, retry=case.retry)["status"] == rec.STATUS_PASS:
            hidden.append(case.number)
    print(f"{len(hidden)} of {len(detected)} detected faults hidden by their fuse word")
    assert len(hidden) * 4 >= len(detected) * 3


@pytest.mark.parametrize("boot", boots())
def test_top_memory_faults(boot):
    builds.run_case(MODULE, f"memory_faults/boot={boot}", seed=17)


def test_top_memory_faults_reduced():
    builds.run(MODULE, build="reduced", seed=17, tests=["reduced_memory_faults"])
