"""cocotb test of mbst_bira_alloc against the exhaustive allocator of the reference model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import bira
from model import records as rec

CAM_DEPTH = rec.CAM_ENTRIES
ROW_W = 12
BIT_W = 8
DATA_BITS = 144
CASES = int(os.environ.get("BIRA_ALLOC_CASES", "10000"))
DONE_LIMIT = 100


class Case:
    """CAM contents at a macro end, built by feeding failing reads to the model.

    The entries are entered while more spares are free than at the end. Fresh
    rows and bits then take spares as must-repairs, so the CAM can hold rows
    with more bits, and bits with more rows, than the final free spares."""

    def __init__(self, rng):
        self.rng = rng
        self.entry_rows = rng.choice([0, 1, 2, 2, 2])
        self.entry_columns = rng.choice([0, 1, 2, 3, 3, 4, 4])
        self.must_row_count = rng.randint(0, self.entry_rows) if rng.random() < 0.6 else 0
        self.must_column_count = rng.randint(0, self.entry_columns) if rng.random() < 0.6 else 0

        # spares already used by fuses
        bits = rng.sample(range(DATA_BITS), 40)
        rows = rng.sample(range(1 << ROW_W), 40)
        self.existing = rec.Repair.empty()
        for slot in rng.sample(range(rec.SPARE_ROWS), rec.SPARE_ROWS - self.entry_rows):
            self.existing.rows[slot] = rows.pop()
        for slot in rng.sample(range(rec.SPARE_COLUMNS), rec.SPARE_COLUMNS - self.entry_columns):
            self.existing.columns[slot] = bits.pop()

        # entries, each within the rules while they are entered
        row_pool = rows[: rng.randint(1, CAM_DEPTH)]
        bit_pool = bits[: rng.randint(2, 8)]
        fresh_rows = rows[8:]
        fresh_bits = bits[8:]
        target = rng.choice([0, 1] + [rng.randint(2, CAM_DEPTH)] * 4)
        self.cam = []
        for _ in range(40):
            if len(self.cam) == target:
                break
            row = rng.choice(row_pool)
            bit = rng.choice(bit_pool)
            row_bits = {b for r, b in self.cam if r == row} | {bit}
            bit_rows = {r for r, b in self.cam if b == bit} | {row}
            if (row, bit) in self.cam or len(row_bits) > self.entry_columns or len(bit_rows) > self.entry_rows:
                continue
            self.cam.append((row, bit))
        self.reads = [(row, 1 << bit) for row, bit in self.cam]

        # must-repair rows, then must-repair columns while the CAM has room
        free_rows = self.entry_rows
        free_columns = self.entry_columns
        for _ in range(self.must_row_count):
            mask = 0
            for _ in range(free_columns + 1):
                mask |= 1 << fresh_bits.pop()
            self.reads.append((fresh_rows.pop(), mask))
            free_rows -= 1
        self.must_column_count = min(
            self.must_column_count, free_columns if len(self.cam) + free_rows + 1 <= CAM_DEPTH else 0
        )
        for _ in range(self.must_column_count):
            bit = fresh_bits.pop()
            for _ in range(free_rows + 1):
                self.reads.append((fresh_rows.pop(), 1 << bit))
            free_columns -= 1
        self.free_rows = free_rows
        self.free_columns = free_columns

        self.analysis = bira.analyse(self.existing, self.reads, column_bits=0)
        assert not self.analysis.overflow
        assert len(self.analysis.must_rows) == self.must_row_count, "case generator: must rows"
        assert len(self.analysis.must_columns) == self.must_column_count, "case generator: must columns"

    def slots(self):
        """The entries in ascending slots with random gaps, and random contents in the empty slots."""
        places = sorted(self.rng.sample(range(CAM_DEPTH), len(self.cam)))
        valid = [0] * CAM_DEPTH
        rows = [self.rng.randrange(1 << ROW_W) for _ in range(CAM_DEPTH)]
        bits = [self.rng.randrange(DATA_BITS) for _ in range(CAM_DEPTH)]
        if self.cam and self.rng.random() < 0.5:
            # an empty slot that repeats a live row and bit
            row, bit = self.rng.choice(self.cam)
            slot = self.rng.randrange(CAM_DEPTH)
            rows[slot] = row
            bits[slot] = bit
        for place, (row, bit) in zip(places, self.cam):
            valid[place] = 1
            rows[place] = row
            bits[place] = bit
        return valid, rows, bits


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


@cocotb.test()
async def allocation_against_model(dut):
    """Random CAM contents and free spares against the exhaustive allocator."""
    rng = random.Random(int(os.environ.get("BIRA_SEED", "7")))
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await RisingEdge(dut.i_clk)

    outcomes = {}
    worst_latency = 0
    for index in range(CASES):
        case = Case(rng)
        valid, rows, bits = case.slots()
        dut.i_entry_valid.value = pack(valid, 1)
        dut.i_entry_row.value = pack(rows, ROW_W)
        dut.i_entry_bit.value = pack(bits, BIT_W)
        dut.i_free_rows.value = case.free_rows
        dut.i_free_columns.value = case.free_columns
        dut.i_start.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_start.value = 0
        # the inputs may change once the search has its copy
        dut.i_entry_valid.value = rng.getrandbits(CAM_DEPTH)
        dut.i_entry_row.value = rng.getrandbits(CAM_DEPTH * ROW_W)
        dut.i_entry_bit.value = rng.getrandbits(CAM_DEPTH * BIT_W)
        dut.i_free_rows.value = rng.randint(0, rec.SPARE_ROWS)
        dut.i_free_columns.value = rng.randint(0, rec.SPARE_COLUMNS)

        latency = 0
        while True:
            await ReadOnly()
            if int(dut.o_done.value):
                break
            latency += 1
            assert latency < DONE_LIMIT, f"case {index}: no done after {DONE_LIMIT} cycles"
            await RisingEdge(dut.i_clk)
        worst_latency = max(worst_latency, latency)

        analysis = case.analysis
        success = analysis.outcome != rec.REPAIR_UNREPAIRABLE
        label = f"case {index}: cam {case.cam}, free {case.free_rows} rows {case.free_columns} columns"
        assert int(dut.o_success.value) == int(success), f"{label}: success differs"
        outcomes[(success, len(analysis.chosen_rows))] = outcomes.get((success, len(analysis.chosen_rows)), 0) + 1
        if success:
            word = int(dut.o_rows.value)
            got_rows = []
            for slot in range(rec.SPARE_ROWS):
                field = word >> (slot * (ROW_W + 1))
                if field >> ROW_W & 1:
                    got_rows.append(field & ((1 << ROW_W) - 1))
            assert got_rows == analysis.chosen_rows, f"{label}: rows {got_rows}, model {analysis.chosen_rows}"

            entries = int(dut.o_column_entries.value)
            flagged = [slot for slot in range(CAM_DEPTH) if entries >> slot & 1]
            assert all(valid[slot] for slot in flagged), f"{label}: empty slot {flagged} chosen for a column"
            got_columns = sorted(bits[slot] for slot in flagged)
            assert got_columns == analysis.chosen_columns, (
                f"{label}: columns {got_columns}, model {analysis.chosen_columns}"
            )
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert not int(dut.o_done.value), f"case {index}: done repeated"
        await RisingEdge(dut.i_clk)

    dut._log.info(f"{CASES} cases, outcomes (success, rows): {sorted(outcomes.items())}")
    dut._log.info(f"longest search: done {worst_latency} cycles after the start cycle")
    assert len(outcomes) == 4, f"outcome classes not all reached: {outcomes}"
