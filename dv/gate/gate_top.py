import logging
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from env import offline
from env.bench import CORE_PERIOD_PS, PLL_OBS_PERIOD_PS, REF_PERIOD_PS, RESETS, Bench
from env.scenario import Scenario
from model import records as rec

CYCLE_NS = 2.5
OSC_PERIOD_PS = 40_000
TCK_PERIOD_PS = 20_000
TCK_RESET_EDGES = 6
RESET_OSC_CYCLES = 6
SETTLE_CYCLES = 64
log = logging.getLogger("cocotb.gate")

# Outputs that carry data only while a qualifier is asserted. Every other output
# is a control output and must be 0 or 1 from reset on.
DATA_OUTPUTS = {
    "o_prdata": "o_pready",
    "o_arid": "o_arvalid",
    "o_araddr": "o_arvalid",
    "o_arlen": "o_arvalid",
    "o_arsize": "o_arvalid",
    "o_arburst": "o_arvalid",
    "o_arlock": "o_arvalid",
    "o_arcache": "o_arvalid",
    "o_arprot": "o_arvalid",
    "o_awid": "o_awvalid",
    "o_awaddr": "o_awvalid",
    "o_awlen": "o_awvalid",
    "o_awsize": "o_awvalid",
    "o_awburst": "o_awvalid",
    "o_awlock": "o_awvalid",
    "o_awcache": "o_awvalid",
    "o_awprot": "o_awvalid",
    "o_wdata": "o_wvalid",
    "o_wstrb": "o_wvalid",
    "o_wlast": "o_wvalid",
    "o_scan_in": "o_shift",
    "o_mem_sel": "o_mem_en",
    "o_mem_addr": "o_mem_en",
    "o_mem_wdata": "o_mem_we",
    "o_rep_data": "o_rep_shift",
    "o_fuse_prog_data": "o_fuse_prog_valid",
    "o_tdo": "o_tdo_en",
}

# The debug port between the bridge and the register block is checked like the
# top-level outputs, as the ports of the two unit instances.
DEBUG_PORTS = {
    "u_jtag.o_dbg_valid": None,
    "u_jtag.o_dbg_request": "u_jtag.o_dbg_valid",
    "u_regs.o_dbg_ready": None,
    "u_regs.o_dbg_response": "u_regs.o_dbg_ready",
}


async def osc_cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.i_osc_clk)


def drive_inputs_for_reset(dut):
    """Every input low, which asserts every reset, except TMS. TCK stays stopped at 0 and
    TRST low, and TMS is high so that the TAP may leave reset at the release."""
    for handle in ports(dut, "i_"):
        handle.value = 0
    dut.i_tms.value = 1


async def reset_from_x(dut, osc_cycles_held=RESET_OSC_CYCLES):
    """Drive the inputs as for reset and toggle the clocks by hand with every reset asserted.
    The testbench agents sample outputs from the first edge, so they start only after this."""
    drive_inputs_for_reset(dut)
    half_periods = {
        dut.i_clk: CORE_PERIOD_PS // 2,
        dut.i_ref_clk: REF_PERIOD_PS // 2,
        dut.i_pll_obs_clk: PLL_OBS_PERIOD_PS // 2,
        dut.i_osc_clk: OSC_PERIOD_PS // 2,
    }
    step = 250
    for time_ps in range(step, osc_cycles_held * OSC_PERIOD_PS + step, step):
        await Timer(step, "ps")
        for clock, half in half_periods.items():
            if time_ps % half == 0:
                clock.value = int(not int(clock.value))
    for clock in half_periods:
        clock.value = 0
    await Timer(1, "ns")


def ports(dut, prefix):
    return sorted((handle for handle in dut if handle._name.startswith(prefix)), key=lambda handle: handle._name)


def unknown_bits(handle):
    return sum(1 for bit in str(handle.value) if bit not in "01")


def debug_ports(dut):
    """The debug port nets by name. A missing net fails the test, so the check cannot pass
    unseen on a netlist whose instances were renamed."""
    handles = {}
    for name in DEBUG_PORTS:
        handle = dut
        for part in name.split("."):
            handle = getattr(handle, part, None)
            assert handle is not None, f"{name} not found in the netlist"
        handles[name] = handle
    return handles


def unknown_outputs(dut):
    """Control outputs with X or Z bits, and the same count for the data outputs."""
    control = {}
    data = {}
    named = [(handle._name, handle, handle._name in DATA_OUTPUTS) for handle in ports(dut, "o_")]
    named += [(name, handle, DEBUG_PORTS[name] is not None) for name, handle in debug_ports(dut).items()]
    for name, handle, is_data in named:
        count = unknown_bits(handle)
        if count:
            (data if is_data else control)[name] = count
    return control, data


