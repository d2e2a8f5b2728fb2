import json
import sys
from collections import Counter
from dataclasses import replace
from pathlib import Path

import pytest

import runner
from env import builds
from model import dump
from model import records as rec
from top_random import CLASS_SHAPES, Plan

HERE = Path(__file__).resolve().parent
# seed 138 dumps a test whose first launch-on-shift pattern launches from carried chain content
SEEDS = (4, 11, 21, 38, 45, 48, 138)
# PLL lock loss, lock timeout, chattering lock and slow or missing clock-select acknowledges, with
# quiesce loss in seed 107
CLOCK_SEEDS = (101, 102, 103, 107)
REDUCED_SEEDS = (201, 202, 203)


def run_seed(seed, profile, build):
    # each seed runs in a folder of its own, so parallel workers never share a results file
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    parameters, _ = builds.BUILDS[build]
    simulator = runner.build(parameters=parameters, name=f"top/{build}")
    folder = f"top_random_{seed}" if profile == "base" else f"top_random_{profile}_{seed}"
    test_dir = simulator.build_dir / folder
    cover = test_dir / "cover.json"
    cover.unlink(missing_ok=True)
    simulator.test(
        test_module=["top_random"],
        hdl_toplevel=runner.TOP,
        seed=seed,
        extra_env={"MBST_RANDOM_SEED": str(seed), "MBST_RANDOM_PROFILE": profile, "MBST_COVER_FILE": str(cover)},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        test_dir=test_dir,
    )
    print(json.dumps(json.loads(cover.read_text()), indent=1, sort_keys=True))


def test_random_class_draws():
    """The fixed seeds draw register file, TCAM and mixed ranges that run, with faults of each
    class that the model finds, without faults, and with an element that a macro lacks.
    Entries skipped by role (over budget, after a timeout) never reach a macro and do not count."""
    drawn = Counter()
    faulty_classes = Counter()
    lacking = 0
    for profile, seeds in (("base", SEEDS), ("clock", CLOCK_SEEDS), ("reduced", REDUCED_SEEDS)):
        for seed in seeds:
            plan = Plan(seed, None, profile)
            for item in plan.items:
                entry = item.entry
                shape = plan.groups.get(entry.target, {}).get("shape") if entry.kind == rec.KIND_MBIST else None
                if shape is None or item.role != "normal":
                    continue
                result = entry.outcome(plan.scenario, plan.build)
                detected = result["status"] != rec.STATUS_PASS
                drawn[(shape, bool(entry.faults), detected)] += 1
                if detected and result["cause"] == rec.CAUSE_MISMATCH:
                    macro = rec.mbist_detail_fields(result["detail"])["macro"]
                    if entry.faults.get(macro):
                        faulty_classes[rec.DEFAULT_GROUP_CLASSES[macro]] += 1
                lacking += result["cause"] == rec.CAUSE_CLASS_ELEMENT
    print(dict(sorted(drawn.items())), dict(sorted(faulty_classes.items())), lacking)
    for shape in CLASS_SHAPES:
        assert drawn[(shape, True, True)], f"no {shape} range with a fault that the model finds"
        assert drawn[(shape, False, False)], f"no passing {shape} range without faults"
    for macro_class in (rec.MACRO_REGFILE, rec.MACRO_TCAM):
        assert faulty_classes[macro_class], f"no failure found on a faulty macro of class {macro_class}"
    assert lacking, "no program with an element that a macro of its range lacks"


def test_random_dump_draws():
    """The fixed seeds draw dumps that the model takes complete and cut, a dumping test that
    passes, seeds without a dump, and a dump in the reduced build."""
    statuses = Counter()
    for profile, seeds in (("base", SEEDS), ("clock", CLOCK_SEEDS), ("reduced", REDUCED_SEEDS)):
        for seed in seeds:
            plan = Plan(seed, None, profile)
            for item in plan.dumps.values():
                statuses[(profile, dump.status_name(item.status))] += 1
            if not plan.dumps:
                statuses[(profile, "not drawn")] += 1
    print(dict(sorted(statuses.items())))
    for status in ("complete", "truncated", "none", "not drawn"):
        assert any(count for (_, name), count in statuses.items() if name == status), f"no seed with dump {status}"
    assert statuses[("reduced", "complete")] + statuses[("reduced", "truncated")], "no dump taken in the reduced build"


def test_random_reduced_draws():
    """The reduced seeds draw reseeded LBISTs, at-speed LBISTs with launch-on-shift entries in
    their capture range, and transition faults that change a test's outcome in the model."""
    drawn = Counter()
    for seed in REDUCED_SEEDS:
        plan = Plan(seed, None, "reduced")
        table = plan.scenario.procedures
        for item in plan.items:
            entry = item.entry
            if entry.kind != rec.KIND_LBIST or item.role != "normal":
                continue
            procedures = table[entry.capture_first:entry.capture_first + entry.capture_count + 1]
            drawn["reseeded"] += bool(entry.seed_count)
            drawn["launch-on-shift"] += entry.at_speed and any(procedure.los for procedure in procedures)
            if entry.transitions:
                drawn["transition"] += 1
                plain = replace(entry, transitions=())
                drawn["transition found"] += entry.outcome(plan.scenario)[0] != plain.outcome(plan.scenario)[0]
    print(dict(sorted(drawn.items())))
    for name in ("reseeded", "launch-on-shift", "transition", "transition found"):
        assert drawn[name], f"no {name} LBIST drawn on the reduced build"


@pytest.mark.parametrize("seed", SEEDS)
def test_top_random(seed):
    run_seed(seed, "base", "default")


@pytest.mark.parametrize("seed", CLOCK_SEEDS)
def test_top_random_clock(seed):
    run_seed(seed, "clock", "default")


@pytest.mark.parametrize("seed", REDUCED_SEEDS)
def test_top_random_reduced(seed):
    run_seed(seed, "reduced", "reduced")
