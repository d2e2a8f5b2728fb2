import random

import pytest

from model import debug as dbg
from model import records as rec


def test_access_update_bits():
    word = dbg.pack_access(dbg.OP_WRITE, 0xABC, 0x89ABCDEF)
    assert word == 2 | 0xABC << 2 | 0x89ABCDEF << 14
    assert word < 1 << dbg.ACCESS_W
    # address bits [2:0] sit at [4:2], where the capture puts the status
    assert (word >> 2) & 7 == 0xABC & 7 and (word >> 5) & 0x1FF == 0xABC >> 3
    assert dbg.unpack_access_update(word) == (dbg.OP_WRITE, 0xABC, 0x89ABCDEF)
    with pytest.raises(ValueError):
        dbg.pack_access(4, 0)
    with pytest.raises(ValueError):
        dbg.pack_access(dbg.OP_READ, 0x1000)


def test_access_capture_bits():
    rng = random.Random(5)
    for status in range(6):
        data = rng.getrandbits(32)
        word = dbg.pack_access_capture(status, data)
        expected = status << 2 | (data << 14 if status == dbg.STATUS_DONE else 0)
        assert word == expected
        assert dbg.unpack_access_capture(word) == (status, data if status == dbg.STATUS_DONE else 0)
    for bit in (0, 1, 5, 13, 46):
        with pytest.raises(ValueError):
            dbg.unpack_access_capture(1 << bit)


def test_ctrl_bits():
    assert dbg.pack_ctrl_capture() == 1 | 46 << 4
    assert dbg.pack_ctrl_capture(sticky_busy=1, outstanding=1) == 1 | 46 << 4 | 1 << 16 | 1 << 17
    fields = dbg.unpack_ctrl(1 | 46 << 4 | 1 << 17 | 1 << 31)
    assert fields == {"version": 1, "length": 46, "sticky_busy": 0, "outstanding": 1, "reserved": 1 << 31}
    assert dbg.ctrl_clear_value() == 0x80000000


def test_instructions():
    assert dbg.instruction_register(0b00001) == ("idcode", 32)
    assert dbg.instruction_register(0b01000) == ("ctrl", 32)
    assert dbg.instruction_register(0b01001) == ("access", 46)
    for code in set(range(32)) - {0b00001, 0b01000, 0b01001}:
        assert dbg.instruction_register(code) == ("bypass", 1)


def test_port_structs():
    word = dbg.pack_request(True, 0x050, 0x12)
    assert word == 1 << 44 | 0x050 << 32 | 0x12
    assert dbg.unpack_request(word) == (True, 0x050, 0x12)
    assert dbg.pack_response(True, 0) == 1 << 32
    assert dbg.unpack_response(0x1_0000_0005) == (True, 5)


def unlocked(build=rec.DEFAULT_BUILD):
    registers = dbg.Registers(build)
    registers.write(rec.REG_KEY, rec.KEY_FIRST)
    registers.write(rec.REG_KEY, rec.KEY_SECOND)
    assert not registers.locked
    return registers


def test_reset_reads_match_the_register_table():
    registers = dbg.Registers()
    for address, value in rec.REGISTER_RESET.items():
        assert registers.read(address) == (False, value), hex(address)
    for address in rec.WRITE_ONLY_REGISTERS:
        assert registers.read(address) == (False, 0)
    assert registers.read(0x090) == (True, 0)
    assert registers.read(0x002) == (True, 0)


def test_tagged_pop():
    registers = unlocked()
    assert registers.write(rec.REG_RQ_POP, 0) == (True, False)
    for record in range(3):
        registers.push(0x100 + record)
    assert registers.read(rec.REG_RQ_STATUS) == (False, 3)
    assert registers.read(rec.REG_RQ_DATA0) == (False, 0x100)

    # a wrong number, then the right one, then the same one again
    assert registers.write(rec.REG_RQ_POP, 1)[0]
    assert registers.write(rec.REG_RQ_POP, 0x1234500)[0] is False
    assert registers.write(rec.REG_RQ_POP, 0)[0]
    assert registers.read(rec.REG_RQ_STATUS) == (False, 2 | 1 << 16)
    assert registers.read(rec.REG_RQ_DATA0) == (False, 0x101)


