#!/usr/bin/env python3
import argparse
import hashlib
import multiprocessing
import os
import random
import sys
import time
from collections import Counter
from pathlib import Path

import numpy as np
from kyupy import sim as prims

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fault_coverage as fc  # noqa: E402

CANDIDATES = 1024
EFFORT = 1500
ATTEMPTS_PER_SEED = 24
FREE_BITS = 4
TRIES_PER_FAULT = 5
BRANCHES = 4
TARGET_SECONDS = 0.5
GENERATOR_SEED = 0x5EED

# gate function, output inversion and data inputs of each primitive
GATES = {
    prims.BUF1: ("buf", 0, 1),
    prims.INV1: ("buf", 1, 1),
    prims.AND2: ("and", 0, 2),
    prims.NAND2: ("and", 1, 2),
    prims.OR2: ("or", 0, 2),
    prims.NOR2: ("or", 1, 2),
    prims.XOR2: ("xor", 0, 2),
    prims.XNOR2: ("xor", 1, 2),
    prims.MUX21: ("mux", 0, 3),
}
INFINITE = 1 << 30


class LinearSystem:
    """Equations over GF(2) in the 64 seed bits, kept in echelon form by highest bit."""

    def __init__(self):
        self.rows = {}
        self.trail = []

    def add(self, mask, value):
        while mask:
            pivot = mask.bit_length() - 1
            row = self.rows.get(pivot)
            if row is None:
                self.rows[pivot] = (mask, value)
                self.trail.append(pivot)
                return True
            mask ^= row[0]
            value ^= row[1]
        return value == 0

    def undo(self, mark):
        while len(self.trail) > mark:
            del self.rows[self.trail.pop()]

    def solve(self, rng):
        seed = 0
        for bit in range(64):
            row = self.rows.get(bit)
            if row is None:
                seed |= rng.getrandbits(1) << bit
            else:
                mask, value = row
                value ^= (seed & mask & ~(1 << bit)).bit_count() & 1
                seed |= value << bit
        return seed


