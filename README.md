# Mirach-BIST

Mirach-BIST is the in-system self-test subsystem of a 144-lane PCIe switch.
It tests the whole chip at every cold reset from a schedule stored in boot
flash, and on command tests one partition or the clock unit while the rest
of the switch carries traffic. It is written in SystemVerilog for 400 MHz on
ASAP7 and verified with cocotb on Verilator against a Python reference model.

```
  JTAG       APB4 (firmware)                      AXI4 read (boot flash)
    |              |                                      |
 mbst_jtag   +-----------+   config, status     +-----------+
    +------->| mbst_regs |<-------------------->| mbst_boot |--- tables ---+
             +-----------+   result queue       +-----------+              |
                   ^                                  | schedule           |
                   | records                          v                    |
             +-----------+  watchdogs, faults   +------------+             |
  faults <---| mbst_fault|<-------------------->| mbst_sched |             |
  irq          +-----------+                    +------------+             |
                         start / abort / completion |  windows             |
        +-----------------+-------------+-----------+---------+            |
        v                 v             v                     v            |
  +-----------+    +-----------+   +-----------+       +-----------+       |
  | mbst_prpg |--->| mbst_resp |   | mbst_march|<----->| mbst_bira |<-fuses|
  | 16 LBIST  |    | 16 MISR   |<--+ 8 engines |  fail | CAM, spare|       |
  +-----------+    +-----------+   +-----------+       +-----------+       |
   |       ^ hold    ^    | raw words   | collars            | repair chains
   |       |         |    v             v                    v
   |       |         |  +-----------+  16 memory groups (256 macros)
   |       +---------|--| mbst_dump |---> AXI4 write (scan dumps to memory)
   |                 |  +-----------+
   | scan, capture   | scan-out
   v                 |
  +-----------+    +-----------+   +-----------+
  | mbst_clk  |    | mbst_part |   | mbst_osc  |  ref / osc / pll domains,
  | PLL, caps |    | windows   |   | trim,trace|  trim codes
  +-----------+    +-----------+   +-----------+
   16 scan partitions
```

## Features

- Logic BIST over 16 partitions of up to 128 chains by 512 flops: 64-bit
  PRPG and generated phase shifter per partition, X-mask and pattern-range
  masks, 128-to-64 compactor, 64-bit MISR, interval signatures with a
  partial last interval.
- Transition patterns: launch-on-capture and launch-on-shift capture
  procedures with a four-bit pulse mask, from an eight-entry capture table
  loaded from flash, mixed pattern by pattern within one test.
- LFSR reseeding: up to 512 stored seeds loaded from seed blocks after the
  flash records, S seeds of P = 1 to 256 top-up patterns after the N
  pseudo-random patterns of a test, and a two-entry seed prefetch per
  sequencer, so a reload adds no cycle.
- March memory BIST over 16 groups of 16 macros (up to 4,096 x 144): eight
  engines, 32-instruction microcode store plus built-in programs, fast-row
  and fast-column orders, four backgrounds, read latency 1 to 3.
- Register files and TCAMs in the memory groups: a build parameter gives
  the class of every position (two-port register files at positions 12 and
  13 and TCAMs at 14 and 15 by default), 48-bit march instructions with
  one-port, two-port, TCAM and bit-walk elements, searches with their
  expected hit, index and multiple-hit flag, and a built-in program for each
  class (March C-, March C- with a two-port pair in 12N + 2, and a
  19-element TCAM program in 30N + 2W). An element that a macro's class
  lacks fails the test with a cause of its own, and repair covers SRAMs only.
- Built-in redundancy analysis: 8-entry fault CAM per engine, must-repair
  rules, exhaustive allocation of 2 spare rows and 4 spare columns,
  CRC-protected repair words, soft repair from fuses at boot, fuse program
  requests after a verifying run.
- Oscillator trim (coarse binary search, temperature table, fine search by
  reciprocal multiply, tolerance check) and trace, counted in their own clock
  domains against the PCIe reference clock.
- Power-budgeted scheduler with a four-entry lookahead, exclusion rules,
  retry once, skip after timeout, off-line, on-line and bypass sessions, and
  exactly one record per test in a 64-entry result queue.