@cocotb.test(timeout_time=2_000 * CYCLE_NS, timeout_unit="ns")
async def outputs_known_after_reset(dut):
    """From an all-X start, every control output is known once the resets have been applied,
    and stays known after they are released."""
    started = time.monotonic()
    inputs = ports(dut, "i_")
    drive_inputs_for_reset(dut)
    assert len(inputs) > 30 and len(ports(dut, "o_")) > 30, "top-level ports not found in the netlist"
    initial, _ = unknown_outputs(dut)

    # every domain held for several cycles of its own, slowest, clock
    Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps").start(start_high=False)
    Clock(dut.i_ref_clk, REF_PERIOD_PS, unit="ps").start(start_high=False)
    Clock(dut.i_pll_obs_clk, PLL_OBS_PERIOD_PS, unit="ps").start(start_high=False)
    Clock(dut.i_osc_clk, OSC_PERIOD_PS, unit="ps").start(start_high=False)
    reset_end = cocotb.start_soon(osc_cycles(dut, RESET_OSC_CYCLES))
    cycle = 0
    first_known = None
    while not reset_end.done():
        await FallingEdge(dut.i_clk)
        cycle += 1
        in_reset, data_in_reset = unknown_outputs(dut)
        if in_reset:
            first_known = None
        elif first_known is None:
            first_known = cycle

    for domain in ("ref", "osc", "pll"):
        reset, clock = RESETS[domain]
        await RisingEdge(getattr(dut, clock))
        getattr(dut, reset).value = 1
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    dut.i_trst_n.value = 1
    for _ in range(SETTLE_CYCLES):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    released, data_released = unknown_outputs(dut)

    # TCK started with TMS high keeps the TAP in Test-Logic-Reset, so TDO stays disabled and
    # no debug access is raised
    tck = Clock(dut.i_tck, TCK_PERIOD_PS, unit="ps")
    tck.start(start_high=False)
    clocked = {}
    tdo_enabled = 0
    debug_raised = 0
    debug = debug_ports(dut)
    for _ in range(TCK_RESET_EDGES):
        await FallingEdge(dut.i_tck)
        await Timer(TCK_PERIOD_PS // 4, "ps")
        control, _ = unknown_outputs(dut)
        clocked.update(control)
        tdo_enabled += str(dut.o_tdo_en.value) == "1"
        debug_raised += str(debug["u_jtag.o_dbg_valid"].value) == "1"
    tck.stop()
    dut.i_tck.value = 0

    log.info("control outputs with unknown bits: %d before reset, %d at the end of reset, %d after release",
             len(initial), len(in_reset), len(released))
    log.info("control outputs known from core cycle %s of %d in reset", first_known, cycle)
    log.info("data outputs with unknown bits in reset: %s", data_in_reset or "none")
    log.info("data outputs with unknown bits after release: %s", data_released or "none")
    log.info("control outputs with unknown bits over %d TCK cycles with TMS high: %d",
             TCK_RESET_EDGES, len(clocked))
    log.info("reset check took %.0f s", time.monotonic() - started)
    assert initial, "no output was unknown before reset, so the simulation did not start from X"
    assert not in_reset, f"control outputs unknown in reset (unknown bits): {in_reset}"
    assert not released, f"control outputs unknown after reset (unknown bits): {released}"
    assert not clocked, f"control outputs unknown with TCK running in Test-Logic-Reset: {clocked}"
    assert not tdo_enabled, f"o_tdo_en high at {tdo_enabled} TCK falling edges in Test-Logic-Reset"
    assert not debug_raised, f"o_dbg_valid high at {debug_raised} TCK falling edges without an access"


@cocotb.test(timeout_time=40_000 * CYCLE_NS, timeout_unit="ns")
async def bypass_boot_and_id(dut):
    """Boot from a bypass header, then read the ID and build registers."""
    started = time.monotonic()
    await reset_from_x(dut)
    bench = Bench(dut, seed=7)
    scenario = Scenario(rec.DEFAULT_BUILD, bypass=1)
    boot = scenario.boot()
    assert boot.bypass and boot.valid

    await offline.start(bench, scenario, irq=0)
    status = await offline.wait_boot(bench, 20_000)
    boot_cycles = bench.cycle
    problems = []
    if rec.BOOT_STATUS_LAYOUT.pack(**status) != boot.boot_status():
        problems.append(f"BOOT_STATUS {status}, model {rec.BOOT_STATUS_LAYOUT.unpack(boot.boot_status())}")
    await bench.until(lambda: dut.o_part_rst_req.value.to_unsigned() == 0, 3_000, "partition release")

    ident = await bench.apb.read(rec.REG_ID)
    if ident != rec.ID_VALUE:
        problems.append(f"ID reads {ident:#010x}, expected {rec.ID_VALUE:#010x}")
    build = await bench.apb.read(rec.REG_BUILD)
    if build != rec.DEFAULT_BUILD.build_register():
        problems.append(f"BUILD reads {build:#x}, expected {rec.DEFAULT_BUILD.build_register():#x}")
    if any(bench.scan.shifts) or any(bench.memory.reads):
        problems.append("test activity after a bypass header")

    elapsed = time.monotonic() - started
    log.info("boot done by cycle %d, test ended at cycle %d, %.0f s, %.1f cycles/s",
             boot_cycles, bench.cycle, elapsed, bench.cycle / elapsed)
    bench.check()
    assert not problems, "; ".join(problems)