def test_sequence_wraps():
    registers = unlocked()
    for number in range(300):
        registers.push(number)
        sequence = rec.RQ_STATUS_LAYOUT.get(registers.read(rec.REG_RQ_STATUS)[1], "sequence")
        assert sequence == number % 256
        assert registers.write(rec.REG_RQ_POP, (sequence + 1) % 256)[0]
        assert registers.write(rec.REG_RQ_POP, sequence | 0xFFFFFF00)[0] is False
    assert registers.popped == 300 and registers.sequence == 44
    registers.reset()
    assert registers.read(rec.REG_RQ_STATUS) == (False, 0x100)


def test_pop_while_locked_is_refused():
    registers = dbg.Registers()
    registers.push(7)
    assert registers.write(rec.REG_RQ_POP, 0) == (True, False)
    assert len(registers.queue) == 1


def test_key_across_requesters():
    registers = dbg.Registers()
    assert registers.write(rec.REG_KEY, rec.KEY_FIRST) == (False, False)
    assert registers.debug_access(dbg.OP_WRITE, rec.REG_KEY, rec.KEY_SECOND) == (dbg.STATUS_DONE, 0)
    assert not registers.locked

    # a debug write between the keys breaks the sequence and is refused while locked
    registers = dbg.Registers()
    registers.session_state = rec.SESSION_IDLE
    registers.write(rec.REG_KEY, rec.KEY_FIRST)
    assert registers.debug_access(dbg.OP_WRITE, rec.REG_BUDGET, 5) == (dbg.STATUS_ERROR, 0)
    assert registers.fault_status == 1 << rec.FAULT_KEY_SEQUENCE
    registers.write(rec.REG_KEY, rec.KEY_SECOND)
    assert registers.locked and registers.config["budget"] == 0xFFF

    # reads between the keys do not
    registers = dbg.Registers()
    registers.write(rec.REG_KEY, rec.KEY_FIRST)
    assert registers.debug_access(dbg.OP_READ, rec.REG_LOCK) == (dbg.STATUS_DONE, 1)
    registers.write(rec.REG_KEY, rec.KEY_SECOND)
    assert not registers.locked


def test_disabled_access_changes_nothing():
    registers = dbg.Registers()
    registers.write(rec.REG_KEY, rec.KEY_FIRST)
    assert registers.debug_access(dbg.OP_WRITE, rec.REG_BUDGET, 5, enabled=False) == (dbg.STATUS_DISABLED, 0)
    assert registers.debug_access(dbg.OP_READ, rec.REG_ID, enabled=False) == (dbg.STATUS_DISABLED, 0)
    assert registers.armed and registers.fault_status == 0
    for op in (dbg.OP_NONE, dbg.OP_RESERVED):
        assert registers.debug_access(op, rec.REG_KEY, rec.KEY_SECOND) is None
    assert registers.armed


def test_debug_errors_follow_apb():
    rng = random.Random(11)
    for build in (rec.DEFAULT_BUILD, rec.REDUCED_BUILD):
        registers = unlocked(build)
        for step in range(2000):
            registers.session_state = rng.choice([rec.SESSION_IDLE, rec.SESSION_ONLINE, rec.SESSION_BOOT])
            if rng.random() < 0.2 and len(registers.queue) < rec.RQ_DEPTH:
                registers.push(rng.getrandbits(128))
            address = rng.choice(list(dbg.MAPPED_REGISTERS) + [0x078, 0xFFC, 0x006])
            write = rng.random() < 0.5
            data = rng.choice([rng.getrandbits(32), registers.sequence, 1 << 8 | rng.getrandbits(5), 1])
            if address in (rec.REG_KEY, rec.REG_LOCK) and rng.random() < 0.8:
                continue
            apb = registers.snapshot()
            expected = apb.write(address, data)[0] if write else apb.read(address)[0]
            prediction = registers.predict_debug(dbg.OP_WRITE if write else dbg.OP_READ, address, data)
            status, value = registers.debug_access(dbg.OP_WRITE if write else dbg.OP_READ, address, data)
            assert (status, value) == prediction
            assert status == (dbg.STATUS_ERROR if expected else dbg.STATUS_DONE)
            if not write and not expected:
                assert value == apb.read(address)[1]
            if status == dbg.STATUS_ERROR or write:
                assert value == 0
            for name in dbg.Registers.STATE:
                assert getattr(registers, name) == getattr(apb, name), (step, name)


