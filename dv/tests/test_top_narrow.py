from pathlib import Path

import pytest

from env import builds
from model import bira, image
from model import records as rec
from top_fuse import macro_id
from top_narrow import GROUP, WIDE_GROUP, changed_images, edge_scenario, load, model, row_check_scenario

MODULE = Path(__file__).resolve().parent / "top_narrow.py"


def test_row_check_model():
    scenario = row_check_scenario()
    fuses = load(scenario.fuse_words)
    assert fuses.corrupt == 2 and fuses.reasons == {0: bira.FUSE_ROW, 2: bira.FUSE_ROW}
    assert sorted(fuses.stored) == [macro_id(GROUP, 2), macro_id(GROUP, 3), macro_id(WIDE_GROUP, 0)]
    assert fuses.chain_word(macro_id(GROUP, 3)) & 0xFFF == 0xC00

    # the default build takes every word
    assert bira.load_fuses(scenario.fuse_words).corrupt == 0

    outcome = model(scenario.entries[0], scenario)
    assert (outcome["status"], outcome["runs"]) == (rec.STATUS_RETRIED, 2)
    programmed = {rec.Repair.unpack(word).macro - macro_id(GROUP, 0): rec.Repair.unpack(word)
                  for word in outcome["fuse_programs"]}
    assert sorted(programmed) == [0, 1, 2, 4]
    assert (programmed[0].rows, programmed[0].columns) == ([None, None], [20, None, None, None])
    assert (programmed[1].rows, programmed[1].columns) == ([5, None], [None] * 4)
    assert (programmed[2].rows, programmed[2].columns) == ([1023, 3], [None, 40, None, None])
    assert 3 not in programmed

    # the top row is covered by its fuse spare, and without the word the row takes a new repair
    outcome = model(scenario.entries[1], scenario)
    assert (outcome["status"], outcome["runs"], outcome["fuse_programs"]) == (rec.STATUS_PASS, 1, [])
    scenario.fuse_words = scenario.fuse_words[:-1]
    outcome = model(scenario.entries[1], scenario)
    assert outcome["status"] == rec.STATUS_RETRIED
    assert rec.Repair.unpack(outcome["fuse_programs"][0]).rows == [0x3FF, None]


def test_narrow_build_width():
    assert rec.NARROW_BUILD.address_width == builds.NARROW_ADDRESS_WIDTH
    assert builds.NARROW["MEM_ADDR_WIDTH"] == rec.NARROW_BUILD.address_width


def test_edge_model():
    scenario = edge_scenario()
    assert scenario.boot().valid
    [record] = scenario.expected(None).values()
    detail = rec.MBIST_DETAIL.unpack(record.detail)
    assert (record.status, record.runs, record.cause) == (rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH)
    assert (detail["macro"], detail["address"], detail["low_bit"], detail["fail_bits"]) == (3, 0x3FF, 77, 1)

    # each changed record is refused by the narrow build, and only the column case by the default
    index = len(scenario.table_records())
    for name, data in changed_images(scenario).items():
        boot = scenario.boot(data)
        assert (boot.cause, boot.failed_record) == (rec.BOOT_CAUSE_RANGE, index), name
        assert boot.fault_sources() == 1 << rec.FAULT_BOOT_FALLBACK
        assert image.boot(data).valid == (name != "11 column bits"), name


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_narrow(tests):
    builds.run(MODULE, build="narrow", seed=31, tests=tests)