class Search:
    """Care bits for one fault, found by backtrace and path sensitization, as seed equations.

    Every line value is justified back to pseudo-inputs, and each pseudo-input bit is a linear
    function of the seed. Conflicts on gate lines are caught here, and conflicts between load bits
    fall out of the equations. Reconvergence is not checked, so fault simulation has the last word."""

    def __init__(self, setup, functionals):
        schedule = setup.schedule
        ops = schedule.ops[:, :6].tolist()
        unknown = {row[0] for row in ops} - {int(prim) for prim in GATES}
        if unknown:
            sys.exit(f"error: the netlist holds primitives the seed search does not know: {sorted(unknown)}")
        self.zero = schedule.zero_idx
        self.functionals = functionals.tolist()
        self.length = setup.length

        # pseudo-input position of each kyupy port or flop, -1 for the clock
        position = [-1] * len(setup.circuit.s_nodes)
        for index, node in enumerate(setup.pseudo_inputs):
            position[node] = index

        # driving gate of each line as (function, inverted, inputs), or a pseudo-input position
        gates = {int(prim): value for prim, value in GATES.items()}
        size = schedule.c_locs_len
        self.gate = [None] * size
        self.order = []
        for prim, out, *inputs in ops:
            function, inverted, count = gates[prim]
            if inputs[0] >= schedule.ppi_offset:
                self.gate[out] = ("input", inverted, position[inputs[0] - schedule.ppi_offset])
            else:
                self.gate[out] = (function, inverted, tuple(inputs[:count]))
            self.order.append(out)
        self.readers = [[] for _ in range(size)]
        for _, out, *inputs in ops:
            for line in set(inputs):
                if line < size and line != self.zero and line < schedule.ppi_offset:
                    self.readers[line].append(out)
        self.observed = fc.SHARED["observed"].tolist()
        self.failures = Counter()
        self.controllability()
        self.distances()

        # nearest readers first, and only a few of them, because some nets fan out to thousands
        for readers in self.readers:
            readers.sort(key=self.distance.__getitem__)

    def controllability(self):
        """SCOAP-like costs of setting each line to 0 and to 1."""
        zeros = [INFINITE] * len(self.gate)
        ones = [INFINITE] * len(self.gate)
        zeros[self.zero] = 0
        for out in self.order:
            function, inverted, inputs = self.gate[out]
            if function == "input":
                zero, one = (1, 1) if inputs >= 0 else (INFINITE, INFINITE)
            elif function == "buf":
                zero, one = zeros[inputs[0]], ones[inputs[0]]
            elif function == "and":
                zero = min(zeros[line] for line in inputs) + 1
                one = sum(ones[line] for line in inputs) + 1
            elif function == "or":
                zero = sum(zeros[line] for line in inputs) + 1
                one = min(ones[line] for line in inputs) + 1
            elif function == "xor":
                first, second = inputs
                zero = min(zeros[first] + zeros[second], ones[first] + ones[second]) + 1
                one = min(zeros[first] + ones[second], ones[first] + zeros[second]) + 1
            else:
                low, high, select = inputs
                zero = min(zeros[select] + zeros[low], ones[select] + zeros[high]) + 1
                one = min(zeros[select] + ones[low], ones[select] + ones[high]) + 1
            if inverted:
                zero, one = one, zero
            zeros[out], ones[out] = min(zero, INFINITE), min(one, INFINITE)
        self.cost = (zeros, ones)

    def distances(self):
        """Gates from each line to the nearest unit output or flop input."""
        distance = [0 if seen else INFINITE for seen in self.observed]
        for out in reversed(self.order):
            if distance[out] and self.readers[out]:
                distance[out] = min(distance[out], min(distance[reader] for reader in self.readers[out]) + 1)
        self.distance = distance

    def start(self, system, patterns, rng):
        self.system = system
        self.assigned = [{} for _ in range(patterns)]
        self.rng = rng

    def target(self, fault, pattern, excite_only=False):
        """Adds the equations that test a fault in one pattern, or leaves everything as it was.

        With excite_only, a fault whose path cannot be sensitized keeps its excitation, because
        the random bits left can still carry it to an output."""
        line, value = fault
        if self.distance[line] >= INFINITE or self.cost[1 - value][line] >= INFINITE:
            self.failures["unreachable"] += 1
            return False
        self.pattern = pattern
        self.budget = EFFORT
        self.stop = time.time() + TARGET_SECONDS
        self.line_trail = []
        equations = len(self.system.trail)
        if not self.justify(line, 1 - value):
            self.failures["not excited"] += 1
            self.system.undo(equations)
            self.retract(0)
            return False
        if self.sensitize(line):
            return True
        self.failures["not propagated"] += 1
        if excite_only:
            return True
        self.system.undo(equations)
        self.retract(0)
        return False

    def retract(self, mark):
        assigned = self.assigned[self.pattern]
        while len(self.line_trail) > mark:
            del assigned[self.line_trail.pop()]

    def attempt(self, requirements):
        """Justifies every (line, value) pair, or undoes them all."""
        lines, equations = len(self.line_trail), len(self.system.trail)
        for line, value in requirements:
            if not self.justify(line, value):
                self.retract(lines)
                self.system.undo(equations)
                return False
        return True

    def choices(self, options):
        """Alternatives ordered by cost, with ties broken at random."""
        cost = self.cost

        def key(option):
            return sum(cost[value][line] for line, value in option), self.rng.random()

        return sorted(options, key=key)

    def justify(self, line, value):
        if line == self.zero:
            return value == 0
        assigned = self.assigned[self.pattern]
        if line in assigned:
            return assigned[line] == value
        self.budget -= 1
        if self.budget & 255 == 0 and time.time() > self.stop:
            self.budget = -1
        if self.budget < 0 or self.cost[value][line] >= INFINITE:
            return False
        assigned[line] = value
        self.line_trail.append(line)
        function, inverted, inputs = self.gate[line]
        value ^= inverted

        if function == "input":
            strobe = self.pattern * self.length + self.length - 1 - inputs // fc.CHAINS
            return self.system.add(self.functionals[strobe][inputs % fc.CHAINS], value)
        if function == "buf":
            return self.justify(inputs[0], value)
        if function == "and" and value == 1 or function == "or" and value == 0:
            return self.attempt([(input_line, value) for input_line in inputs])
        if function in ("and", "or"):
            options = [[(input_line, value)] for input_line in inputs]
        elif function == "xor":
            first, second = inputs
            options = [[(first, bit), (second, bit ^ value)] for bit in (0, 1)]
        else:
            low, high, select = inputs
            options = [[(select, 0), (low, value)], [(select, 1), (high, value)], [(low, value), (high, value)]]
        return any(self.attempt(option) for option in self.choices(options))

    def side_inputs(self, reader, line):
        """Ways to pass a fault effect on line through the gate that drives reader."""
        function, _, inputs = self.gate[reader]
        if inputs.count(line) != 1:
            return []
        others = [input_line for input_line in inputs if input_line != line]
        if function in ("buf", "xor"):
            return [[]]
        if function in ("and", "or"):
            return [[(other, int(function == "and")) for other in others]]
        low, high, select = inputs
        if line == low:
            return [[(select, 0)]]
        if line == high:
            return [[(select, 1)]]
        return self.choices([[(low, 0), (high, 1)], [(low, 1), (high, 0)]])

    def sensitize(self, line):
        """Extends a sensitized path from line to an output, backtracking within the budget."""
        if self.observed[line]:
            return True
        self.budget -= 1
        if self.budget < 0:
            return False
        for reader in self.readers[line][:BRANCHES]:
            if self.distance[reader] >= INFINITE:
                return False
            for option in self.side_inputs(reader, line):
                lines, equations = len(self.line_trail), len(self.system.trail)
                if self.attempt(option):
                    if self.sensitize(reader):
                        return True
                    self.retract(lines)
                    self.system.undo(equations)
                if self.budget < 0:
                    return False
        return False


