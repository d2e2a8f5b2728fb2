from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_dump_content.py"
ITEMS = builds.items(MODULE)
# the register writes run an on-line dump, and the reduced build has no on-line mode
ONLINE = ("dump_register_writes",)


@pytest.mark.parametrize("tests", ITEMS)
def test_top_dump_content(tests):
    builds.run(MODULE, seed=29, tests=tests)


@pytest.mark.parametrize("tests", [item for item in ITEMS if item.values[0][0] not in ONLINE])
def test_top_dump_content_reduced(tests):
    builds.run(MODULE, build="reduced", seed=29, tests=tests)
