from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_dump_faults.py"
ITEMS = builds.items(MODULE)
# the buffer reuse takes its later dumps in an on-line session, and the reduced build has no
# on-line mode
ONLINE = ("buffer_reused_after_error",)


@pytest.mark.parametrize("tests", ITEMS)
def test_top_dump_faults(tests):
    builds.run(MODULE, seed=21, tests=tests)


@pytest.mark.parametrize("tests", [item for item in ITEMS if item.values[0][0] not in ONLINE])
def test_top_dump_faults_reduced(tests):
    builds.run(MODULE, build="reduced", seed=21, tests=tests)