def seed_functionals(length, patterns_per_seed):
    """Seed bits that each scan-in bit depends on, as masks [strobe, chain] after a reload."""
    basis = [1 << bit for bit in range(64)]
    bits = fc.phase_bits(fc.prpg_steps(basis, patterns_per_seed * length))
    packed = np.packbits(bits, axis=0, bitorder="little")
    return np.ascontiguousarray(packed.transpose(1, 2, 0)).view("<u8")[..., 0]


def check_functionals(functionals, length, patterns_per_seed, rng):
    """The masks must predict the scan-in bits of any seed."""
    seeds = [rng.getrandbits(64) | 1 for _ in range(8)]
    stream = fc.load_stream(seeds, patterns_per_seed, length).reshape(len(seeds), -1, fc.CHAINS)
    for index, seed in enumerate(seeds):
        predicted = np.bitwise_count(functionals & np.uint64(seed)) & 1
        if not np.array_equal(predicted, stream[index]):
            sys.exit(f"error: seed masks do not predict the scan-in bits of seed {seed:#x}")


# search state shared with the forked workers
SEARCH = {}


def place(work):
    """Candidate seeds from one share of the target faults, each carrying as many faults as fit."""
    faults, count, generator_seed = work
    search, period = SEARCH["search"], SEARCH["period"]
    rng = random.Random(generator_seed)
    deadline = time.time() + SEARCH["seconds"]
    seeds = []
    placed = 0
    position = 0
    failed = []
    while len(seeds) < count and position < len(faults) and time.time() < deadline:
        system = LinearSystem()
        search.start(system, period, rng)
        carried = 0
        for _ in range(ATTEMPTS_PER_SEED):
            if position >= len(faults) or len(system.rows) > 64 - FREE_BITS or time.time() > deadline:
                break
            fault = faults[position]
            position += 1
            equations = len(system.trail)
            if not search.target(fault, carried % period, excite_only=not carried):
                if not carried:
                    failed.append(fault)
                continue

            # a later fault must leave free bits, so the seed cannot be forced to zero
            if carried and len(system.rows) > 64 - FREE_BITS:
                system.undo(equations)
                search.retract(0)
                continue
            carried += 1
        if not carried:
            continue
        for _ in range(8):
            seed = system.solve(rng)
            if seed:
                placed += carried
                seeds.append(seed)
                break
    return seeds, placed, faults[:position], failed, search.failures


