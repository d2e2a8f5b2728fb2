#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import re
import subprocess
import sys
import time
from collections import Counter
from pathlib import Path

import numba
import numpy as np
from kyupy import logic_sim, sim as prims, verilog
from kyupy.techlib import TechLib

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from model import lbist  # noqa: E402

UNITS = ("march", "sched")
PATTERNS = 16384
FIRST_PATTERNS = 256
TARGET = 0.90
SEED = 0x9E37_79B9_7F4A_7C15
CHAINS = 128
CLOCK = "i_clk"

# RAM wrappers stay black boxes, and expose turns their ports into unit ports.
# Enables and synchronous resets of the flops are unmapped into gates, so
# they are faulted like any other logic.
YOSYS_SCRIPT = """
read_slang -D SYNTHESIS --ignore-assertions --blackboxed-module mbst_ram_1p --blackboxed-module mbst_ram_1r1w \
  --top {top} -f rtl/common/common.f -f rtl/{unit}/{unit}.f
synth -top {top} -flatten -noabc
dfflegalize -cell $_DFF_P_ x
abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX
opt_clean -purge
expose -evert t:mbst_ram*
opt_clean -purge
tee -o {stat} stat
write_verilog -noattr -noexpr {netlist}
"""

# kyupy 0.0.5 knows only a few foundry libraries, so Yosys's own gate cells
# are described here.
YOSYS_CELLS = TechLib(r"""
$_NOT_    input(A)     output(Y) Y=INV1(A) ;
$_BUF_    input(A)     output(Y) Y=BUF1(A) ;
$_AND_    input(A,B)   output(Y) Y=AND2(A,B) ;
$_NAND_   input(A,B)   output(Y) Y=NAND2(A,B) ;
$_OR_     input(A,B)   output(Y) Y=OR2(A,B) ;
$_NOR_    input(A,B)   output(Y) Y=NOR2(A,B) ;
$_XOR_    input(A,B)   output(Y) Y=XOR2(A,B) ;
$_XNOR_   input(A,B)   output(Y) Y=XNOR2(A,B) ;
$_ANDNOT_ input(A,B)   output(Y) BN=INV1(B) Y=AND2(A,BN) ;
$_ORNOT_  input(A,B)   output(Y) BN=INV1(B) Y=OR2(A,BN) ;
$_MUX_    input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_  input(D,C)   output(Q) Q=DFF(D,C) ;
""")

# input stuck-at value equivalent to an output stuck-at value, per primitive
EQUIVALENT = {
    prims.AND2: (0, 0),
    prims.NAND2: (0, 1),
    prims.OR2: (1, 1),
    prims.NOR2: (1, 0),
}


def drop_unread_aliases(circuit):
    """Removes the forks that only give a net another name and feed nothing.

    The netlist's assign statements become forks in kyupy. One that nothing reads keeps its stem
    from ever being scheduled, so the lines behind that stem would read no simulated value."""
    ios = set(circuit.io_nodes)
    removed = 0
    while True:
        empty = [
            fork
            for fork in circuit.forks.values()
            if fork not in ios and not any(line is not None for line in fork.outs)
        ]
        if not empty:
            return removed
        for fork in empty:
            for line in [line for line in fork.ins if line is not None]:
                line.remove()
            fork.remove()
            removed += 1


def clock_lines(circuit):
    """The clock input line and every fork branch below it, which the simulation leaves out."""
    stack = [line for node in circuit.io_nodes if node.name == CLOCK for line in node.outs if line is not None]
    lines = []
    while stack:
        line = stack.pop()
        lines.append(line.index)
        if line.reader.kind == "__fork__":
            stack += [branch for branch in line.reader.outs if branch is not None]
    return np.array(lines, dtype=np.int64)


def synthesize(unit, out):
    netlist = out / f"mbst_{unit}.v"
    script = out / f"mbst_{unit}.ys"
    stat = out / f"mbst_{unit}_stat.txt"
    script.write_text(YOSYS_SCRIPT.format(top=f"mbst_{unit}", unit=unit, netlist=netlist, stat=stat))
    result = subprocess.run(
        ["yosys", "-q", "-l", str(out / f"mbst_{unit}_yosys.log"), "-s", str(script)],
        cwd=ROOT,
        env=dict(os.environ, TMPDIR="/tmp"),
    )
    if result.returncode != 0:
        sys.exit(f"error: yosys failed on mbst_{unit}, see {out}/mbst_{unit}_yosys.log")
    return netlist


def pattern_bits(count):
    """Scan-in bits [strobe, chain] of the first count strobes after SEED."""
    states = np.empty(count, dtype=np.uint64)
    state = SEED
    for strobe in range(count):
        states[strobe] = state
        state = lbist.prpg_step(state)
    bits = np.empty((count, CHAINS), dtype=np.uint8)
    for chain, mask in enumerate(lbist.PHASE_MASKS[:CHAINS]):
        bits[:, chain] = np.bitwise_count(states & np.uint64(mask)) & 1

    # cross-check against the model's own phase shifter
    for strobe in range(64):
        word = lbist.phase_shift(int(states[strobe]), CHAINS)
        if any(bits[strobe, c] != (word >> c) & 1 for c in range(CHAINS)):
            sys.exit(f"error: phase shifter output differs from the model at strobe {strobe}")
    return bits


