# Implementation and scan coverage

Mirach-BIST is implemented on the ASAP7 PDK with the RVT standard cells and the
platform's fake RAM macros, using OpenROAD-flow-scripts (ORFS) found through
`FLOW_HOME`. The RAM wrappers map every array over 4,096 bits to the macros when
`MBST_ASAP7_MACROS` is defined, and both flows define it. The make targets
below cover implementation, and `make gate` simulates the synthesized netlist. None of
them runs in the per-landing CI.

| Target | Does |
|---|---|
| `make synth` | maps the full default design and times it before placement |
| `make synth-<unit>` | maps one unit as `make synth` does and times it alone |
| `make pnr` | lays out every unit with the stock ORFS flow and checks each layout |
| `make pnr-<unit>` | lays out and checks one unit |
| `make pnr-check-<unit>` | checks a finished layout again |
| `make gate` | simulates the netlist of `make synth` in Icarus Verilog |
| `make fault-coverage` | measures stuck-at coverage of `mbst_march` and `mbst_sched` with kyupy, with the random patterns and with the stored seeds added |

## Constraints

`constraint.sdc` holds the timing constraints of both flows, in picoseconds.
It also serves a single unit taken as the top, so it skips the ports that the
current top does not have.

| Clock | Port | Period | Source |
|---|---|---|---|
| `core` | `i_clk` | 2.5 ns | controller and memory-test clock |
| `ref` | `i_ref_clk` | 10 ns | PCIe reference |
| `osc` | `i_osc_clk` | 40 ns | RC oscillator, nominally 25 MHz |
| `pll` | `i_pll_obs_clk` | 2.5 ns | divided PLL observation clock, at most 400 MHz |
| `tck` | `i_tck` | 20 ns | JTAG test clock, at most 50 MHz |

The oscillator runs faster than 25 MHz at the fast corner and at the top trim
codes. Its domain holds only the Gray-coded counter, the same design that
meets the 2.5 ns PLL clock (0.74 ns of logic at the slow corner before
placement), so the 40 ns period leaves room for any trim setting.

Every port other than a clock has separate minimum and maximum delays against
the clock of its domain. The counter-domain resets use their own clocks, the
JTAG ports (`i_tms`, `i_tdi`, `i_trst_n`, `o_tdo` and `o_tdo_en`) use `tck`,
and every other port, including the asynchronous inputs, uses `core`.

| Delay | Maximum | Minimum |
|---|---|---|
| input | 30% of the period | 30 ps |
| output | 30% of the period | 0 |