def make_candidates(targets, tries, jobs, rng):
    """Targeted seeds from all workers, with the tries of each fault counted."""
    queue = [fault for fault in targets if tries[fault] < TRIES_PER_FAULT]
    shares = [(queue[share::jobs], CANDIDATES // jobs, rng.getrandbits(64)) for share in range(jobs)]
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        results = pool.map(place, shares)
    seeds = []
    placed = 0
    failures = Counter()
    for share_seeds, share_placed, used, failed, share_failures in results:
        seeds += share_seeds
        placed += share_placed
        failures += share_failures
        for fault in used:
            tries[fault] += 1

        # a fault the search cannot place at all is given up sooner
        for fault in failed:
            tries[fault] += 1
    return seeds, placed, failures


def greedy(detected, budget):
    """Picks candidates one at a time by the number of faults they add."""
    remaining = detected.copy()
    gains = remaining.sum(axis=0)
    picked = []
    while len(picked) < budget and gains.max() > 0:
        best = int(gains.argmax())
        picked.append(best)
        rows = np.flatnonzero(remaining[:, best])
        gains -= remaining[rows].sum(axis=0)
        remaining[rows] = False
    return picked


def write_seeds(path, unit, seeds, patterns_per_seed, coverage):
    lines = [
        f"# scripts/gen_seeds.py wrote this file, regenerate it with make seeds SEED_UNITS={unit}",
        f"# mbst_{unit}, {coverage}",
        f"patterns_per_seed {patterns_per_seed}",
    ]
    lines += [f"{seed:016x}" for seed in seeds]
    path.write_text("\n".join(lines) + "\n")


def generate(unit, args):
    started = time.time()
    rng = random.Random(GENERATOR_SEED)
    setup = fc.prepare(unit, args.out)
    period = args.patterns_per_seed
    if period * setup.length < 8:
        sys.exit(f"error: {period} patterns of {setup.length} strobes break the rule P*L >= 8")

    # faults the random patterns leave, kept for a rerun on the same netlist
    total = len(setup.faults)
    netlist = (args.out / f"mbst_{unit}.v").read_bytes()
    key = hashlib.sha256(netlist + f"{fc.PATTERNS} {fc.SEED} {total}".encode()).hexdigest()
    cache = args.out / f"mbst_{unit}_random_left.txt"
    if cache.exists() and cache.read_text().split("\n", 1)[0] == key:
        left = [tuple(int(word) for word in text.split()) for text in cache.read_text().splitlines()[1:]]
        print(f"mbst_{unit}: undetected faults of the random patterns read from {cache}")
    else:
        passes = fc.random_passes(setup)
        outcome = fc.fault_simulate(fc.simulate, setup.faults, passes, args.jobs)
        del passes[:]
        left = [fault for fault in setup.faults if not outcome[fault][0]]
        cache.write_text("\n".join([key] + [f"{line} {value}" for line, value in left]) + "\n")
    random_detected = total - len(left)
    print(
        f"mbst_{unit}: {len(left)} of {total} faults undetected by {fc.PATTERNS} random patterns"
        f" ({time.time() - started:.0f} s)",
        flush=True,
    )

    functionals = seed_functionals(setup.length, period)
    check_functionals(functionals, setup.length, period, rng)
    SEARCH.update(search=Search(setup, functionals), period=period, seconds=args.round_seconds)
    tries = dict.fromkeys(left, 0)
    seeds = []
    deadline = started + 60 * args.minutes
    round_number = 0
    run = None
    while left and len(seeds) < fc.MAX_SEEDS and time.time() < deadline:
        round_number += 1
        rng.shuffle(left)
        candidates, placed, failures = make_candidates(left, tries, args.jobs, rng)
        targeted = len(candidates)
        if not candidates:
            break

        # fill up with random seeds to keep the pass at its size
        while len(candidates) < CANDIDATES:
            candidates.append(rng.getrandbits(64) or 1)
        stream = fc.load_stream(candidates, period, setup.length)
        fc.check_stream(candidates, stream)
        run = fc.good_pass(setup, stream, run[0] if run else None)
        packed = fc.fault_simulate(fc.detections, left, [run], args.jobs)

        # patterns to seeds, then the greedy pick
        hits = np.array([np.unpackbits(packed[fault], bitorder="little")[: len(stream)] for fault in left])
        detected = hits.reshape(len(left), len(candidates), period).any(axis=2)
        picked = greedy(detected, fc.MAX_SEEDS - len(seeds))
        seeds += [candidates[index] for index in picked]
        found = detected[:, picked].any(axis=1)
        left = [fault for fault, hit in zip(left, found) if not hit]
        missed = ", ".join(f"{count} {reason}" for reason, count in failures.most_common())
        print(
            f"mbst_{unit}: round {round_number}, {placed} faults placed in {targeted} seeds"
            f" ({missed or 'none'} missed), {len(picked)} kept, {int(found.sum())} faults detected,"
            f" {len(left)} left, {len(seeds)} seeds ({time.time() - started:.0f} s)",
            flush=True,
        )

    detected = total - len(left)
    coverage = (
        f"{total} collapsed faults, coverage {100 * random_detected / total:.2f}% after {fc.PATTERNS}"
        f" random patterns from {fc.SEED:#018x}, {100 * detected / total:.2f}% with these seeds"
    )
    path = fc.seed_path(args.seeds, unit)
    write_seeds(path, unit, seeds, period, coverage)
    print(f"mbst_{unit}: {len(seeds)} seeds of {period} patterns written to {path}, coverage {coverage}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", choices=fc.UNITS)
    parser.add_argument("--out", type=Path, default=fc.ROOT / "build" / "fault_coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--seeds", type=Path, default=fc.ROOT / "dv" / "tests" / "cases")
    parser.add_argument("--patterns-per-seed", type=int, default=1, choices=[1 << log for log in range(9)])
    parser.add_argument("--minutes", type=float, default=30, help="run time per unit after which no round starts")
    parser.add_argument("--round-seconds", type=float, default=120, help="search time per round and job")
    args = parser.parse_args()
    args.out = args.out.resolve()
    args.out.mkdir(parents=True, exist_ok=True)
    args.seeds.mkdir(parents=True, exist_ok=True)
    sys.setrecursionlimit(100000)
    for unit in args.units or fc.UNITS:
        generate(unit, args)


if __name__ == "__main__":
    main()
