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
from types import SimpleNamespace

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
MAX_SEEDS = 512
MAX_PATTERNS_PER_SEED = 256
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


def prpg_steps(states, count):
    """count successive states of each seed in states, as an array [seed, step]."""
    states = np.asarray(states, dtype=np.uint64)
    out = np.empty((len(states), count), dtype=np.uint64)
    feedback = np.uint64(lbist.PRPG_FEEDBACK)
    for step in range(count):
        out[:, step] = states
        states = (states << np.uint64(1)) ^ np.where(states >> np.uint64(63), feedback, np.uint64(0))
    return out


def phase_bits(states):
    """Scan-in bits [..., chain] of an array of PRPG states."""
    bits = np.empty(states.shape + (CHAINS,), dtype=np.uint8)
    for chain, mask in enumerate(lbist.PHASE_MASKS[:CHAINS]):
        bits[..., chain] = np.bitwise_count(states & np.uint64(mask)) & 1
    return bits


def load_stream(seeds, patterns_per_seed, length):
    """Scan-in bits [pattern, strobe, chain] of a run that starts each seed in turn.

    Seed i is loaded at the first strobe of pattern i * patterns_per_seed, and the PRPG steps
    once per strobe in between, as LBIST reseeding does."""
    states = prpg_steps(seeds, patterns_per_seed * length)
    bits = phase_bits(states)
    return bits.reshape(len(seeds) * patterns_per_seed, length, CHAINS)


def check_stream(seeds, stream):
    """Compares the first strobes after each of a few seeds with the model's phase shifter."""
    stream = stream.reshape(len(seeds), -1, CHAINS)
    strobes = min(stream.shape[1], 64)
    for index, seed in enumerate(seeds[:4]):
        words = lbist.scan_in_stream(int(seed), strobes, CHAINS)
        for strobe, word in enumerate(words):
            if any(stream[index, strobe, c] != (word >> c) & 1 for c in range(CHAINS)):
                sys.exit(f"error: phase shifter output differs from the model at strobe {strobe} of seed {seed:#x}")


def check_reseeding(seeds, patterns_per_seed, length, stream):
    """Compares the loads of the first seeds with the model's reseeded test of two random patterns.

    The reloads do not depend on N, so a short test is enough."""
    count = min(len(seeds), 3)
    first = 2
    reloads = {(first + index * patterns_per_seed) * length: int(seeds[index]) for index in range(count)}
    strobes = (first + count * patterns_per_seed) * length
    words = lbist.scan_in_stream(SEED, strobes, CHAINS, reloads=reloads)[first * length :]
    ours = stream[: count * patterns_per_seed].reshape(-1, CHAINS)
    for strobe, word in enumerate(words):
        if any(ours[strobe, c] != (word >> c) & 1 for c in range(CHAINS)):
            sys.exit(f"error: reseeded scan-in differs from the model at strobe {strobe} after the first reload")


def set_loads(simulator, pseudo_inputs, stream):
    """Places the loads of a stream [pattern, strobe, chain] on the pseudo-inputs, seen as 128 chains."""
    length = stream.shape[1]
    for position, location in enumerate(pseudo_inputs):
        chain, cell = position % CHAINS, position // CHAINS
        # the bit entered at strobe k of a load ends at cell length-1-k
        values = stream[:, length - 1 - cell, chain]
        simulator.s[0, location, 0] = np.packbits(values, bitorder="little")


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


def cone_of(line, stamp, generation):
    ops = SHARED["ops"]
    rows = fanout_rows(SHARED["row_of"][line], ops, SHARED["reader_start"], SHARED["reader_rows"], stamp, generation)
    return rows, ops[rows]


def differences(simulator, good, valid, cone, line, value):
    """Packed patterns in which a fault changes a unit output or flop input."""
    simulator.ops = cone
    simulator.c_prop(fault_line=line, fault_model=value)
    lines = cone[:, 1]
    seen = simulator.c_locs[lines[SHARED["observed"][lines]]]
    changed = np.bitwise_or.reduce(simulator.c[seen, 0] ^ good[seen, 0], axis=0) & valid
    simulator.c[simulator.c_locs[lines]] = good[simulator.c_locs[lines]]
    return changed


def simulate(faults):
    ops, observed = SHARED["ops"], SHARED["observed"]
    stamp = np.zeros(len(ops), dtype=np.int64)
    results = []
    for generation, (line, value) in enumerate(faults, start=1):
        rows, cone = cone_of(line, stamp, generation)

        # most faults fall to the first patterns, so those run alone first
        detected = any(differences(*run, cone, line, value).any() for run in SHARED["passes"])

        # nearest output by logic level, for the report
        nearest = -1
        seen = observed[cone[:, 1]]
        if not detected and seen.any():
            levels = np.searchsorted(SHARED["level_stops"], rows[seen], side="right")
            outputs = cone[seen, 1]
            nearest = int(outputs[np.lexsort((outputs, levels))[0]])
        results.append((detected, nearest))
    return results