def load_patterns(simulator, pseudo_inputs):
    """Shifts PATTERNS loads of the PRPG into the pseudo-inputs, seen as 128 chains."""
    length = -(-len(pseudo_inputs) // CHAINS)
    stream = pattern_bits(PATTERNS * length).reshape(PATTERNS, length, CHAINS)

    # the bit entered at strobe k of a load ends at cell length-1-k
    reference = lbist.prpg_patterns(SEED, 2, length, CHAINS)
    if not np.array_equal(stream[:2, ::-1, :].transpose(0, 2, 1), reference):
        sys.exit("error: scan loads differ from the model")

    for position, location in enumerate(pseudo_inputs):
        chain, cell = position % CHAINS, position // CHAINS
        values = stream[:, length - 1 - cell, chain]
        simulator.s[0, location, 0] = np.packbits(values, bitorder="little")
    return length


def collapse(circuit, ops):
    """Equivalence classes of stuck-at faults (line, value) on every simulated line."""
    parent = {}

    def find(fault):
        root = fault
        while parent.setdefault(root, root) != root:
            root = parent[root]
        while fault != root:
            parent[fault], fault = root, parent[fault]
        return root

    def join(first, second):
        parent[find(first)] = find(second)

    lines = len(circuit.lines)
    for prim, output, *inputs in ops[:, :6]:
        inputs = [line for line in inputs if line < lines]
        if prim == prims.BUF1 and inputs and len(circuit.lines[output].driver.outs) == 1:
            for value in (0, 1):
                join((inputs[0], value), (output, value))
        elif prim == prims.INV1 and inputs:
            for value in (0, 1):
                join((inputs[0], value), (output, 1 - value))
        elif prim in EQUIVALENT:
            input_value, output_value = EQUIVALENT[prim]
            for line in inputs:
                join((line, input_value), (output, output_value))

    classes = {}
    for output in ops[:, 1]:
        for value in (0, 1):
            classes.setdefault(find((output, value)), (output, value))
    return list(classes.values())


@numba.njit
def fanout_rows(first, ops, reader_start, reader_rows, stamp, generation):
    stamp[first] = generation
    queue = [first]
    head = 0
    while head < len(queue):
        line = ops[queue[head], 1]
        head += 1
        for index in range(reader_start[line], reader_start[line + 1]):
            row = reader_rows[index]
            if stamp[row] != generation:
                stamp[row] = generation
                queue.append(row)
    rows = np.array(queue)
    rows.sort()
    return rows


# state shared with the forked workers
SHARED = {}


def detects(simulator, good, cone, line, value):
    simulator.ops = cone
    simulator.c_prop(fault_line=line, fault_model=value)
    lines = cone[:, 1]
    seen = simulator.c_locs[lines[SHARED["observed"][lines]]]
    detected = bool((simulator.c[seen] != good[seen]).any())
    simulator.c[simulator.c_locs[lines]] = good[simulator.c_locs[lines]]
    return detected


def simulate(faults):
    ops, reader_start, reader_rows, row_of, observed = (
        SHARED[key] for key in ("ops", "reader_start", "reader_rows", "row_of", "observed")
    )
    stamp = np.zeros(len(ops), dtype=np.int64)
    results = []
    for generation, (line, value) in enumerate(faults, start=1):
        rows = fanout_rows(row_of[line], ops, reader_start, reader_rows, stamp, generation)
        cone = ops[rows]

        # most faults fall to the first patterns, so those run alone first
        detected = any(detects(simulator, good, cone, line, value) for simulator, good in SHARED["passes"])

        # nearest output by logic level, for the report
        nearest = -1
        seen = observed[cone[:, 1]]
        if not detected and seen.any():
            levels = np.searchsorted(SHARED["level_stops"], rows[seen], side="right")
            outputs = cone[seen, 1]
            nearest = int(outputs[np.lexsort((outputs, levels))[0]])
        results.append((detected, nearest))
    return results


def line_name(circuit, index):
    line = circuit.lines[index]
    if line.driver.kind == "__fork__":
        return f"{line.driver.name} -> {line.reader.name}"
    if line.reader.kind == "__fork__":
        return line.reader.name
    return f"{line.driver.name} -> {line.reader.name}"


def output_name(node):
    """Port name, or the register name for a flop (its output net)."""
    if "dff" in node.kind.lower():
        return node.outs[0].reader.name
    return node.name


def run_unit(unit, out, jobs):
    started = time.time()
    netlist = synthesize(unit, out)
    synthesized = time.time()

    circuit = verilog.load(netlist, tlib=YOSYS_CELLS)
    circuit.resolve_tlib_cells(YOSYS_CELLS)

    # node removal renumbers nodes, so the flop order is taken from the netlist first
    flop_order = [node.name for node in circuit.s_nodes if "dff" in node.kind.lower()]
    aliases = drop_unread_aliases(circuit)
    first = logic_sim.LogicSim(circuit, sims=FIRST_PATTERNS, m=2)
    full = logic_sim.LogicSim(circuit, sims=PATTERNS, m=2)
    if not np.array_equal(first.ops, full.ops):
        sys.exit("error: the two simulators scheduled the netlist differently")
    reads = full.ops[:, 2:6].ravel()
    reads = reads[reads < len(circuit.lines)]
    reads = reads[~np.isin(reads, clock_lines(circuit))]
    unplaced = np.count_nonzero(full.c_locs[reads] < 0)
    if unplaced:
        sys.exit(f"error: {unplaced} gate inputs of mbst_{unit} read a line that is never simulated")

    # pseudo-inputs: input ports in port-list order without the clock, then flops in netlist order
    nodes = circuit.s_nodes
    flop_index = {node.name: index for index, node in enumerate(nodes) if "dff" in node.kind.lower()}
    pseudo_inputs = [index for index, node in enumerate(nodes) if node.kind == "input" and node.name != CLOCK]
    pseudo_inputs += [flop_index[name] for name in flop_order]
    length = load_patterns(full, pseudo_inputs)
    first.s[0, :, 0] = full.s[0, :, 0, : FIRST_PATTERNS // 8]
    passes = []
    for simulator in (first, full):
        simulator.s_to_c()
        simulator.c_prop()
        passes.append((simulator, simulator.c.copy()))

    ops = full.ops
    row_of = np.full(full.c_locs_len, -1, dtype=np.int64)
    row_of[ops[:, 1]] = np.arange(len(ops))
    observed = np.zeros(full.c_locs_len, dtype=np.bool_)
    observed[[node.ins[0].index for node in nodes if len(node.ins) > 0]] = True
    reads = ops[:, 2:6].ravel()
    readers = np.repeat(np.arange(len(ops)), 4)[reads < len(circuit.lines)]
    reads = reads[reads < len(circuit.lines)]
    order = np.argsort(reads, kind="stable")
    reader_start = np.searchsorted(reads[order], np.arange(full.c_locs_len + 1))
    faults = collapse(circuit, ops)
    loaded = time.time()

    SHARED.update(
        passes=passes,
        ops=ops,
        reader_start=reader_start,
        reader_rows=readers[order],
        row_of=row_of,
        observed=observed,
        level_stops=full.level_stops,
    )
    batches = [faults[start::jobs] for start in range(jobs)]
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        results = pool.map(simulate, batches)
    outcome = {}
    for batch, result in zip(batches, results):
        outcome.update(zip(batch, result))
    simulated = time.time()

    undetected = [fault for fault in faults if not outcome[fault][0]]
    coverage = 1 - len(undetected) / len(faults)
    report = out / f"mbst_{unit}_undetected.txt"
    groups = Counter()
    good = passes[1][1]
    with open(report, "w") as handle:
        for line, value in undetected:
            values = good[full.c_locs[line]]
            excited = bool(values.any() if value == 0 else (values != 255).any())
            observation = outcome[(line, value)][1]
            where = "no output"
            if observation >= 0:
                where = re.sub(r"\[\d+\]", "", output_name(circuit.lines[observation].reader))
            cause = "propagated to no output" if excited else f"never driven to {1 - value}"
            groups[(cause, where)] += 1
            handle.write(f"{line_name(circuit, line)} stuck-at-{value}: {cause} (nearest output {where})\n")

    flops = sum(1 for node in nodes if "dff" in node.kind.lower())
    print(
        f"mbst_{unit}: {len(circuit.cells) - flops} gates, {flops} flops, {len(pseudo_inputs)} pseudo-inputs"
        f" in {CHAINS} chains of {length}, {aliases} unread net aliases dropped"
    )
    print(
        f"mbst_{unit}: {len(faults)} collapsed faults, {len(faults) - len(undetected)} detected,"
        f" coverage {100 * coverage:.2f}% (target {100 * TARGET:.0f}%)"
    )
    print(f"mbst_{unit}: {len(undetected)} undetected faults listed in {report}")
    for (cause, where), count in groups.most_common(10):
        print(f"  {count:7d} {cause}, nearest output {where}")
    print(
        f"mbst_{unit}: synthesis {synthesized - started:.0f} s, netlist load and good simulation"
        f" {loaded - synthesized:.0f} s, fault simulation {simulated - loaded:.0f} s"
    )
    return coverage


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", choices=UNITS)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "fault_coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    out = args.out.resolve()
    missed = [f"mbst_{unit}" for unit in args.units or UNITS if run_unit(unit, out, args.jobs) < TARGET]
    if missed:
        sys.exit(f"error: stuck-at coverage below {100 * TARGET:.0f}% in {', '.join(missed)}")


if __name__ == "__main__":
    main()
