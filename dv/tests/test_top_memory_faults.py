from collections import Counter
from pathlib import Path

from env import builds
from model import records as rec
from top_memory_faults import BUILTIN, LOADED, PROGRAMS, coverage, draw_cases, table, variants

HERE = Path(__file__).resolve().parent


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
    assert max(Counter(case.boot for case in cases).values()) <= rec.MAX_OFFLINE_TESTS

    # each loaded program lets some of its own cases through and fails others
    for program in LOADED:
        passed = [outcomes[case.number]["status"] == rec.STATUS_PASS for case in cases if case.program == program]
        assert any(passed) and not all(passed), f"{program}: {sum(passed)} of {len(passed)} cases pass"

    # the same faults under every program: each weaker one misses faults that the next one finds
    detected = {}
    for case in cases:
        for program in PROGRAMS:
            detected[case.number, program] = case.outcome(program=program)["status"] != rec.STATUS_PASS
    ladder = [(("MATS+", order), ("March X", order)) for order in ("up", "down")]
    ladder += [(("March X", order), BUILTIN) for order in ("up", "down")]
    for weak, strong in ladder:
        gaps = [case.number for case in cases if detected[case.number, strong] and not detected[case.number, weak]]
        assert gaps, f"{weak} finds every fault that {strong} finds"
        print(f"{' '.join(weak)}: {len(gaps)} of {len(cases)} faults found by {' '.join(strong)} only")
    escapes = sum(not detected[case.number, BUILTIN] for case in cases)
    print(f"March C-: {escapes} of {len(cases)} faults escape")


def test_top_memory_faults():
    builds.run(HERE / "top_memory_faults.py", seed=17)