def detections(faults):
    """Packed patterns of the one pass that detect each fault."""
    stamp = np.zeros(len(SHARED["ops"]), dtype=np.int64)
    (run,) = SHARED["passes"]
    return [
        differences(*run, cone_of(line, stamp, generation)[1], line, value)
        for generation, (line, value) in enumerate(faults, start=1)
    ]


def fault_simulate(worker, faults, passes, jobs):
    """Runs a worker over the faults in forked processes, with the passes shared."""
    SHARED["passes"] = passes
    batches = [faults[start::jobs] for start in range(jobs)]
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        results = pool.map(worker, batches)
    outcome = {}
    for batch, result in zip(batches, results):
        outcome.update(zip(batch, result))
    return outcome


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


def prepare(unit, out):
    """Maps a unit and reads it into kyupy, with its pseudo-inputs, fanout index and collapsed faults."""
    started = time.time()
    netlist = synthesize(unit, out)
    synthesized = time.time()

    circuit = verilog.load(netlist, tlib=YOSYS_CELLS)
    circuit.resolve_tlib_cells(YOSYS_CELLS)

    # node removal renumbers nodes, so the flop order is taken from the netlist first
    flop_order = [node.name for node in circuit.s_nodes if "dff" in node.kind.lower()]
    aliases = drop_unread_aliases(circuit)
    schedule = logic_sim.LogicSim(circuit, sims=8, m=2)
    reads = schedule.ops[:, 2:6].ravel()
    reads = reads[reads < len(circuit.lines)]
    reads = reads[~np.isin(reads, clock_lines(circuit))]
    unplaced = np.count_nonzero(schedule.c_locs[reads] < 0)
    if unplaced:
        sys.exit(f"error: {unplaced} gate inputs of mbst_{unit} read a line that is never simulated")

    # pseudo-inputs: input ports in port-list order without the clock, then flops in netlist order
    nodes = circuit.s_nodes
    flop_index = {node.name: index for index, node in enumerate(nodes) if "dff" in node.kind.lower()}
    pseudo_inputs = [index for index, node in enumerate(nodes) if node.kind == "input" and node.name != CLOCK]
    pseudo_inputs += [flop_index[name] for name in flop_order]
    length = -(-len(pseudo_inputs) // CHAINS)

    ops = schedule.ops
    row_of = np.full(schedule.c_locs_len, -1, dtype=np.int64)
    row_of[ops[:, 1]] = np.arange(len(ops))
    observed = np.zeros(schedule.c_locs_len, dtype=np.bool_)
    observed[[node.ins[0].index for node in nodes if len(node.ins) > 0]] = True
    reads = ops[:, 2:6].ravel()
    readers = np.repeat(np.arange(len(ops)), 4)[reads < len(circuit.lines)]
    reads = reads[reads < len(circuit.lines)]
    order = np.argsort(reads, kind="stable")
    reader_start = np.searchsorted(reads[order], np.arange(schedule.c_locs_len + 1))
    SHARED.update(
        ops=ops,
        reader_start=reader_start,
        reader_rows=readers[order],
        row_of=row_of,
        observed=observed,
        level_stops=schedule.level_stops,
    )
    return SimpleNamespace(
        unit=unit,
        circuit=circuit,
        schedule=schedule,
        pseudo_inputs=pseudo_inputs,
        length=length,
        flops=len(flop_order),
        aliases=aliases,
        faults=collapse(circuit, ops),
        synthesis_time=synthesized - started,
        load_time=time.time() - synthesized,
    )


def good_pass(setup, stream, simulator=None):
    """A simulator loaded with a stream [pattern, strobe, chain], its good values and valid pattern bits."""
    sims = -(-len(stream) // 8) * 8
    if simulator is None or simulator.sims != sims:
        simulator = logic_sim.LogicSim(setup.circuit, sims=sims, m=2)
        if not np.array_equal(simulator.ops, setup.schedule.ops):
            sys.exit("error: two simulators scheduled the netlist differently")
    simulator.ops = setup.schedule.ops
    set_loads(simulator, setup.pseudo_inputs, stream)
    simulator.s_to_c()
    simulator.c_prop()
    valid = np.packbits(np.arange(simulator.sims) < len(stream), bitorder="little")
    return simulator, simulator.c.copy(), valid


def random_passes(setup):
    """The first FIRST_PATTERNS patterns alone, then all PATTERNS, from SEED."""
    stream = load_stream([SEED], PATTERNS, setup.length)

    # the bit entered at strobe k of a load ends at cell length-1-k
    reference = lbist.prpg_patterns(SEED, 2, setup.length, CHAINS)
    if not np.array_equal(stream[:2, ::-1, :].transpose(0, 2, 1), reference):
        sys.exit("error: scan loads differ from the model")
    check_stream([SEED], stream)
    return [good_pass(setup, stream[:FIRST_PATTERNS]), good_pass(setup, stream)]


def seed_path(folder, unit):
    return folder / f"seeds_{unit}.txt"


def read_seeds(path):
    """Patterns per seed and seeds of a seed file."""
    period = None
    seeds = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        words = text.split("#")[0].split()
        if not words:
            continue
        if words[0] == "patterns_per_seed" and len(words) == 2:
            period = int(words[1])
        elif len(words) == 1:
            seeds.append(int(words[0], 16))
        else:
            sys.exit(f"error: {path}:{number}: unexpected line")
    if period is None or period & (period - 1) or not 1 <= period <= MAX_PATTERNS_PER_SEED:
        sys.exit(f"error: {path} gives no patterns_per_seed that is a power of two up to {MAX_PATTERNS_PER_SEED}")
    if len(seeds) > MAX_SEEDS or not all(0 < seed < 1 << 64 for seed in seeds):
        sys.exit(f"error: {path} holds more than {MAX_SEEDS} seeds, or a seed that is zero or wider than 64 bits")
    return period, seeds


def line_values(run, taken=None):
    """Whether each line is ever 0 and ever 1 in a pass, joined with earlier values."""
    simulator, good, valid = run
    ever = np.zeros((2, len(good)), dtype=np.bool_)
    for start in range(0, len(good), 4096):
        values = good[start : start + 4096, 0]
        ever[0, start : start + 4096] = ((values & valid) != valid).any(axis=1)
        ever[1, start : start + 4096] = (values & valid).any(axis=1)
    ever = ever[:, np.maximum(simulator.c_locs, 0)]
    return ever if taken is None else ever | taken


def report(setup, out, outcome, taken):
    """Writes the undetected faults and prints their ten largest classes."""
    circuit = setup.circuit
    undetected = [fault for fault in setup.faults if not outcome[fault][0]]
    listing = out / f"mbst_{setup.unit}_undetected.txt"
    groups = Counter()
    with open(listing, "w") as handle:
        for line, value in undetected:
            observation = outcome[(line, value)][1]
            where = "no output"
            if observation >= 0:
                where = re.sub(r"\[\d+\]", "", output_name(circuit.lines[observation].reader))
            cause = "propagated to no output" if taken[1 - value, line] else f"never driven to {1 - value}"
            groups[(cause, where)] += 1
            handle.write(f"{line_name(circuit, line)} stuck-at-{value}: {cause} (nearest output {where})\n")
    print(f"mbst_{setup.unit}: {len(undetected)} undetected faults listed in {listing}")
    for (cause, where), count in groups.most_common(10):
        print(f"  {count:7d} {cause}, nearest output {where}")


def run_unit(unit, out, jobs, seed_file):
    setup = prepare(unit, out)
    started = time.time()
    passes = random_passes(setup)
    outcome = fault_simulate(simulate, setup.faults, passes, jobs)
    taken = line_values(passes[-1])
    simulated = time.time()

    gates = len(setup.circuit.cells) - setup.flops
    print(
        f"mbst_{unit}: {gates} gates, {setup.flops} flops, {len(setup.pseudo_inputs)} pseudo-inputs"
        f" in {CHAINS} chains of {setup.length}, {setup.aliases} unread net aliases dropped"
    )
    total = len(setup.faults)
    detected = sum(1 for fault in setup.faults if outcome[fault][0])
    coverage = detected / total
    print(
        f"mbst_{unit}: {total} collapsed faults, {detected} detected by {PATTERNS} random patterns,"
        f" coverage {100 * coverage:.2f}% (target {100 * TARGET:.0f}%)"
    )

    # stored seeds, simulated on the faults the random patterns leave
    period, seeds = read_seeds(seed_file)
    stream = load_stream(seeds, period, setup.length)
    check_stream(seeds, stream)
    check_reseeding(seeds, period, setup.length, stream)
    del passes[:]
    left = [fault for fault in setup.faults if not outcome[fault][0]]
    if seeds:
        run = good_pass(setup, stream)
        outcome.update(fault_simulate(simulate, left, [run], jobs))
        taken = line_values(run, taken)
    added = sum(1 for fault in left if outcome[fault][0])
    print(
        f"mbst_{unit}: {len(seeds)} stored seeds of {period} patterns from {seed_file.name} detect {added} more,"
        f" coverage {100 * (detected + added) / total:.2f}% with {PATTERNS + len(seeds) * period} patterns"
    )
    report(setup, out, outcome, taken)
    print(
        f"mbst_{unit}: synthesis {setup.synthesis_time:.0f} s, netlist load {setup.load_time:.0f} s,"
        f" good and fault simulation {time.time() - started:.0f} s (random patterns {simulated - started:.0f} s)"
    )
    return coverage


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", choices=UNITS)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "fault_coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--seeds", type=Path, default=ROOT / "dv" / "tests" / "cases")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    units = args.units or UNITS
    missing = [str(path) for path in (seed_path(args.seeds, unit) for unit in units) if not path.exists()]
    if missing:
        sys.exit(f"error: no seed file {', '.join(missing)}, run make seeds")
    out = args.out.resolve()
    missed = [
        f"mbst_{unit}"
        for unit in units
        if run_unit(unit, out, args.jobs, seed_path(args.seeds, unit)) < TARGET
    ]
    if missed:
        sys.exit(f"error: stuck-at coverage below {100 * TARGET:.0f}% in {', '.join(missed)}")


if __name__ == "__main__":
    main()