def test_snapshot_is_independent():
    registers = unlocked()
    registers.push(1)
    copy = registers.snapshot()
    copy.write(rec.REG_RQ_POP, 0)
    copy.write(rec.REG_BUDGET, 0)
    assert len(registers.queue) == 1 and registers.config["budget"] == 0xFFF


def test_accepted_start_makes_the_block_busy():
    registers = unlocked()
    registers.set_session(rec.SESSION_IDLE)
    assert registers.write(rec.REG_SESSION_CTRL, 1 << 8 | 17) == (True, False)
    assert registers.write(rec.REG_BUDGET, 1) == (False, False)
    assert registers.write(rec.REG_SESSION_CTRL, 1 << 8 | 3) == (False, False)
    assert registers.starting
    assert registers.debug_access(dbg.OP_WRITE, rec.REG_BUDGET, 2) == (dbg.STATUS_ERROR, 0)
    assert registers.debug_access(dbg.OP_WRITE, rec.REG_SESSION_CTRL, 1 << 8 | 3) == (dbg.STATUS_ERROR, 0)
    assert registers.write(rec.REG_RQ_THRESHOLD, 4) == (False, False)
    registers.set_session(rec.SESSION_ONLINE, 3)
    assert registers.write(rec.REG_BUDGET, 2) == (True, False)
    registers.set_session(rec.SESSION_IDLE)
    assert registers.write(rec.REG_BUDGET, 2) == (False, False)
    assert registers.config["budget"] == 2 and registers.config["queue_threshold"] == 4


def test_dump_config_word():
    registers = unlocked()
    registers.set_session(rec.SESSION_IDLE)
    assert registers.dump_word() == 0x400
    for address, value in ((rec.REG_DUMP_BASE, 0x80000000), (rec.REG_DUMP_SIZE, 0x1000), (rec.REG_DUMP_LIMIT, 9),
                           (rec.REG_DUMP_TIMEOUT, 0x77)):
        assert registers.write(address, value) == (False, False)
    assert registers.dump_word() == 0x80000000 << 69 | 0x1000 << 37 | 9 << 16 | 0x77
    assert registers.write(rec.REG_DUMP_LIMIT, (1 << 20) + 1) == (True, False)
    assert rec.DUMP_CONFIG_LAYOUT.get(registers.dump_word(), "limit") == 9


def test_boot_load():
    registers = dbg.Registers()
    registers.set_session(rec.SESSION_BOOT)
    registers.dump_ptr = 0x300
    registers.config["queue_threshold"] = 3
    header = {"budget": 0xAB, "reset_policy": 0x9A5A5A5A, "lock_timeout": 1, "clksel_timeout": 2,
              "quiesce_debounce": 3, "quiesce_timeout": 4}
    dump = {"base": 0x12345680, "size": 0x100000, "limit": 1 << 20, "timeout": 0xBEEF}
    assert registers.boot_load(header, dump) == {"dump_ptr_reset": 1}
    assert not registers.mismatch()

    # the header values and the dump configuration read back, the rest is kept
    reads = {rec.REG_BUDGET: 0xAB, rec.REG_RESET_POLICY: 0x9A5A5A5A, rec.REG_CLOCK_CFG: 0x00020001,
             rec.REG_QUIESCE_CFG: 0x00040003, rec.REG_DUMP_BASE: 0x12345680, rec.REG_DUMP_SIZE: 0x100000,
             rec.REG_DUMP_LIMIT: 1 << 20, rec.REG_DUMP_TIMEOUT: 0xBEEF, rec.REG_DUMP_PTR: 0,
             rec.REG_RQ_THRESHOLD: 3}
    for address, value in reads.items():
        assert registers.read(address) == (False, value), hex(address)
    assert registers.locked

    # an image without a dump buffer record loads the reset values
    registers.boot_load(header)
    assert registers.dump == rec.DUMP_CONFIG_RESET and registers.dump_word() == 0x400
    assert not registers.mismatch()
