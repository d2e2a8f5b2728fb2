import json
import sys
from pathlib import Path

import pytest

import runner
from env import builds

HERE = Path(__file__).resolve().parent
SEEDS = (4, 11, 21, 38, 45, 48)


@pytest.mark.parametrize("seed", SEEDS)
def test_top_random(seed):
    # each seed runs in a folder of its own, so parallel workers never share a results file
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    parameters, _ = builds.BUILDS["default"]
    simulator = runner.build(parameters=parameters, name="top/default")
    test_dir = simulator.build_dir / f"top_random_{seed}"
    cover = test_dir / "cover.json"
    cover.unlink(missing_ok=True)
    simulator.test(
        test_module=["top_random"],
        hdl_toplevel=runner.TOP,
        seed=seed,
        extra_env={"MBST_RANDOM_SEED": str(seed), "MBST_COVER_FILE": str(cover)},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        test_dir=test_dir,
    )
    print(json.dumps(json.loads(cover.read_text()), indent=1, sort_keys=True))
