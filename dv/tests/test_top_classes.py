from collections import Counter
from pathlib import Path

import pytest

from env import builds
from model import records as rec
from top_classes import (
    BOOTS,
    BUILTIN,
    CLASS_NAMES,
    CLASS_PROGRAMS,
    MAX_ENTRIES,
    SEARCH_ONLY,
    TCAM,
    VARIANTS,
    boot_outcomes,
    draw_cases,
    table,
)

MODULE = Path(__file__).resolve().parent / "top_classes.py"
SLOW = ("tcam_sizes_largest", "fallback_fault_free_chip", "fallback_faulty_regfile_and_tcam")
# faults of the design review rows that the built-in program of their class must find
REVIEW_FAULTS = {
    "write decoder other": "TR-1",
    "write decoder both": "TR-1",
    "up coupling inversion": "TR-1",
    "up coupling idempotent": "TR-1",
    "encoder bit at 0": "TR-2",
    "encoder bit at 1": "TR-2",
    "multiple hit at 0": "TR-3",
    "multiple hit at 1": "TR-3",
    "match line at hit": "TR-5",
    "match line at miss": "TR-5",
}


def test_class_cases_model():
    cases = draw_cases()
    outcomes = {}
    for boot in range(BOOTS):
        outcomes.update(boot_outcomes(cases, boot))
    print("\n".join(table(cases, outcomes)))

    # every variant of every class under the built-in program and three stored programs
    drawn = Counter((case.macro_class, case.program, case.variant) for case in cases)
    for macro_class, variants in VARIANTS.items():
        assert len(CLASS_PROGRAMS[macro_class]) >= 4
        for program in CLASS_PROGRAMS[macro_class]:
            for name, _ in variants:
                assert drawn[(macro_class, program, name)], f"{CLASS_NAMES[macro_class]} {name} under {program}"
            assert drawn[(macro_class, program, "fault-free")]
    for program in CLASS_PROGRAMS[TCAM]:
        backgrounds = {case.background for case in cases
                       if case.macro_class == TCAM and case.program == program and case.variant == "fault-free"}
        assert backgrounds == {0, 1, 2, 3}, f"fault-free TCAM under {program}: backgrounds {backgrounds}"
    for macro_class in CLASS_NAMES:
        members = [case for case in cases if case.macro_class == macro_class]
        assert {case.geometry.latency for case in members} == {1, 2, 3}
        assert {case.background for case in members} == {0, 1, 2, 3}
    assert sum(len(case.classes) == 3 for case in cases) >= BOOTS
    for boot in range(BOOTS):
        members = [case for case in cases if case.boot == boot]
        assert len(members) <= MAX_ENTRIES
        assert {case.macro_class for case in members} == set(CLASS_NAMES)
        used = Counter((case.group, number) for case in members
                       for number in range(case.first_macro, case.last_macro + 1))
        assert max(used.values()) == 1, "two entries of a boot test one macro"

    # detection per class and program
    for macro_class in CLASS_NAMES:
        for program in CLASS_PROGRAMS[macro_class]:
            members = [case for case in cases if case.macro_class == macro_class and case.program == program
                       and case.fault is not None]
            found = sum(outcomes[case.number]["status"] != rec.STATUS_PASS for case in members)
            print(f"{CLASS_NAMES[macro_class]} under {program}: model detects {found} of {len(members)} faults")
    for case in cases:
        outcome = outcomes[case.number]
        detected = outcome["status"] != rec.STATUS_PASS
        if case.fault is None:
            assert not detected, f"case {case.number}: a fault-free {CLASS_NAMES[case.macro_class]} fails"
            continue
        if case.program != BUILTIN:
            continue
        if case.variant in REVIEW_FAULTS or case.variant.startswith("encoder bit "):
            assert detected, f"case {case.number}: {REVIEW_FAULTS.get(case.variant, 'TR-2')} {case.variant} missed"
        if case.variant in SEARCH_ONLY and not case.whole:
            fields = rec.mbist_detail_fields(outcome["detail"])
            assert detected and fields["search"], f"case {case.number}: {case.variant} not found by a search"

    # a one-port program on a TCAM marches the data plane only and misses what only a search finds
    for case in cases:
        if case.macro_class == TCAM and case.program == "March X" and case.variant in SEARCH_ONLY:
            assert outcomes[case.number]["status"] == rec.STATUS_PASS, f"case {case.number}: {case.variant}"


@pytest.mark.parametrize("boot", range(BOOTS))
def test_top_class_sessions(boot):
    builds.run_case(MODULE, f"class_sessions/boot={boot}", seed=31)


@pytest.mark.parametrize("tests", [item for item in builds.items(MODULE, slow=SLOW) if item.id != "class_sessions"])
def test_top_classes(tests):
    builds.run(MODULE, seed=32, tests=tests)
