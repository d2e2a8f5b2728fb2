import logging

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster

from model import records as rec

from .ports import reader

APB_SIGNALS = {
    "psel": "i_psel",
    "pwrite": "i_pwrite",
    "paddr": "i_paddr",
    "pwdata": "i_pwdata",
    "pready": "o_pready",
    "prdata": "o_prdata",
}
APB_OPTIONAL = {
    "penable": "i_penable",
    "pstrb": "i_pstrb",
    "pprot": "i_pprot",
    "pslverr": "o_pslverr",
}
POP_ATTEMPTS = 16


class Transfer:
    __slots__ = ("cycle", "address", "write", "data", "strobe", "error", "read_data", "waits")


class Apb:
    """Register access through the cocotbext-apb master, with random idle gaps between
    transfers and a monitor that checks the single wait state of every transfer."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.master = None
        self.gaps = (0, 3)
        self.transfers = []
        self.pending = 0

    def start(self):
        bus = Apb4Bus(self.dut, None, signals=APB_SIGNALS, optional_signals=APB_OPTIONAL)
        self.master = ApbMaster(bus, self.dut.i_clk, seednum=self.bench.seed)
        self.master.return_int = True
        self.master.log.setLevel(logging.WARNING)
        # the master would raise inside its own task; the monitor checks PSLVERR instead
        self.master.pslverr_present = False
        self._park()
        self.bench.start_task(self._monitor())

    # The master's bus process polls its queue at every clock edge. It is stopped while no
    # transfer is queued and started again, one edge ahead of the transfer, by the next one.
    def _park(self):
        if self.master._run_coroutine_obj is not None:
            self.master._run_coroutine_obj.cancel()
            self.master._run_coroutine_obj = None

    async def _resume(self):
        await RisingEdge(self.dut.i_clk)
        await self.master._run()

    async def _transfer(self, request):
        self.pending += 1
        if self.master._run_coroutine_obj is None:
            self.master._run_coroutine_obj = cocotb.start_soon(self._resume())
        try:
            return await request
        finally:
            self.pending -= 1
            self.bench.start_task(self._park_when_idle())

    async def _park_when_idle(self):
        # the bus process clears the bus at the edge after the transfer
        await RisingEdge(self.dut.i_clk)
        await FallingEdge(self.dut.i_clk)
        if not self.pending and not self.master.queue_tx:
            self._park()

    async def _gap(self):
        low, high = self.gaps
        for _ in range(self.bench.rng.randint(low, high)):
            await RisingEdge(self.dut.i_clk)

    async def _completed(self, count, address, error):
        for _ in range(4):
            if len(self.transfers) > count:
                break
            await FallingEdge(self.dut.i_clk)
        else:
            self.bench.error(f"APB transfer at {address:#x} not seen by the monitor")
            return None
        transfer = self.transfers[count]
        if error is not None and transfer.error != int(error):
            kind = "write" if transfer.write else "read"
            self.bench.error(f"APB {kind} of {address:#x}: PSLVERR {transfer.error}, expected {int(error)}")
        return transfer

    async def read(self, address, error=False):
        await self._gap()
        count = len(self.transfers)
        value = await self._transfer(self.master.read(address))
        await self._completed(count, address, error)
        return value

    async def write(self, address, value, error=False, strobe=0xF):
        await self._gap()
        count = len(self.transfers)
        await self.raw_write(address, value, strobe)
        return await self._completed(count, address, error)

    async def raw_write(self, address, value, strobe=0xF):
        """A write whose PSLVERR the caller judges from the monitored transfer."""
        await self._transfer(self.master.write(address, value, strb=strobe))

    async def _monitor(self):
        # setup cycle, then pready low in the first access cycle and high in the second
        dut = self.dut
        psel = reader(dut.i_psel)
        while True:
            await FallingEdge(dut.i_clk)
            if not psel():
                await RisingEdge(dut.i_psel)
                await FallingEdge(dut.i_clk)
            if self.bench.core_in_reset:
                continue
            transfer = Transfer()
            transfer.cycle = self.bench.cycle
            transfer.address = dut.i_paddr.value.to_unsigned()
            transfer.write = int(dut.i_pwrite.value)
            transfer.data = dut.i_pwdata.value.to_unsigned()
            transfer.strobe = dut.i_pstrb.value.to_unsigned()
            if int(dut.i_penable.value):
                self.bench.error(f"APB access phase without setup at {transfer.address:#x}")
            waits = 0
            while True:
                await FallingEdge(dut.i_clk)
                if not (int(dut.i_psel.value) and int(dut.i_penable.value)):
                    self.bench.error(f"APB master left transfer at {transfer.address:#x}")
                    break
                if int(dut.o_pready.value):
                    break
                waits += 1
                if waits > 4:
                    break
            if self.bench.core_in_reset:
                continue
            # a debug access taken first adds one wait state
            allowed = (1, 2) if self.bench.debugger else (1,)
            if waits not in allowed:
                self.bench.error(f"APB transfer at {transfer.address:#x} took {waits} wait states, not 1")
            transfer.waits = waits
            transfer.error = int(dut.o_pslverr.value)
            transfer.read_data = dut.o_prdata.value.to_unsigned()
            if transfer.error and not transfer.write and transfer.read_data:
                self.bench.error(f"APB read of {transfer.address:#x} with PSLVERR returned {transfer.read_data:#x}")
            self.transfers.append(transfer)
            await RisingEdge(dut.i_clk)

    async def read_at_release(self, address):
        """Release i_rst_n and put a read in its setup phase in the same cycle; returns the
        read data, PSLVERR and the wait states of the access phase."""
        dut = self.dut
        await RisingEdge(dut.i_clk)
        self.bench._set_core_reset(1)
        dut.i_psel.value = 1
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0
        dut.i_paddr.value = address
        dut.i_pstrb.value = 0
        await RisingEdge(dut.i_clk)
        dut.i_penable.value = 1
        waits = 0
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.o_pready.value) or waits > 8:
                break
            waits += 1
        data = dut.o_prdata.value.to_unsigned()
        error = int(dut.o_pslverr.value)
        await RisingEdge(dut.i_clk)
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        return data, error, waits

    async def hold_in_reset(self, address, cycles):
        """Present a read for some cycles while i_rst_n is low; returns whether o_pready rose."""
        dut = self.dut
        await RisingEdge(dut.i_clk)
        dut.i_psel.value = 1
        dut.i_paddr.value = address
        dut.i_pwrite.value = 0
        await RisingEdge(dut.i_clk)
        dut.i_penable.value = 1
        ready = False
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            ready |= bool(int(dut.o_pready.value))
        await RisingEdge(dut.i_clk)
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        return ready

    # register helpers
    async def unlock(self):
        await self.write(rec.REG_KEY, rec.KEY_FIRST)
        await self.write(rec.REG_KEY, rec.KEY_SECOND)
        locked = await self.read(rec.REG_LOCK)
        assert locked == 0, f"LOCK reads {locked:#x} after the key sequence"

    async def lock(self):
        await self.write(rec.REG_LOCK, 1)

    async def record_words(self):
        return [await self.read(rec.REG_RQ_DATA0 + 4 * i) for i in range(4)]

    async def pop(self, shared=None):
        """Head record of the result queue, popped; None when the queue is empty.

        A refused pop means that another requester popped the head in between, so the words
        are dropped and the head read again. Unless shared (by default, unless a debugger is
        attached) nothing else pops, and a refusal is an error.
        """
        if shared is None:
            shared = self.bench.debugger
        for _ in range(POP_ATTEMPTS):
            status = rec.RQ_STATUS_LAYOUT.unpack(await self.read(rec.REG_RQ_STATUS))
            if status["empty"]:
                assert status["level"] == 0, f"RQ_STATUS {status} is empty with a level"
                return None
            words = await self.record_words()
            await self._gap()
            count = len(self.transfers)
            await self.raw_write(rec.REG_RQ_POP, rec.RQ_POP_LAYOUT.pack(sequence=status["sequence"]))
            transfer = await self._completed(count, rec.REG_RQ_POP, None)
            if transfer is None:
                return None
            if not transfer.error:
                word = sum(value << (32 * i) for i, value in enumerate(words))
                return rec.ResultRecord.unpack(word)
            if not shared:
                self.bench.error(f"pop of head record {status['sequence']} refused, level {status['level']}")
        raise AssertionError(f"no pop of the result queue taken in {POP_ATTEMPTS} attempts")

    async def drain(self, limit=rec.RQ_DEPTH + 1):
        records = []
        for _ in range(limit):
            record = await self.pop()
            if record is None:
                return records
            records.append(record)
        raise AssertionError("the result queue did not drain")

    async def fault_status(self):
        return await self.read(rec.REG_FAULT_STATUS)

    async def boot_status(self):
        return rec.BOOT_STATUS_LAYOUT.unpack(await self.read(rec.REG_BOOT_STATUS))

    async def session_state(self):
        return rec.SESSION_STATUS_LAYOUT.unpack(await self.read(rec.REG_SESSION_STATUS))["state"]