The delays refer to the clock pin of one of the unit's own flops of that
clock (`-reference_pin`), not to the clock port. At the chip level the flops
that launch a unit's inputs and capture its outputs hang from the same
balanced tree as the unit's flops, so they are clocked about as late as the
unit's own flops. With ideal clocks, before clock tree synthesis and in `make
synth`, the reference pin is clocked at the port edge and nothing changes.
After clock tree synthesis every port delay carries the insertion of the
unit's tree at the corner being timed, so one constraint file covers the slow
and the fast corner without a figure per corner. The reference is the first
rising-edge flop of the clock in name order, and the domains without such a
flop in the unit keep the port edge. The 30 ps of minimum input delay are the
launching flop's clock-to-output, below the 32 ps of `DFFHQNx1` at the fast
corner.

The model was changed because the port edge left out the insertion of the
units' trees. An earlier minimum input delay of 90 ps (60 ps for the launching
flop's insertion and 30 ps of clock-to-output) covered only the shallowest
tree, and after clock tree synthesis the input paths of the units
with about 5,000 flops showed -271.3 ps (`mbst_sched`) to -384.6 ps
(`mbst_prpg` on a 20% core) of hold slack at the slow corner. Hold repair then
inserted 6,745 buffers in `mbst_sched` and 4,667 in `mbst_resp`, and in
`mbst_prpg` it stopped at the resizer's buffer limit. The reference pin also
gives an output's hold check the insertion of the receiving flop, which the
port edge left out. The error of the model is the skew between the reference
flop and the other flops of the tree, which the layout reports give for each
unit.

All JTAG delays refer to the rising edge of TCK. TMS and TDI are sampled
there, and the debugger samples TDO at the rising edge that follows the
falling edge at which `o_tdo` and `o_tdo_en` change. The path from those
falling-edge flops to the pins is therefore a half-cycle path, which leaves
4 ns to the block at 50 MHz.

The five clocks come from independent sources, so the paths between them
have no clock relationship to be timed by. Each crossing path is bounded
instead by a maximum delay without clock latency (`set_max_delay
-ignore_clock_latency`), and has no hold check.

| From | To | Paths | Bound | Reason |
|---|---|---|---|---|
| `osc`, `pll` | `ref` | Gray count bits and running flag into the first synchronizer stage | 2.5 ns | a sample is a single count step only while the bits arrive within one period of the fastest counted clock |
| `ref` | `core` | acknowledge, window count and valid flag | 2.5 ns | the count is taken at least two core cycles after it launches |
| `tck` | `core` | debug request and its 45-bit payload | 2.5 ns | the payload is taken at least two core cycles after it launches |
| `core` | `ref` | window request, source and length | 10 ns | the command is taken at least two ref cycles after it launches |
| `core` | `tck` | acknowledge, answer and reset status | 20 ns | the answer is taken at least two TCK cycles after it launches |

Any other pair of clocks has no path. `pnr_check.tcl` finds every register
input that a register of another clock reaches from the netlist, prints the
count and worst slack of each pair, and fails on an endpoint that none of
these bounds times, so a crossing that a false path or a clock group took
out of timing would fail too. It also fails on an endpoint without a timing
check.

There are two further exceptions. The paths from `i_quiesce_ack`,
`i_cap_done`, `i_pll_lock`, `i_clk_sel_ack` and `i_dbg_en` are false paths,
because these inputs change at any time and enter two-stage synchronizers.
The paths from `i_trst_n` are false paths too, because TRST is an
asynchronous reset that the debugger drives without regard to TCK. The
bridge flops see its release through a reset synchronizer on TCK. The TAP
state and instruction flops take it directly, which is safe because TMS is
high at the release and Test-Logic-Reset with TMS high loads their reset
values again.

## Synthesis

`make synth` runs one Yosys process per unit in parallel (`SYN_JOBS`, by
default the number of cores). Each process elaborates the whole of `mbst_top`
with `read_slang`, keeps its own unit, flattens it, runs `synth -noabc`, maps
flops with `dfflibmap` and logic with `abc` at a 2.5 ns delay target, all with
the slow-corner libraries and the platform's don't-use list. One more process
maps the top level with the units as black boxes. The netlists are joined into
`build/syn/mbst_top.v`, and the target prints cells, flops and area per unit.

Two single Yosys runs over the whole design took 32 and 35 minutes, mostly
in `abc` on `mbst_bira` and `mbst_march`, which is why the units are mapped
separately. Because every process elaborates the full top, each unit keeps
exactly the parameters of its instance.

OpenSTA then times the joined netlist at the slow corner with ideal clocks,
and reports the worst setup and hold path of each unit (path groups by
endpoint) in `build/syn/sta.log`, with the full paths in
`build/syn/setup_paths.txt` and `build/syn/hold_paths.txt`. Before placement
the reset nets drive every flop of their domain without a buffer, so this run
adds false paths from the four reset ports, and reset timing is checked only
in the layout.

`make synth-<unit>` (for example `make synth-bira`) builds the same unit
netlist and times the unit as the top, so its ports take the delays of
top-level ports. Paths between flops, from inputs and to outputs are reported
as separate groups, `SYN_PATHS` of each (by default 3), in
`build/syn/<unit>_sta.log`. The full paths are written to
`build/syn/<unit>_setup_paths.txt` and every endpoint's worst slack to
`build/syn/<unit>_setup_endpoints.txt`.

## Layout

`make pnr` takes every unit in `PNR_UNITS` (by default all thirteen) through the
stock flow from `config.mk` and `constraint.sdc`, with `DESIGN_NAME` set to the
unit. The top level holds only the wiring between the units and is not laid
out as a whole. Each unit is built in `build/syn/pnr/<unit>` from a copy of
`rtl/` and `syn/`, so edits made during a layout do not reach it. The unit's
ports are constrained like top-level ports. After the flow, `pnr_check.tcl`
reads the final database with its extracted parasitics and fails on negative
setup or hold slack at the slow (WC) or fast (BC) corner, on a clock port
whose clock is missing or not at the period of the clock table above, on a
port other than a clock or a supply without a minimum and a maximum delay
against a clock on both edges, on a timing exception other than those
described above, on a crossing endpoint without a bound, on an endpoint
without a timing check, on an unrouted net, on a router DRC violation and on
a routed net without extracted parasitics. It reads the constraints that the
flow wrote with the final database, so a change that reaches the layout by
another route than `constraint.sdc` is checked too. A check that does not
complete counts as a failure. `make pnr-check-<unit>` checks a finished
layout again with the present `pnr_check.tcl`.

`make pnr` lays out every unit even when one fails, and then prints each
unit's result, its worst slacks at both corners and its routing line, also
written to `build/syn/pnr/summary.txt`. It fails when any unit failed its
flow or its check. The units run largest first, `PNR_JOBS` at a time with
`PNR_CORES` threads each. By default a layout runs beside another only where
memory allows one per 17 GiB, because the detailed router of the largest
units peaks at about 16.5 GB, and at most one per two cores, with the cores
shared equally, so a machine of 24 GiB lays the units out one after another
on all its cores. `make pnr-<unit>` lays out one unit. The flow gave the same
figures with 2 and with 3 to 6 threads on the units run both ways
(`mbst_jtag`, `mbst_fault`).

Units past 40,000 cells are laid out at reduced sizes, set in `config.mk`.

| Unit | Cells, full size | Layout size | Cells, layout size |
|---|---|---|---|
| `mbst_resp` | 137,392 | 2 partitions | 22,832 |
| `mbst_prpg` | 50,662 | 8 partitions | 27,016 |
| `mbst_march` | 233,269 | 2 groups, 2 engines, 72-bit data | 43,565 |
| `mbst_bira` | 183,559 | 1 group, 1 engine, 72-bit data | 32,722 |
| other units | 2,390 to 30,666 | full size | |

The full-width compare and crossbar of `mbst_march` are timed by `make synth`
only.

## Gate-level simulation

`make gate` runs two cocotb tests on `build/syn/mbst_top.v` in Icarus
Verilog, with the platform's RVT cell models and `empty.v` from `FLOW_HOME`
and the macro models of `rtl/common/asap7_models`. It does not run `make
synth`, and it fails when the netlist is missing. The platform's model of
`DFFHQx4_ASAP7_75t_R`, the only flop in the netlist, starts at X.

`outputs_known_after_reset` drives every input low and holds the four resets
for six oscillator cycles. Every control output must be 0 or 1 by the end of
the reset and again 64 core cycles after the resets are released. The data
outputs, which matter only while their valid or enable output is asserted
(`o_prdata`, the AXI address fields, `o_scan_in`, `o_mem_sel`, `o_mem_addr`,
`o_mem_wdata`, `o_rep_data` and `o_fuse_prog_data`), are listed in the log
but not checked.

`bypass_boot_and_id` applies the same reset from X and then runs the
top-level testbench of `dv/env` on the netlist. It boots from a flash image
with a bypass header, compares the boot status with the reference model,
waits for the partitions to be released and reads the ID and build
registers. The simulation runs at about 5 core cycles per second.

Note that the cell models give X whenever an XOR-based select sees X on its
unused input, where silicon settles to 0 or 1. A register without reset that
feeds such a select shows X in simulation even though the design does not
depend on its value, so a failure is traced before it is taken as a design
fault. The CRC state register `state_r` of `mbst_boot_crc` is reset for this
reason. Every record's first beat replaces it, but in an earlier netlist its
unknown start value passed such a select into the CRC check and made the boot
status X.

## Scan fault coverage

`make fault-coverage` maps `mbst_march` and `mbst_sched` with Yosys to its
internal two-input gates, multiplexers and plain flops. Enables and synchronous resets are
unmapped into gates, so they carry faults like other logic. The RAM wrappers
stay black boxes, and their ports become ports of the unit, so RAM read data
is a pseudo-input. kyupy 0.0.5 reads only flat gate-level Verilog in the cell
libraries it knows (GSC180, two Nangate libraries and two SAED libraries), so
the script gives it a library of the Yosys gate cells. kyupy reads every
assign statement of the netlist as a fork, and it never schedules the driver
of a net that has a fork nothing reads. The script removes those forks first,
and it stops with an error if any gate input other than the clock still reads
a line without a simulated value.

The units are taken as full scan. Every flop is a pseudo-input and a
pseudo-output, as kyupy's logic simulator treats flops, so each pattern is one
combinational evaluation. A fault is detected when it changes a unit output or
a flop input in any pattern.

The patterns come from the PRPG and phase shifter of the Python LBIST model,
seeded with `0x9E3779B97F4A7C15`. The pseudo-inputs are the input ports in
port-list order (bus bits most significant first, the clock left
out) followed by the flops in netlist order. Pseudo-input k is cell k div 128
of chain k mod 128, so the unit looks like one partition of 128 chains of
length L. Pattern j is the chain contents after L shift strobes, strobes jL
to jL+L-1 of the stream, and the bit entered at strobe s of a load ends in
cell L-1-s. The script checks its stream against the model's phase shifter and
its first two loads against the model's scan loads.

Faults are stuck-at-0 and stuck-at-1 on every gate output and every gate input
(the stem and each branch of a net), collapsed by equivalence. The lines that
reach no output (the clock net and unused input bits) are left out. kyupy
injects each fault into its fanout cone, first with 256 patterns, then with
all 16,384 for the faults still undetected, and last with the stored seeds
for the faults that the random patterns leave. Two figures are printed for
each unit, the coverage of the 16,384 random patterns and the coverage with
the stored seeds added. The target of 90% applies to the first, and the run
fails below it. Undetected faults are listed in
`build/fault_coverage/mbst_<unit>_undetected.txt`, each marked as never
excited (the line never takes the opposite value in any pattern) or not
propagated, with the output or flop nearest to it in its fanout cone. The ten
largest of these classes are printed.

### Stored seeds

The stored seeds are run as LBIST reseeding runs them. After the N = 16,384
random patterns, seed i is loaded into the PRPG at the first strobe of
pattern N + iP, and the PRPG steps as usual through the P patterns that
follow. Each unit has its own seed file, `dv/tests/cases/seeds_march.txt` and
`dv/tests/cases/seeds_sched.txt`, with a `patterns_per_seed` line followed by
one hexadecimal seed a line. The script compares the loads of the first
three seeds with the scan-in stream of the model's reseeded test, and it
stops with an error when a seed file is missing or breaks the seed rules of
the LBIST record (at most 512 seeds, none of them zero, P a power of two up
to 256).

`make seeds` writes the seed files with `scripts/gen_seeds.py`, which maps
and loads the unit as above and fault-simulates the random patterns first.
Every scan-in bit after a reload is a linear function of the seed over
GF(2), so a set of care bits becomes a seed by solving at most 64 equations.
For each fault left, the generator justifies the value opposite to the stuck
value back to the pseudo-inputs and sensitizes a path to the nearest output
or flop, choosing among alternatives by SCOAP-style costs. The care bits
become equations of the current seed, and further faults are placed in the
same seed while the equations stay consistent and at least 4 seed bits are
left free. The first fault of a seed keeps its excitation even when no path
can be sensitized, because the random bits can still carry it to an output.
The free bits are drawn from a fixed-seed generator. Reconvergent paths are
not checked during the search, so 1,024 candidate seeds at a time are
fault-simulated, and seeds are kept greedily by the number of new faults
they detect. Each fault is tried at most five times. The generator stops at
512 seeds or after the run time in `SEED_MINUTES` (30 minutes per unit by
default). `SEED_UNITS` and `FAULT_UNITS` select units for `make seeds` and
`make fault-coverage`, and `FAULT_JOBS` sets the number of processes of
both. The faults left by the random patterns are kept in
`build/fault_coverage/mbst_<unit>_random_left.txt` under a hash of the
netlist, so a rerun on an unchanged netlist skips that simulation. The seeds
depend on the netlist and must be regenerated when the RTL of a unit
changes, otherwise the second figure drifts back towards the first.

The stored seeds were written by `make seeds SEED_UNITS=march SEED_MINUTES=15
FAULT_JOBS=2` and `make seeds SEED_UNITS=sched SEED_MINUTES=10 FAULT_JOBS=2`
on the present RTL, with the register file and TCAM elements of the march
engine and the five-bit cause field of the result record. In `mbst_march`
the 512 seeds were all kept from the first 1,024 candidates, and in
`mbst_sched` five rounds gave 364 seeds before every fault had used its
tries. The two runs took 6 min 36 s and 5 min 26 s on a machine shared with
a layout.

The figures below come from `make fault-coverage FAULT_UNITS=march
FAULT_JOBS=2` followed by the same with `FAULT_UNITS=sched`, on the same RTL
and machine. The march run took 107 s of synthesis, 64 s of netlist load and
709 s of simulation, and the sched run 21 s, 9 s and 267 s. The simulation
time varies with the load of the machine, and an earlier march run on the
same netlist took 284 s.

| Unit | Collapsed faults | Random patterns | Coverage | Seeds (P) | Patterns with seeds | Coverage with seeds |
|---|---|---|---|---|---|---|
| `mbst_march` | 509,226 | 16,384 | 96.04% | 512 (1) | 16,896 | 97.72% |
| `mbst_sched` | 76,698 | 16,384 | 95.72% | 364 (1) | 16,748 | 98.58% |

The seeds detect 8,570 more faults in `mbst_march` and 2,197 more in
`mbst_sched`. The seeds solved for the RTL before the register file and TCAM
change detected only 2,666 and 96 more on the present netlists (96.56% and
95.84%). In `mbst_march` the lowest-failing-bit encoders still hold the
largest classes, seen at the failure detail they write for the fail queue
(`fail_detail`, 5,460 not propagated and 2,248 never driven to 0), followed
by the queue head pointer (`head_r`, 2,251). In `mbst_sched` the record push
(`o_push_record`, 202) and the per-slot registers (`weight_r` 189,
`slot_entry` 163) lead the 1,087 faults left.

## Results

The last `make synth` of the whole default design ran on the present RTL,
with the present constraints. It took 5 min 19 s with `SYN_JOBS=4` on a
machine shared with tests. The design has 717,041 cells, of which 102,592
are flops, and 105,128.7 µm² of cell and macro area. Every unit meets setup at the slow corner and 2.5 ns with zero
total negative slack, and every hold check passes with ideal clocks (worst
40.1 ps, in the instruction shift register of the TAP). The paths to the
top-level outputs have 1,643.4 ps of slack in the core domain and 3,910.9 ps
in the tck domain.

| Unit | Cells | Flops | Area (µm²) | Worst setup slack (ps) |
|---|---|---|---|---|
| `mbst_regs` | 6,256 | 851 | 1,300.7 | 925.2 |
| `mbst_boot` | 16,805 | 3,496 | 2,602.3 | 964.1 |
| `mbst_sched` | 32,481 | 5,524 | 7,690.8 | 997.6 |
| `mbst_fault` | 4,597 | 748 | 643.8 | 1,273.0 |
| `mbst_part` | 6,733 | 1,153 | 960.9 | 1,499.5 |
| `mbst_clk` | 2,726 | 628 | 427.3 | 1,522.7 |
| `mbst_prpg` | 50,848 | 9,468 | 8,975.3 | 1,177.0 |
| `mbst_resp` | 141,049 | 17,834 | 19,893.5 | 1,157.1 |
| `mbst_dump` | 28,735 | 5,686 | 4,247.2 | 633.1 |
| `mbst_march` | 232,855 | 36,313 | 32,198.0 | 650.8 |
| `mbst_bira` | 184,849 | 19,283 | 24,852.4 | 562.8 |
| `mbst_osc` | 8,187 | 1,350 | 1,182.4 | 1,054.4 |
| `mbst_jtag` | 920 | 258 | 154.1 | 2,128.2 |

The dump FIFO (32 by 128 bits) is 4,096 bits, at the wrapper's threshold, so
it is built from flops rather than a macro, and it is 4,096 of the dump
unit's 5,686 flops. The worst path of `mbst_dump` ends at the dump pointer,
which moves past the new region.

The JTAG unit's worst path in the tck domain has 3.9 ns of slack in the
half period from the falling-edge TDO flops to the output.

The units changed by launch-on-shift were also timed alone with `make
synth-<unit>` on the same RTL before the scheduler and repair changes were
merged, with their ports constrained like top-level ports: `mbst_prpg`
1,107.1 ps, `mbst_clk` 729.8 ps, `mbst_boot` 925.7 ps and `mbst_regs`
1,081.9 ps of setup slack. An earlier run, before the repair unit was
pipelined, gave -1,871.8 ps in `mbst_bira`, which the registered fuse CRC,
the registered program clears and the pipelined allocator removed.

The layouts marked "present check" ran with `make pnr-<unit>` on the
present RTL and constraints, two or three at a time on one machine of 8
cores and 24 GiB that also ran `.ci/run` for 48 minutes, with `PNR_CORES`
6 for `mbst_prpg`, `mbst_march` and `mbst_bira` and 2 for the others, and were checked again with `make pnr-check-<unit>` by the present
`pnr_check.tcl`. The other rows are earlier layouts, run with `make pnr
PNR_UNITS=<unit>` on a machine shared with test runs, synthesis and other
layouts (`PNR_CORES` threads each, 3 to 6 in the last runs), and checked by
the `pnr_check.tcl` of their time, which did not yet check clock periods,
port delays on both edges, timing exceptions or parasitics. The run times
are wall-clock figures of a loaded machine. Each unit in the table routes
every net with no DRC violation and meets setup and hold at both corners,
except the attempts marked as missed. The port delays column gives the
constraints of each layout: the reference pin of the present constraints, or
the port edge with a 90 ps minimum input delay of the earlier ones. The
crossing bounds apply only to `mbst_osc` and `mbst_jtag`, the units with more
than one clock, so the present constraints of every other unit are those of
its layouts on the reference pin.

| Unit | Port delays | Run time | Nets | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) |
|---|---|---|---|---|---|---|---|
| `mbst_prpg`, 8 partitions, 30% core, 50 ps hold repair margin, present check | reference pin | 63 min | 30,744 | 535.0 | 71.4 | 788.1 | 22.0 |
| `mbst_march`, 2 groups, 2 engines, 72-bit data, 25% core, present check | reference pin | 92 min | 41,632 | 697.7 | 36.3 | 1,287.3 | 21.2 |
| `mbst_bira`, 1 group, 1 engine, 72-bit data, 25% core, present check | reference pin | 135 min, 68 of them held | 31,528 | 754.4 | 50.1 | 1,396.6 | 32.9 |
| `mbst_boot`, full size, 40% core, present check | reference pin | 65 min | 19,822 | 1,094.2 | 57.6 | 1,528.0 | 42.5 |
| `mbst_regs`, 20 ps hold repair margin, present check | reference pin | 39 min | 8,524 | 611.4 | 45.8 | 891.7 | 15.3 |
| `mbst_osc`, present check | reference pin | 34 min | 9,890 | 1,114.7 | 53.6 | 1,467.2 | 38.4 |
| `mbst_part`, present check | reference pin | 28 min | 7,247 | 1,027.3 | 63.5 | 1,409.1 | 43.6 |
| `mbst_fault`, present check | reference pin | 15 min | 5,249 | 1,101.4 | 47.1 | 1,432.6 | 40.3 |
| `mbst_clk`, present check | reference pin | 12 min | 3,580 | 636.5 | 52.4 | 835.0 | 40.6 |
| `mbst_jtag`, present check | reference pin | 8 min | 1,052 | 1,421.6 | 50.1 | 1,604.6 | 28.9 |
| `mbst_osc`, present RTL and crossing bounds | reference pin | 11 min | 9,890 | 1,114.7 | 53.6 | 1,467.2 | 38.4 |
| `mbst_jtag`, present RTL and crossing bounds | reference pin | 4 min | 1,052 | 1,421.6 | 50.1 | 1,604.6 | 28.9 |
| `mbst_dump`, full size, 40% core, dump RTL | reference pin | 33 min | 33,498 | 356.7 | 46.3 | 704.4 | 32.1 |
| `mbst_resp`, 2 partitions, 20 ps hold repair margin, dump RTL | reference pin | 33 min | 24,512 | 520.5 | 30.9 | 760.6 | 12.5 |
| `mbst_regs`, 20 ps hold repair margin, dump RTL | reference pin | 12 min | 8,524 | 611.4 | 45.8 | 891.7 | 15.3 |
| `mbst_prpg`, 8 partitions, 30% core, 20 ps hold repair margin, dump RTL (missed) | reference pin | 32 min | 29,548 | 538.5 | 15.8 | 789.1 | -1.1 |
| `mbst_fault`, dump RTL | reference pin | 5 min | 5,249 | 1,101.4 | 47.1 | 1,432.6 | 40.3 |
| `mbst_boot`, full size, 40% core, dump RTL | reference pin | 20 min | 19,822 | 1,094.2 | 57.6 | 1,528.0 | 42.5 |
| `mbst_sched`, 30% core, 30 ps hold repair margin, dump RTL | reference pin | not recorded | 42,195 | 301.6 | 45.1 | 1,079.3 | 1.8 |
| `mbst_sched`, 30% core, dump RTL, first attempt (missed) | reference pin | 67 min | 41,959 | 302.6 | 32.5 | 1,079.3 | -8.1 |
| `mbst_sched`, 30% core | reference pin | 117 min | 41,172 | 435.3 | 48.8 | 1,122.8 | 8.1 |
| `mbst_march`, 2 groups, 2 engines, 72-bit data, 25% core | reference pin | 66 min | 41,647 | 602.8 | 31.3 | 1,255.1 | 21.6 |
| `mbst_bira`, 1 group, 1 engine, 72-bit data, 25% core | reference pin | 59 min | 31,513 | 747.6 | 66.0 | 1,382.1 | 35.1 |
| `mbst_prpg`, 8 partitions, 30% core | reference pin | 37 min | 29,246 | 649.8 | 7.8 | 1,249.2 | 4.7 |
| `mbst_resp`, 2 partitions, 20 ps hold repair margin | reference pin | 34 min | 23,436 | 786.6 | 23.8 | 1,303.6 | 8.9 |
| `mbst_regs`, 20 ps hold repair margin | reference pin | 11 min | 6,146 | 714.9 | 43.9 | 1,281.4 | 11.5 |
| `mbst_boot` | port edge | 153 min | 19,145 | 1,119.9 | 47.6 | 1,545.5 | 41.8 |
| `mbst_clk` | port edge | 10 min | 3,611 | 634.5 | 11.6 | 830.0 | 45.0 |
| `mbst_fault` | port edge | 22 min | 5,172 | 1,247.0 | 12.8 | 1,511.6 | 46.6 |
| `mbst_part` | port edge | 54 min | 7,294 | 1,040.6 | 23.9 | 1,429.9 | 44.2 |

The layouts of `mbst_fault` and `mbst_part` ran on the RTL before
reseeding, and `mbst_boot` on the RTL before the register file and TCAM
instruction checks. The scan dumps changed `mbst_prpg`, `mbst_resp`,
`mbst_sched`, `mbst_regs`, `mbst_boot` and `mbst_fault`. The rows marked
"dump RTL" ran on the present RTL, with the dumps, and the other layouts on
the reference pin ran on the RTL before them. `mbst_boot` ran on the RTL with
its address width parameter, whose default build has the same logic as
before. `mbst_prpg` missed hold on the present RTL in both attempts (below).
The first attempt of `mbst_sched` on the present RTL (from the revision
before the boot unit's address width parameter, which does not change
`mbst_sched`) routed every net with no DRC violation, with no hold buffer
inserted after clock tree synthesis or global routing, and missed hold at the
fast corner by 8.1 ps, so its second attempt has a 30 ps hold repair margin.
The second attempt inserted no hold buffer after clock tree synthesis and
236 after global routing, and meets every check.

`mbst_osc` and `mbst_jtag` ran on the present RTL with the crossing bounds.
The layout check found every crossing endpoint bounded, and no endpoint
without a timing check. The crossing slacks after routing are these.

| Unit | Crossing | Endpoints | Bound | Worst slack |
|---|---|---|---|---|
| `mbst_osc` | `osc` to `ref` | 23 | 2.5 ns | 2,342.5 ps |
| `mbst_osc` | `pll` to `ref` | 23 | 2.5 ns | 2,342.7 ps |
| `mbst_osc` | `ref` to `core` | 22 | 2.5 ns | 2,301.0 ps |
| `mbst_osc` | `core` to `ref` | 19 | 10 ns | 9,807.9 ps |
| `mbst_jtag` | `tck` to `core` | 46 | 2.5 ns | 2,290.8 ps |
| `mbst_jtag` | `core` to `tck` | 36 | 20 ns | 19,786.3 ps |

`mbst_sched` is laid out at full size. The flow's own synthesis gives
36,221 cells with 5,468 flops and the two macros of the first-run detail
RAM, on a 30% core. Its clock tree has five levels of buffers to the flops,
and the macro branch gets five delay buffers. Hold repair found no
violation after clock tree synthesis, and after global routing it inserted
75 buffers on internal paths into the write data of the detail RAM macros,
which have a 50 ps hold time. The first detailed routing pass left 13,332
violations, which the optimization passes removed, and the router peaked at
16.4 GB with four threads.

The layouts on the reference pin have the following cells (from the flow's
own synthesis), core use and hold repair. The hold buffers are those that
the resizer inserts after clock tree synthesis and after global routing.

| Unit | Cells | Core use | Hold buffers, clock tree synthesis | Hold buffers, global routing | Router peak |
|---|---|---|---|---|---|
| `mbst_march`, present RTL | 43,565 | 26% | 1 | 0 | 16.4 GB |
| `mbst_bira`, present RTL | 33,054 | 25% | 0 | 0 | 13.5 GB |
| `mbst_prpg`, 50 ps margin | 27,016 | 32% | 1,138 | 210 | 12.7 GB |
| `mbst_part` | 7,361 | 41% | 0 | 0 | 2.9 GB |
| `mbst_clk` | 3,142 | 43% | 0 | 0 | 1.8 GB |
| `mbst_osc` | 9,657 | 42% | 0 | 0 | 4.0 GB |
| `mbst_jtag` | 931 | 45% | 0 | 0 | 1.7 GB |
| `mbst_dump` | 34,411 | 41% | 0 | 0 | 11.4 GB |
| `mbst_resp`, 20 ps margin, dump RTL | 23,532 | 40% | 745 | 0 | 9.7 GB |
| `mbst_regs`, 20 ps margin, dump RTL | 6,929 | 43% | 226 | 32 | 4.5 GB |
| `mbst_prpg`, 20 ps margin, dump RTL | 27,016 | 32% | 85 | 67 | |
| `mbst_fault`, dump RTL | 4,442 | 43% | 0 | 0 | 2.9 GB |
| `mbst_boot`, dump RTL | 20,365 | 40% | 0 | 0 | 7.5 GB |
| `mbst_sched`, 30 ps margin, dump RTL | | 30% | 0 | 236 | |
| `mbst_sched`, dump RTL, first attempt | 36,462 | 30% | 0 | 0 | |
| `mbst_sched` | 36,221 | 30% | 0 | 75 | 16.4 GB |
| `mbst_march` | 43,564 | 26% | 2 | 0 | 16.2 GB |
| `mbst_bira` | 33,053 | 25% | 0 | 0 | 12.7 GB |
| `mbst_prpg` | 26,922 | 32% | 2 | 0 | 12.7 GB |
| `mbst_resp`, 20 ps margin | 23,132 | 41% | 114 | 75 | 9.8 GB |
| `mbst_regs`, 20 ps margin | 4,821 | 43% | 118 | 79 | 3.4 GB |

The first layout of `mbst_regs` on the earlier constraints, without a hold
margin, missed hold at the fast corner by 1.8 ps on the write address of the
result queue's register file macro, which has a 50 ps hold time. Hold
repair with a 20 ps margin inserted 965 buffers after clock tree synthesis
and left every path positive after routing.

On the reference pin `mbst_regs` was first laid out without the margin
(4,821 cells, 43% core use, 9 minutes). Hold repair inserted 2 buffers after
clock tree synthesis and 27 after global routing, and every net was routed
with no DRC violation, but the routed layout missed hold at the fast corner
by 5.3 ps, from `i_push_record` into the write data of the same macro (setup
711.3 / 1,280.6 ps and hold 14.8 / -5.3 ps at the slow / fast corner). The
macro's write clock arrives at 90.1 ps at the fast corner, 10.5 ps after the
reference pin, and its 50 ps hold time leaves the path no room, so the unit
keeps its 20 ps margin. The second layout, with the margin, meets every
check (table above).

`mbst_resp` at 2 partitions was first laid out on the reference pin without
a margin (40% core). Hold repair inserted 1 buffer after clock tree
synthesis and none after global routing, every net was routed with no DRC
violation, and the routed layout had 783.3 / 1,301.7 ps of setup and
14.6 / -5.7 ps of hold slack at the slow / fast corner, so it missed
fast-corner hold by 5.7 ps. It was laid out again with the same 20 ps hold
repair margin as `mbst_regs`, which meets every check.

`mbst_dump` is laid out at full size (34,411 cells in the flow's synthesis,
with the 4,096 flops of its FIFO) on a 40% core and completed at the first
attempt. Hold repair found no violation after clock tree synthesis or after
global routing.

`mbst_prpg` at 8 partitions on a 30% core completed at the first attempt on
the reference pin. Hold repair inserted 2 buffers after clock tree
synthesis, against the resizer's limit of about 6,000 buffers reached on the
port edge, and none after global routing.

On the present RTL, with the scan dumps, `mbst_resp` and `mbst_regs` met
every check at the first attempt with their 20 ps margins. Hold repair
inserted 745 buffers after clock tree synthesis and none after global
routing in `mbst_resp`, and 226 and 32 in `mbst_regs`. `mbst_fault` met
every check without a hold buffer. `mbst_prpg` at 8 partitions (27,016
cells, 30% core) found no hold violation to repair after clock tree synthesis
or after global routing, and its routed layout, with every net routed and no
DRC violation, missed hold at the fast corner by 6.6 ps (setup 539.3 /
789.9 ps and hold 12.0 / -6.6 ps at the slow / fast corner). It is laid out
again with the same 20 ps hold repair margin as `mbst_resp` and
`mbst_regs`, and that second attempt missed fast-corner hold too (hold
15.8 / -1.1 ps). After global routing of that attempt the repair had left
22.2 ps of hold slack at the fast corner on the estimated parasitics, so
extraction took about 23 ps back, at the write data of the seed RAM macro,
whose 50 ps hold time and later clock leave its inputs the least room. The
third attempt aims hold repair at 50 ps, twice that error. It inserted 1,138
buffers after clock tree synthesis and 210 after global routing, and meets
every check with 22.0 ps of hold slack at the fast corner.

`mbst_march` at 2 groups, 2 engines and 72-bit data has 43,564 cells with
the register files and TCAMs (32,369 before them) and a design area of
6,043 µm² on a 23,544 µm² core. Its clock tree has five levels of buffers to
7,057 clock pins. Hold repair inserted 2 buffers after clock tree synthesis,
on the group read data into the crossbar's read data registers, and none
after global routing. The first detailed routing pass left 12,398
violations, which the optimization passes removed, and the router peaked at
16.2 GB with four threads. The last layout on the port edge, before the
register files and TCAMs, had 783.9 / 1,318.5 ps of setup and 64.5 /
32.1 ps of hold slack at the slow / fast corner. An attempt at 4 groups on a
40% core was killed for lack of memory at 12.8 GB in the first optimization
pass. The layout of the present RTL, with the scan dumps, has 43,565 cells in
the flow's synthesis. Hold repair inserted 1 buffer after clock tree
synthesis and none after global routing, the first detailed routing pass
left 12,177 violations, which four optimization passes removed, and the flow
peaked at 16.4 GB with six threads. It meets every check.

`mbst_bira` completed for the first time on the reference pin, at 1 group,
1 engine and 72-bit data on a 25% core (33,053 cells, 4,495 µm² on a
17,690 µm² core). Its clock tree has five levels of buffers to 4,485 clock
pins, and hold repair found no violation after clock tree synthesis or
after global routing. The first detailed routing pass left 11,640
violations, and the fourth optimization pass removed the last 114. The
router peaked at 12.7 GB with four threads. The layout of the present RTL
(33,054 cells in the flow's synthesis) found no hold violation to repair
either. Its first detailed routing pass left 11,737 violations, which four
optimization passes removed, and the flow peaked at 13.5 GB with six
threads. Its router was held stopped for 68 minutes while `mbst_march` was
routed, to keep the two routers from running at once. It meets every check.

The clock insertion and the reference pin of each layout are given below,
rising edge, from `pnr_check.tcl` on the routed database. The spread from
the reference pin to the earliest and the latest clock pin of the tree
bounds the error of the port delays. The reference pin columns give the
pin's early and late arrival. The single figure of `mbst_sched` comes from
an earlier form of the check.

| Unit | Clock | Insertion WC (ps) | Reference pin WC (ps) | Insertion BC (ps) | Reference pin BC (ps) |
|---|---|---|---|---|---|
| `mbst_sched` | `core` | 287.3 to 353.1 | 328.7 | 166.3 to 210.7 | 190.8 |
| `mbst_march` | `core` | 236.1 to 277.2 | 246.2 to 263.5 | 144.1 to 174.0 | 150.7 to 161.4 |
| `mbst_march`, present RTL | `core` | 231.3 to 278.9 | 242.3 to 258.9 | 141.7 to 173.9 | 147.0 to 157.0 |
| `mbst_bira` | `core` | 213.7 to 246.7 | 224.4 to 238.4 | 128.3 to 152.0 | 136.6 to 145.6 |
| `mbst_bira`, present RTL | `core` | 205.4 to 242.1 | 207.1 to 219.5 | 120.8 to 148.4 | 123.4 to 131.2 |
| `mbst_dump` | `core` | 210.5 to 240.1 | 216.6 to 230.8 | 125.1 to 145.7 | 127.0 to 135.1 |
| `mbst_resp`, dump RTL | `core` | 207.7 to 260.0 | 212.1 to 226.6 | 122.7 to 161.1 | 126.3 to 135.3 |
| `mbst_regs`, dump RTL | `core` | 143.6 to 167.3 | 145.0 to 157.6 | 78.7 to 94.0 | 79.6 to 86.1 |
| `mbst_fault`, dump RTL | `core` | 131.1 to 150.7 | 133.5 to 146.8 | 66.5 to 78.1 | 69.0 to 75.2 |
| `mbst_prpg` | `core` | 238.3 to 290.8 | 264.9 to 280.5 | 135.9 to 170.0 | 151.9 to 161.4 |
| `mbst_prpg`, 50 ps margin | `core` | 248.1 to 291.1 | 255.7 to 270.0 | 148.3 to 178.7 | 153.7 to 162.7 |
| `mbst_resp` | `core` | 197.1 to 255.3 | 213.2 to 228.7 | 114.8 to 158.2 | 126.0 to 135.6 |
| `mbst_regs` | `core` | 135.7 to 160.2 | 143.1 to 155.2 | 74.4 to 91.0 | 79.8 to 86.5 |

### Input hold in the larger units

On the earlier constraints the port delays referred to the port edge, and
the minimum input delay of 90 ps stood for a launching flop clocked 60 ps
after it. In the units with about 5,000 flops the clock tree has four to
six levels and clocks the flops far later, so every input that reaches a
flop through a few gates violated hold after clock tree synthesis. Before
hold repair the worst hold slack at the slow corner was -271.3 ps in
`mbst_sched` (1,216 endpoints), -287.4 ps in `mbst_prpg` on a 30% core and
-384.6 ps on a 20% core (3,217 endpoints). Hold repair inserted 6,468 and
6,745 buffers in the two attempts on `mbst_sched` and 4,667 in `mbst_resp`.

With the reference pin the same `mbst_sched` needs no hold buffer after
clock tree synthesis and 75 after global routing, none of them on an input
path. `mbst_march` needs 2 after clock tree synthesis and none after global
routing, and `mbst_bira` none at all. In the first layout of `mbst_resp` at
2 partitions on these constraints, hold repair inserted 1 buffer after clock
tree synthesis, against 4,667 on the port edge, and none after global
routing. Its second layout, with the 20 ps margin that the fast corner
needed, inserted 114 and 75, on internal paths. `mbst_prpg` needed 2 after
clock tree synthesis, against the 6,041 and 6,211 of its two attempts on the
port edge, which both stopped at the resizer's limit.

The attempts on the earlier constraints are kept here for their figures.
`mbst_prpg` did not complete in two attempts, both at 8 partitions (27,177
cells, 3,110 ports). On a 20% core hold repair after clock tree synthesis
stopped at the resizer's buffer limit (6,211 buffers) with -306.4 ps of
hold slack left, and on a 30% core it stopped at the same limit (6,041
buffers) with -181.0 ps left, on the input paths from `i_resp_result` into
the channels' done registers and into the seed RAM write data. No layout
reached routing.

`mbst_sched` on a 40% core met hold after 6,468 repair buffers, but the
detailed placement that follows hold repair could not legalize them
(DPL-0036). Its second attempt, on a 30% core, met hold after 6,745 buffers
and passed global routing, and its router was killed by the kernel for lack
of memory (15.1 GB) at 40% of the first detailed routing pass, with 3,249
violations, while `mbst_resp` was routed beside it.

`mbst_resp` at 2 partitions (40% core) met hold after clock tree synthesis
with 4,667 repair buffers, passed global routing with no setup or hold
violation, and was in the router's second pass (first optimization
iteration) when it was stopped, with 10,514 violations after the first
pass and 4,693 at 80% of the second.

`mbst_bira` did not complete in two attempts. The first, at 4 groups and
2 engines on a 40% core (38,137 cells then), stopped in detailed routing
with 4,417 violations at 40% of the first pass. The second, at 2 groups and
2 engines on a 25% core, has 63,074 cells with the fuse word checks, passed
placement, clock tree synthesis and global routing with 569.6 ps of setup
slack at the slow corner with estimated parasitics, and reached 15,559
violations at 80% of the first detailed routing pass at 20.6 GB. It was
stopped there, because the machine had 1 GB of memory left. A third
attempt, at 1 group, 1 engine and 72-bit data on the 25% core after the
repair RAM and the fuse unit were reduced, passed placement, clock tree
synthesis and global routing with 689.8 ps of setup slack at the slow
corner with estimated parasitics, ended the first detailed routing pass
with 12,595 violations at a peak of 13.2 GB, and was in the router's
optimization passes (45 violations at 80% of the third) when it was
stopped. A fourth run of the same size was stopped in clock tree synthesis
to free the machine for the other units. The third attempt is its best
figure.

`make gate` ran on the netlist of the last `make synth` run, on the present
RTL. The two tests took 4 min 32 s, both passing, with the boot seen done by
cycle 31. The reset test holds TRST low with TCK stopped and TMS high through
the reset, checks `o_tdo_en` and the debug port between `u_jtag` and
`u_regs` with the other control outputs, and then runs six TCK cycles with
TMS high, over which no control output may be unknown.

| Test | Result |
|---|---|
| `outputs_known_after_reset` | passed, every control output known from core cycle 2 of 89 in reset, after release and over the six TCK cycles |
| `bypass_boot_and_id` | passed, boot seen done by cycle 31 of the testbench, test ended at cycle 1,041 (1.0 cycles per second) |

At the end of the reset the data outputs `o_araddr` (29 bits), `o_arlen`,
`o_fuse_prog_data`, `o_scan_in` and the debug request payload of `u_jtag` are
X, and after the release `o_fuse_prog_data`, `o_scan_in` and the debug
request payload still are. The payload has no reset by design and is loaded
when a request rises. Their registers have no reset
and are written before their qualifier is asserted. The fuse unit loads
`prog_data_r` from the repair RAM before it raises `o_fuse_prog_valid`, and a
PRPG channel loads its scan-in word at the first shift of a test.

A run with flops that start at random values, as the RTL tests do, was tried
with a behavioural flop model on an earlier netlist, but Icarus did not finish
compiling it within 20 minutes.

`make fault-coverage` ran on the present RTL with the stored seeds, and its
figures are given under Stored seeds above. Both units meet the 90% target with the random patterns alone. A
priority encoder over 144 bits, as in the lowest-failing-bit encoders of
`mbst_march`, tells its upper positions apart only when every lower bit of
the compare vector is zero, and a random vector almost always has a low bit
set, which is why that class leads before and after the seeds.

### Size of the repair unit

The size of `mbst_bira` was taken from Yosys runs of the `make synth` script
with the unit as the top and its hierarchy kept. Each submodule is then
mapped and counted on its own. The engine, CAM and allocator counts vary by
up to 5% between runs of the same RTL, because abc maps each module
separately. At full size these and the chains were counted before the
repair RAM change, which did not touch them. The unit was also mapped
flattened at the layout size, as the layout flow does.

| Submodule | Instances, full size | Cells, full size | Flops, full size | Cells, layout size | Flops, layout size |
|---|---|---|---|---|---|
| `mbst_bira_cam` | 8 | 92,730 | 5,456 | 12,195 | 682 |
| `mbst_bira_engine` | 8 | 48,077 | 5,992 | 5,886 | 746 |
| `mbst_bira_alloc` | 8 | 28,520 | 4,184 | 3,589 | 523 |
| `mbst_bira_chain` | 16 | 10,320 | 2,352 | 671 | 147 |
| `mbst_bira_fuse` | 1 | 5,389 | 693 | 1,644 | 379 |
| `mbst_bira_crc` | 3 | 2,730 | 0 | 2,685 | 0 |
| `mbst_ram_1p` (repair RAM) | 1 | 309 | 95 | 6,853 | 1,598 |
| `mbst_bira` (own logic) | 1 | 4,456 | 487 | 597 | 204 |
| total | | 192,531 | 19,259 | 34,120 | 4,279 |

The full size is 16 groups, 8 engines and 144-bit data, and the layout size
is 1 group, 1 engine and 72-bit data. At full size the repair RAM is three
`fakeram7_256x32` macros, which the cell counts leave out. At the layout
size it holds 1,504 bits and is built from flops.

The eight engines with their CAMs and allocators hold 88% of the cells at
full size. The unit grows almost in proportion to the engines, and the
chains grow with the groups. The fuse unit and the three CRC trees (8,119
cells) do not scale with either, and at the layout size they are 13% of the
unit. The CAM is the largest block, and its size hardly changes between
144-bit and 72-bit data, which shows that most of it does not depend on
the column masks.

The repair RAM now keeps only the repair and its CRC, 94 bits a word
instead of 128. The macro field of a stored word is its address and the
reserved fields are zero, so both are rebuilt at the RAM port and still
enter the CRC. At full size this replaces one `fakeram_256x128` macro
(1,376 µm²) by three `fakeram7_256x32` macros (1,032 µm²). At the layout
size the flops of the RAM fall from 2,176 to 1,598 and its cells from 9,367
to 6,853 in the hierarchical count. Flattened synthesis had already removed
most of the constant bits, and the flattened unit falls only from 33,501 to
32,722 cells. The program bookkeeping no longer shifts a vector of every
macro for each engine, and the fuse unit keeps the last commit of each
engine instead of a registered copy of the clear vector of every macro.
With the narrower RAM port this takes the logic outside the engines and
chains at full size from 16,160 to 12,884 cells and from 1,545 to 1,275
flops. Flattened, `make synth-bira` on the present RTL gives 183,559 cells,
19,233 flops and 24,708.2 µm², against 184,498 cells, 19,504 flops and
25,180.6 µm² in the last `make synth`. Timed alone, the unit has 470.4 ps
of setup slack, on the program clears into `pending_r` of the fuse unit.

`mbst_bira` is now laid out at 1 group, 1 engine and 72-bit data on a 25%
core, where it has 32,722 cells flattened, fewer than the 43,564 cells of the
`mbst_march` layout that completed. The flattened count at 2 groups and
2 engines with 144-bit data is 59,780 cells.