- Key-protected APB registers with parity, fault classes and injection,
  boot and per-test watchdogs.
- JTAG access: a TAP of the block's own (IDCODE, BYPASS and two debug
  registers) and a debug access port into the same register path as APB,
  with the key and lock applied to both, busy and reset statuses for a
  debugger that scans too fast or meets a reset, and a tagged pop of the
  result queue so firmware and a debugger can drain it together. TCK up to
  50 MHz, asynchronous to every other clock.
- Failing-pattern scan dumps: a test that asks for them writes the raw
  scan-out of its failing interval's patterns, taken on the retry before
  any mask, to a buffer in system memory over AXI4 write bursts, behind an
  open header that the final header overwrites. A 32-word FIFO, a hold of
  the sequencer that the test watchdog does not count, a dump timeout on
  every hold and wait, and seven dump statuses in the record bound every
  dump, also with a slave that errs or never answers.
- Build options: `ONLINE_EN`, `REPAIR_EN` and `OSC_EN` (all set by default;
  the reduced build clears all three).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/common` (package, RAM and synchronizer wrappers), `rtl/mbst.f` |
| `dv/` | cocotb tests (`dv/unit`, `dv/tests`), environment and port monitors (`dv/env`), reference model (`dv/model`), cover points (`dv/cover`), stored scan seeds (`dv/tests/cases`) |
| `doc/` | interface specification, architecture, verification, formal proofs, design review |
| `sw/mbst_regs.h` | register header for firmware |
| `syn/` | elaboration script, synthesis and layout configuration |
| `scripts/` | phase-shifter table and scan seed generators, and tool scripts |

## Running

```
make setup            # Python venv with the pinned test packages
make lint elab test   # lint, elaboration and tests of the default and reduced builds
make coverage         # merged line, branch and cover-point coverage of the last make test
make formal           # SymbiYosys proofs and the Verilator runs of the same properties
make mutants          # the deliberate test bugs of dv/mutants/mutants.csv
make eqy              # eqy proofs of the mutant rows marked equivalent
```

`.ci/run` installs the system packages and runs `make setup` followed by
the targets above. `make test TESTS=expr` runs a subset (for example
`TESTS=top_random` for the seeded random regression), and `make test-slow`
runs the long forms of two top-level tests whose short forms run in `make
test`. `make lint` also checks a narrow build with `MEM_ADDR_WIDTH` 10, on
which `make test` runs the fuse row test `top_narrow`. `make synth`, `make
synth-<unit>`, `make pnr`, `make fault-coverage` and `make seeds` (which
rewrites the stored scan seeds) run outside CI.

`make pnr` lays out each unit on its own, from `syn/config.mk` and
`syn/constraint.sdc`, because the top level holds only the wiring between
the units. The four units past 40,000 cells at full size are laid out at
reduced sizes: `mbst_resp` at 2 partitions, `mbst_prpg` at 8 partitions,
`mbst_march` at 2 groups, 2 engines and 72-bit data, and `mbst_bira` at
1 group, 1 engine and 72-bit data. The other nine are laid out at full size.
It prints one result line per unit, and it fails when any unit misses a
check. On a machine of 24 GiB the units run one after another, because the
router of the largest units needs about 16.5 GB. `syn/README.md` gives the
checks, the run times and the figures.

## Release status

Release 1.0 contained every feature of the requirements' first part. Since
then launch-on-shift transition patterns with programmable capture, LFSR
reseeding from stored seeds, JTAG access checked with OpenOCD, MBIST of
two-port register files and TCAMs and failing-pattern scan dumps over AXI
writes have been added, a stuck capture channel ends every later LBIST of
its partition as skipped, and corrupt fuse words are dropped with a fault.
Every later feature of the requirements is built.
`KNOWN_ISSUES.md` lists no known data corruption or hang. Not every sign-off item of a release is met,
and `KNOWN_ISSUES.md` says why:

- Every unit has a layout on the present RTL and constraints that routes
  every net with no DRC violation and meets setup and hold at both corners.
  `mbst_prpg` needed a 50 ps hold repair margin after two attempts that
  missed fast-corner hold. The units were laid out with `make pnr-<unit>`,
  not in one run of `make pnr`. Ten of them meet every check of the present
  `pnr_check.tcl`, and `mbst_dump`, `mbst_resp` and `mbst_sched` were
  checked only by its earlier form, which did not check clock periods, port
  delays on both edges, timing exceptions or parasitics. The synthesis notes
  give each layout.
- `make fault-coverage` ran on the present RTL, with the register file and
  TCAM elements, after `make seeds` had solved the stored seeds of both
  units again for it.

## Measured results

Each figure names the target that measured it. Nothing here was measured
by a run that is not listed.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| March C- on 4,096 words, read latency 1 / 2 / 3 | at most 10N + 32 | 10N + 16 / 17 / 18 | `make test` (dv/unit/march) |
| LBIST per-pattern overhead | at most 4 cycles | within 4 (printed by the test) | `make test` (dv/unit/prpg) |
| LBIST per-pattern overhead by capture procedure, L = 1 / 2 / 16 | at most 4 cycles | launch-on-capture 1 / 1 / 1, launch-on-shift 4 / 1 / 1, mixed at most 4 / 1 / 1 | `make test` (dv/unit/prpg) |
| The same at the top level, 16 partitions with mixed procedures at the shortest legal interval | at most 4 cycles | 4 for launch-on-shift patterns at L = 1, 1 for every other shape | `make test` (top_los) |
| Trim within ±0.5% in at most 32 windows, 40 seeded runs, 1,024 counts, ±3 noise, 2% outliers | at least 95% | 39 of 40, 30 windows each | `make test` (dv/unit/osc) |
| The same through `mbst_top`, oscillator model following the trim ports | at least 95% | 40 of 40, 30 windows each, largest error 0.198% | `make test-slow` (top_trim) |
| LBIST per-pattern overhead at the top level, 16 partitions at the shortest legal interval | at most 4 cycles | 1 cycle | `make test` (top_review) |
| LBIST per-pattern overhead with seed reloads, unit level | at most 4 cycles | worst 4 (launch-on-shift at L = 1, as without seeds), and a reloaded pattern never costs more than a pattern of the same procedure without a reload | `make test` (dv/unit/prpg) |
| The same at the top level, 16 partitions at N·L = 8, L = 1, P·L = 8 started together by the clock-select acknowledge | at most 4 cycles | 1 cycle on every pattern, the 64 reloaded patterns included, no seed stall | `make test` (top_reseed) |
| LBIST per-pattern overhead of a dumping retry at the top level, slave accepting a beat every cycle | at most 4 cycles | 1 cycle on every pattern of the dumping retry, and no pattern slower than the same retry without a dump | `make test` (top_dump, top_dump_content) |
| March C- at the top level, N = 1,024, read latency 1 / 2 / 3, first access to last read data | at most 10N + 32 | 10N + 1 / 2 / 3 | `make test` (top_figures) |
| Built-in register file program (12N + 2 operation cycles), first strobe to last read data, N = 256 and 1,024, read latency 1 / 2 / 3 | at most 12N + 2 + 32 | 12N + 2 + 0 / 1 / 2, and the same at N = 4,096 in the unit bench | `make test` (top_classes, dv/unit/march) |
| Built-in TCAM program (30N + 2W operations), first strobe to last search result, W = 144, N = 64 and 256, read latency 1 / 2 / 3 | at most 30N + 2W + 32 | 30N + 2W + 0 / 1 / 2, and the same at N = 4,096 in the unit bench; TCAMs of 2 to 1,024 entries fault-free within the bound | `make test` (top_classes, dv/unit/march) |
| RTL and model agreeing on detection of every injected fault, built-in and three or more stored programs per class, each of the four backgrounds | every case | unit level, one fault a run, built-in and three stored programs, four backgrounds, both address orders: 2,464 of 2,464 runs (SRAM 384, register file 1,024, TCAM 1,056), record, strobes and fail stream compared; the unit fault-class matrix, built-in and four stored programs, four backgrounds: 1,100 of 1,100; top level, groups of all three classes at read latency 1 to 3, one background a case: 194 of 194 (SRAM 40, register file 70, TCAM 84), of which 142 detected by both | `make test` (dv/unit/march test_march_agree and class_faults, top_classes) |
| March C- with repair, N = 4,096, one stuck-at-0 column (3 CAM writes), start to last read data | at most 10N + 32 + 16 per CAM write | 10N + 6 | `make test` (dv/unit/bira, bira_rate) |
| The same at the top level, first access to last read data, first / verifying run | at most 10N + 80 / 10N + 32 | 10N + 1 / 10N + 1 | `make test` (top_repair_rate) |
| March C- with repair under repair RAM contention, eight groups failing beside chain shifts and program requests, macros of 8 to 64 words | at most 10N + 32 per macro, 16 per CAM write and 24 per repair RAM read | every run within its bound, for example 10,713 cycles against 12,720 in a first run and 10,406 against 10,752 in its verifying run. Under a stored program of 24 reads to each write on macros whose every read fails, the eight engines take failing reads in the same cycle in 4,866 cycles, every run stays inside its watchdog and the cycles without a strobe stay within the specified holds | `make test` (top_repair_contention) |
| Stuck-at coverage with 16,384 PRPG patterns, full scan, `mbst_march` / `mbst_sched` | at least 90% | 96.04% / 95.72% on the present RTL, and 97.72% / 98.58% with 512 / 364 stored seeds of one pattern each added | `make fault-coverage` |
| Debug access over OpenOCD at 50 MHz TCK, Run-Test/Idle edges between an access and the capture of its result | the specification's 4 edges always suffice | busy with 0 and 1 edges, the right result from 2 edges on | `make test` (top_jtag_openocd) |
| APB wait states beside debug accesses | 1, or 2 when a debug access is taken first (specified) | 7,856 APB transfers beside 80 debug accesses, 11 with 2 wait states, each next to a debug access | `make test` (top_debug_mix) |
| Line / branch coverage of the RTL, every test of every build merged | at least 90% / 90% | 97.56% / 97.69%, 199 of 199 cover points hit (36 of them on the scan dumps), no exclusion | `make coverage` |
| Formal proofs | pass, bounded depths stated | every task and Verilator run passes, 174 s in all within a `.ci/run` on 6 cores: result queue with its head sequence number, its pop path through `mbst_regs` with the debug port (one access a cycle, at most two waits), slot watchdog, capture channel, partition channel and partition unit unbounded; scheduler bounded at 15 cycles at full size (14 for the record properties) and 22 cycles on a reduced package; the debug bridge with both clocks and resets of either side bounded at 64 solver steps (32 core cycles); the TAP controller and the JTAG data registers against an IEEE 1149.1 reference at every depth; the register file and TCAM collar rules on the march engine (k-induction at depth 8, 2 groups, 3 address bits, 8 data bits) and the search latency and outcome rules on the march compare unit (k-induction at depth 10, 3 address bits, 16 data bits) unbounded; the AXI write rules, the FIFO, the hold bound and the end wait of `mbst_dump` (2 partitions, 8 chains) by k-induction at depth 3, and the order of its headers and data bursts, the move of `DUMP_PTR` and the place of every data burst in the buffer by k-induction at depth 2, unbounded | `make formal` |
| Mutants, one-line RTL faults | 30, at most 2 waived, and rows added on the lines of each later feature | 83 rows (29 of release 1.0, 10 on the launch-on-shift lines, 12 on the lines of reseeding, the repair unit's reduction and the named widths, 12 on the lines of JTAG access, 2 on the boot unit's lines in place of m06 and m31, 8 on the register file and TCAM lines, and 10 on the scan dump lines; m22 left the table when its line was rewritten for the debug port): 71 killed, 8 proved equivalent (7 with eqy, m57 with a SymbiYosys miter, each proved again on its row's copy by `make eqy` in `.ci/run`), 4 gone (m06, m31, m32, m45), none waived | `make mutants`, `make eqy` |
| `make test` wall time | about 10 minutes | 7 min 8 s for 1,457 items (1,451 passed, 6 slow forms skipped) with 8 workers on 8 cores, 3,287 processor seconds | `make test` in `.ci/run` |
| `.ci/run` wall time | about 30 minutes on 8 cores, within 120 minutes on 2 | 23 min 15 s (1,395 s, 7,686 processor seconds: formal 253 s, eqy 177 s, test 429 s, coverage 13 s, mutants 501 s, lint and elaboration in the background) on 8 cores with no other build running, on a clean clone with an empty HOME, all steps passing. On 2 cores (pinned, the machine otherwise idle) the same revision took 62 min 38 s (3,758 s, 7,134 processor seconds: formal 394 s, eqy 334 s, test 1,350 s, coverage 14 s, mutants 1,648 s), all steps passing. A later revision that changed only the interface specification took 40 min 4 s (2,404 s, 12,940 processor seconds: formal 360 s, eqy 326 s, test 626 s, coverage 28 s, mutants 1,033 s) on 8 cores with no other build running, all steps passing, over the half-hour aim | `.ci/run` |
| Worst setup slack before placement, slow corner, 2.5 ns, per unit | at least 0 | on the present RTL, 717,041 cells: `mbst_bira` 562.8 ps, `mbst_dump` 633.1 ps, `mbst_march` 650.8 ps, `mbst_regs` 925.2 ps, `mbst_boot` 964.1 ps, `mbst_sched` 997.6 ps, every other unit 1,054.4 ps (`mbst_osc`) to 2,128.2 ps (`mbst_jtag`), worst hold 40.1 ps, and 3,910.9 ps on the tck output paths at 20 ns | `make synth` |
| Gate-level netlist from X: control outputs known after reset, bypass boot and ID read | pass | both pass on the netlist of the present RTL, TRST held with TCK stopped, control outputs (the AXI write channels included) and `o_tdo_en` known from the second core cycle of reset, boot done by cycle 31 | `make gate` |
| Layout at 2.5 ns: nets routed, no router DRC violation, setup and hold at slow and fast corners | every unit | every net routed and no DRC violation. Laid out on the present RTL and constraints and checked by the present `pnr_check.tcl`: `mbst_march` (2 groups, 2 engines, 72-bit data, 25% core) setup 697.7 / 1,287.3 ps and hold 36.3 / 21.2 ps at the slow / fast corner, `mbst_bira` (1 group, 1 engine, 72-bit data, 25% core) setup 754.4 / 1,396.6 ps and hold 50.1 / 32.9 ps, `mbst_prpg` (8 partitions, 30% core, 50 ps hold repair margin) setup 535.0 / 788.1 ps and hold 71.4 / 22.0 ps, `mbst_regs` (20 ps hold repair margin) setup 611.4 / 891.7 ps and hold 45.8 / 15.3 ps, `mbst_boot` (full size, 40% core) setup 1,094.2 / 1,528.0 ps and hold 57.6 / 42.5 ps, `mbst_osc` setup 1,114.7 / 1,467.2 ps and hold 53.6 / 38.4 ps, every crossing endpoint bounded (worst crossing slack 2,301.0 ps), `mbst_part` setup 1,027.3 / 1,409.1 ps and hold 63.5 / 43.6 ps, `mbst_fault` setup 1,101.4 / 1,432.6 ps and hold 47.1 / 40.3 ps, `mbst_clk` setup 636.5 / 835.0 ps and hold 52.4 / 40.6 ps, `mbst_jtag` setup 1,421.6 / 1,604.6 ps and hold 50.1 / 28.9 ps, every crossing endpoint bounded (worst crossing slack 2,290.8 ps). Checked by the earlier form of the check: `mbst_dump` (full size, 40% core) setup 356.7 / 704.4 ps and hold 46.3 / 32.1 ps, `mbst_resp` (2 partitions, 20 ps hold repair margin) setup 520.5 / 760.6 ps and hold 30.9 / 12.5 ps, `mbst_sched` (full size, 30% core, 30 ps hold repair margin) setup 301.6 / 1,079.3 ps and hold 45.1 / 1.8 ps | `make pnr-<unit>`, `make pnr-check-<unit>` |

`syn/README.md` gives the synthesis, layout and scan coverage runs in full,
with the slack of every unit and the reduced sizes used for layout.

## Known issues

See `KNOWN_ISSUES.md`.
