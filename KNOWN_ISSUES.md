# Known issues

Each line is a failing test, a missed or unmeasured target, a feature not
yet built, or a weakness found by review, with its reason.

- Long forms outside `make test`: `top_fallback.fallback_fails_faulty_group` (DR-1) and `top_review.fallback_trace_requests_pll` (SR-3) march all 16 groups of 4,096-word macros and run only with `make test-slow`. Their short forms run in `make test`. With the register file and TCAM programs at positions 12 to 15 a fallback session is now about 1.67 million cycles, about 30% longer. `top_classes.fallback_fault_free_chip` and `top_classes.fallback_faulty_regfile_and_tcam` (TR-5) take 22 to 37 minutes each and `top_classes.tcam_sizes_largest` (TR-2, 2,048 and 4,096 entries) 128 s, so they run only with `make test-slow`, and `make test` runs TCAMs of 2 to 1,024 entries and the class-lacks-element case of TR-5. `top_review.fallback_trace_requests_pll` passed with the class programs in a `--slow` run of that item alone (30 min 51 s on a shared machine).
- Simulation speed: the Verilator model runs at about 900 cycles per CPU second with all four clocks, most of it in logic driven by the inputs, which Verilator evaluates again at every clock edge. The environment adds under 10%. Tests that measure neither counter clock run the oscillator at 25 MHz and the PLL observation clock at 50 MHz (`Bench.unmeasured_counter_clocks`), which raised the idle simulation speed by about half. `top_random` sets both clocks per session (`Bench.counter_clocks`): the oscillator runs at its measured rate only in sessions with a trim or trace whose counts are checked, and the PLL observation clock only while such a session holds `o_pll_req` high.
- Undriven nets: Yosys `read_slang` ties undriven nets to x, so `make elab` cannot see them. They are caught by `make lint` (Verilator UNDRIVEN and the slang checks in `rtl/lint/slang.f`).
- Formal depth: the scheduler proof is bounded, at 15 cycles from reset at full size (14 for the record properties), and at 22 cycles on a reduced package (4 partitions, 2 engines, 16 entries) with one entry per session, no clock or quiesce events and an unpopped queue, which includes one complete retry. Deferred and cancelled retries, and retries beside other entries, are covered by simulation only. The capture channel is proved at a small timeout and the partition unit at 2 partitions. The debug bridge is proved for 64 solver steps (32 core cycles) with TCK at most half the core clock and the reset-answer wait scaled to 6 cycles, which covers the first request with a reset of either side in each phase but not a long series of requests; its Verilator testbench runs the built 8:1 ratio and 24-cycle wait. The TAP controller and the JTAG data registers are proved at every depth against an IEEE 1149.1 reference, with the bridge status held to the rule that the bridge is proved to keep, but their cover task reaches only partial DBG_ACCESS scans (a complete scan from TRST is 124 solver steps), and complete scans are run by their Verilator testbench only.
- Repair throughput: a failing read that writes the fault CAM holds the fail queue for up to 9 cycles, plus 5 for the first read of a macro, and the repair RAM port can add up to 24 cycles under contention. `top_repair_contention.read_pressure` runs a stored program of 24 reads to each write on groups whose every read fails, with faults within and beyond what the repair analysis covers (must-repair rows and columns, a CAM overflow, too many rows or columns), and in its present seed the eight engines take failing reads in the same cycle in 4,866 cycles, 1,299 cycles have a chain loading beside seven engines with failing reads, and 43 have all eight with a program request up. At most seven engines can take failing reads while a chain loads, because an engine waits for its own group's chain. The specification gives a run length with failing reads for March C- only and the fail queue holds per read without a queue depth, so the test checks the cycles without a strobe inside elements against the sum of the hold bounds and only logs each run against the March C- form (first runs of 9,698 to 9,804 cycles against 9,912 to 10,232). The March C- case `repair_ram_contention` keeps its run targets, and its eight engines take failing reads in the same cycle in only 28 cycles.
- First-run detail of the scheduler: the detail kept between the runs of a retried test is a 25 by 96 RAM that the wrapper builds from about 2,400 flops.
- Port monitors: the oscillator unit's weight counts only in cycles where the trim codes change, and a trace is not seen at the ports. An MBIST counts at the lowest weight its session gives the group.
- Random regression: `top_random` runs seven base seeds and four seeds with PLL events on the default build, and three seeds on the reduced build. No lock loss is drawn while a trace measures its PLL windows (`top_trace` covers it directed), and no quiesce loss and clock event meet in one on-line session. An at-speed LBIST that starts or ends within 32 cycles of a clock event may end either way, and the check accepts both records. The fault of a late loss next to the release of the clock select may or may not be set. The reduced seeds draw capture procedures, transition faults and reseeded tests as the default seeds do. Each of them loads a capture table and keeps the first PLL request of its session free of clock events, so that some of its at-speed LBISTs reach their captures.
- Memory fault classes at the top: the 252 cases of `top_memory_faults` run on the default build with fuse programming off. The 51 cases of one boot, which cover every class, also run on the reduced build with repair cleared. With fuse programming on, `top_fuse` runs all 36 variants of the SRAM model's fault classes, three to a group on 32- and 64-word macros, not every placement.
- Fuse row check: the fuse unit knows only the build's largest macro, so a valid spare row past a smaller macro's words is loaded, takes a spare row and never matches a used address (specified under Repair word). The check of row bits at or above `MEM_ADDR_WIDTH` cannot fire in the default build. It runs at the top only on the narrow build (`MEM_ADDR_WIDTH` 10, `top_narrow`), which reaches `cp_fuse_reject_row`. The address bits of a march record range from 1 to the build's `MEM_ADDR_WIDTH`, and the built-in schedule uses that many. `top_narrow` runs a record of 10 address bits, all of them column bits, and boots records of 11 column bits and of 11 and 12 address bits, which are refused on the narrow build with cause 6 at the record and the boot-fallback fault. Before the boot unit took the build's width, it accepted those records and its built-in MBIST asked for 12 address bits on 10-bit lanes. On the narrow build the built-in schedule is checked only to start, not by its records.
- Fuse load during a RAM upset: the repair unit bench `tb_bira_upset` upsets stored repair RAM words between fuse words of their macros, with three seeds, and checks the load against the model as the Repair word section specifies it (an upset word counts as no word, so a later word is taken as the first and a macro with no later word gets no repair) and one parity fault at every read of an upset word. The upset cannot be injected at the top, because `FAULT_INJECT` and `PARITY_INJECT` do not reach the repair RAM, and a read of an upset word by a test's repair analysis is not tested.
- Layout (`make pnr`): on the present RTL and constraints `mbst_march` (2 groups, 2 engines, 72-bit data, 25% core), `mbst_bira` (1 group, 1 engine, 72-bit data, 25% core), `mbst_prpg` (8 partitions, 30% core), `mbst_regs`, `mbst_boot`, `mbst_osc`, `mbst_part`, `mbst_fault`, `mbst_clk` and `mbst_jtag` were laid out with `make pnr-<unit>` and meet every check of the present `pnr_check.tcl`. `mbst_dump` (full size), `mbst_resp` (2 partitions) and `mbst_sched` (full size, 30% core) have layouts on the same RTL and constraints that met the earlier form of the check, which did not check clock periods, port delays on both edges, timing exceptions or parasitics. They were not laid out again for lack of time, so `make pnr` has not been run as one command over all thirteen units on the present revision. `mbst_resp` and `mbst_regs` need a hold repair margin of 20 ps, `mbst_sched` 30 ps and `mbst_prpg` 50 ps, because each missed fast-corner hold with a smaller one, `mbst_prpg` by 6.6 ps without a margin and by 1.1 ps with 20 ps (synthesis notes). The smallest fast-corner hold slack is 1.8 ps, in `mbst_sched`.
- Layout check limits: `pnr_check.tcl` counts a net as routed when it has any wire, so a net whose wire does not reach every pin (an open) is not found by it. It reads port delays and timing exceptions from the constraints as the flow writes them with the final database, so a delay or exception written in another form than that of `write_sdc` is not recognized (a delay is then counted as missing and an exception as unlisted, both failures).
- Overlapping march unit tests: `tb_march.class_faults` runs every fault class of the register file and TCAM models under the built-in and four stored programs of each class with each background, and `tb_march_agree` runs one fault per run over every program and background of each class, so both check that the register file and TCAM runs of `mbst_march` agree with the model. Both are kept, and `tb_march_agree` also covers the SRAM programs.
- Layout size of `mbst_march`: at its layout size (2 groups, 2 engines, 72-bit data) the flow's synthesis gives 43,565 cells, above the 40,000 cells past which units are laid out at reduced sizes. It routes within a machine of 24 GiB (router peak about 16.5 GB), so no smaller size was set.
- Gate-level check: `make gate` runs two tests from an all-X start (reset to known control outputs with TRST held low and TCK stopped, and a bypass boot with ID and BUILD reads). On the netlist of the present RTL both pass: every control output, `o_tdo_en` and the debug port between `u_jtag` and `u_regs` included, is known from core cycle 2 of the reset, after the release and over six TCK cycles with TMS high, and the bypass boot is seen done by cycle 31 (153 s of simulation in the last run). It covers no test session, no debug access and no run with random flop start values. `o_fuse_prog_data` and `o_scan_in` stay X until first written, because their registers have no reset and are written before their valid or enable output is raised.
- Port hold in layouts: the port delays refer to the clock pin of one of the unit's own flops, which stands for the chip's launching and capturing flops on the same balanced tree. Hold repair after clock tree synthesis fell from 6,745 buffers to none in `mbst_sched` and from 4,667 to 1 in `mbst_resp`, `mbst_march` needed 2 and `mbst_bira` none. The model is off by the spread of the unit's tree around that pin, from 41.4 ps earlier to 24.4 ps later in `mbst_sched` at the slow corner, and the minimum output delay of zero takes the receiver's hold time as covered by its own wire.
- Response testbench constant: `tb_resp` keeps the shift strobe period of four cycles as a local number, because the package has no constant for it.
- The 40-run trim figure at the top level (`top_trim.test_top_trim_figure`) runs only with `make test-slow` (11 to 22 minutes). Its short form in `make test`, `test_top_trim_short`, is two items of two trims in one session each. The first item has the targets and oscillator curves of the figure's runs 0 and 1, and the second draws its two from the seed of run 2, so they differ from the figure's runs 2 and 3.
- LBIST verdict next to a lock loss: `top_lock_verdict` drops the PLL lock at ten offsets from 12 cycles before to 8 cycles after the strobe that ends the failing interval of an at-speed LBIST's first run, and once in mid retry, and checks each record, the abort latency of an aborted run and the capture requests of a run that keeps its mismatch against the LBIST section. A mismatch is kept over a loss when its interval's last strobe comes no later than the first cycle with the synchronized lock low, except the interval that ends with the final unload, whose mismatch is kept only when its compare ends by the cycle in which the abort takes effect (`lock_loss_near_final_mismatch`, six offsets). That exception was written into the specification after the test found the design aborting there, because the older rule that a verdict arriving after an abort loses already implies it, so a mismatch in the last interval is lost to a loss of lock up to two cycles earlier than one in any other interval.
- Test time: `.ci/run` on a clean clone with an empty HOME took 23 min 15 s and 7,686 processor seconds on 8 cores with no other build running, and 62 min 38 s and 7,134 processor seconds pinned to 2 cores, all steps passing both times (on 2 cores: formal 394 s, eqy 334 s, test 1,350 s for 1,457 items, coverage 14 s, mutants 1,648 s). The 2-core run is within the 120-minute limit but about twice the half-hour aim. A later run on 8 cores with no other build running, on a revision that changed only the interface specification, took 40 min 4 s and 12,940 processor seconds, all steps passing, so the half-hour aim is not met on every run on 8 cores either; the cause of the higher processor time with the same code was not found. The top-level model still runs at about 900 cycles per CPU second.
- Long waits in single items: a few top-level items spend most of their simulated time in waits that a test cannot shorten. `top_boot.boot_watchdog_with_stalled_slave` waits out the boot watchdog of 50,000 cycles that every top-level test build is given, and `top_reset.ref_reset_in_window`, `osc_reset_in_window` and `top_main.main_path_pass` each run a trim of 30 windows at the shortest legal window of 256 reference cycles. `top_jtag_openocd` spends its time in the scans of the script and OpenOCD's chain scans of 21 words, and its 10 MHz form runs only the scans of the debug registers at 10 MHz.
- Launch-on-shift first pattern: the launch of a test's first pattern in launch-on-shift mode starts from what the chains held before the test, so the transition it launches depends on earlier activity (specified under LBIST). The model carries a partition's chain content from one run to the next, and tests of other kinds and resets leave it as it was. A failing run gives no strobe after the one that absorbs the last word of its failing interval and ends with the capture of the pattern whose shift absorbed it (specified under LBIST). `top_los_carry` checks the strobes and capture requests of each of its runs against that, and `top_random` replays each earlier run of a partition to the strobes and capture requests it gave at the ports and predicts the next run from what that leaves. It checks those counts against the model's runs for tests whose verdict depends on the carried content and whose record is a pass, a retry or a fail with cause mismatch. The counts of an aborted run depend on the cycle of the abort, so they are replayed unchecked, and so are those of runs whose verdict does not depend on the carried content. `top_random` draws such tests (six in its present seeds, none of whose verdicts the carried content changes), and `top_los_carry` runs two in a row on one partition, where the second fails its first run only because of what the first left. A partition with transition faults still starts the simulation from the model's own state (every flop 0 but those of stuck-at faults), not from random content.
- Partition model: the testbench keeps one chain length per partition model, so a partition whose tests use different chain lengths is not exercised with transition faults at the top.
- Macro classes at the top: only the default `MACRO_CLASS` is built at the top level, so register files and TCAMs are tested at positions 12 to 15 only. The repair unit bench has a build with other classes (`tb_bira_classes`), and the march unit bench runs the default. In `top_classes.class_sessions` the tests of one group share one geometry and data width per session, so the TCAMs of a group share one key width.
- Two-port port interaction and address order: a two-port element pairs each write with the next word in its order, so the interaction with the word in the same column is found only in fast-row order and with the word in the same row only in fast-column order. The built-in schedule uses fast column, so a same-column port interaction is never found by a fallback boot. On a macro without column bits both are the same fault.
- TCAM model faults: the TCAM model injects the listed cell, comparator, match line, encoder, multiple-hit, mask and entry decoder faults. It has no transition or coupling faults inside either plane, so that elements 1 to 12 of the TCAM program find those is not shown by a test.
- Class checks in the repair unit: the repair engine also treats a search word or a fail word of a position other than an SRAM as uncovered when the march engine has not marked it, so the repair unit bench cannot see a missing mark. The march unit bench checks the marks against the model.
- Proof of the march engine: `march_engine` proves the collar rules and that no element runs on a class that lacks it by k-induction at depth 8 on 2 groups, 3 address bits and 8 data bits, on the engine and its issue stage only, and `march_compare` proves the search latency and outcome rules at depth 10 on the compare unit alone (3 address bits, 16 data bits). Neither covers the crossbar or the fail queue. Unlike the other proofs, the two march harnesses have no Verilator testbench of their own; the same rules are concurrent assertions of `mbst_march_issue`, `mbst_march` and `mbst_march_compare` and run in every simulation of the engines.
- Fuse load speed: the fuse tests poll `FUSE_STATUS` after boot as firmware does, bounded by the boot watchdog (50,000 cycles in the test builds), so they do not check the specified load time of at most 7 cycles a word. `top_fuse_words.fuse_load_after_boot` runs a fuse controller slow enough that the load outlasts the boot fetch.
- Abort latency at the partition ports: the abort tests of `top_reseed` check the cycle relations of the LBIST section exactly for a watchdog expiry, a lock loss and a core reset in the shift of a top-up pattern (the last strobe in cycle A or the three before it, no capture request after it, scan enable low from A + 1). `top_abort_timing` checks them for a lock loss at the capture handshake of an at-speed pattern on a partition whose capture-done comes 21 to 25 cycles late: with the request up in cycle A, with the request down and capture-done still high, and with the request due in cycle A, A + 1 or A + 2. A handshake in progress is completed and scan enable of a launch-on-shift pattern falls in the second cycle after capture-done is seen low, taken as the first cycle with the synchronized capture-done low. In launch-on-capture mode scan enable is already low, so only its staying low is checked. It also checks a quiesce loss in the shift of an on-line LBIST with a strobe due in cycle A or A + 1, with the record, the skip of the next entry and the window closing after it. A request due in cycle A + 1 is withheld by the design in both launch modes, which the specification allows, so no test reaches a request that rises in A + 1 and is then completed. The closing after a quiesce loss is checked for its order only (the reset was seen asserted in cycle A + 5), because the specification gives it no cycle.
- Reseeding at the top: a seed that is late at its shift stalls the sequencer, and the assertion that this never happens in a legal configuration is exercised negatively only by the unit test `tb_prpg.late_seed_stalls` (a seed port held by boot writes), because the boot unit cannot load an illegal configuration. In `top_reseed` a watchdog abort in the shift of a top-up pattern lands a few strobes after its seed reload, not on the reload strobe itself as the lock loss and core reset cases do. The seed RAM contents after a failed boot cannot be seen at the ports and are not tested.
- Stored scan seeds: `dv/tests/cases/seeds_march.txt` and `seeds_sched.txt` were solved against the netlists of the present RTL, with the register file and TCAM elements, and lose their effect when a unit's RTL changes, until `make seeds` is run again. The generator has no full test generation, so most faults it targets find no propagation path, and `mbst_march` used all 512 seeds from its first round of candidates. The generator and `make fault-coverage` count 1,085 and 1,087 faults left in `mbst_sched`; the cause of the difference was not found.

- Repeated logic: the seed read port of `mbst_prpg` repeats the round-robin read port of the signature RAM in `mbst_resp` (first reads ahead, boot writes hold the port), differing only in that its pointer does not move on a first read. A shared wrapper was not made. The dump FIFO (`mbst_dump_fifo`) repeats the RAM-backed FIFO of the march fail queue (`mbst_march_fifo`, a head register fed from the RAM in the cycle after its read), with a flush added and without the march FIFO's write-through path to an empty head. A shared FIFO in `rtl/common` was not made, because the march FIFO's proofs, mutant rows and layout would have to be taken again.
- Fault CAM size: each engine's 8-entry fault CAM is about 11,500 cells, nearly the same at 72-bit and 144-bit data, and with the allocator and engine it is 88% of `mbst_bira` at full size. Its cost is not in the column masks, and it was not reduced; the repair RAM and the fuse unit's per-macro clear vector were.
- Partition unit testbench: `tb_part` checks every edge in the same cycle as its model, from the latencies of the Quiesce section of the interface specification. The unit's internal ports (window request, session end) have no specified latency, so there the bench's model is the only reference.
- Mutants m06 and m31 are marked gone in the table, because their lines were rewritten for the seed blocks of the boot image. m65 and m66 were drawn on the boot unit's lines in their place. m32 and m45 are marked gone because their lines in `mbst_boot_check` were rewritten for the dump buffer record and the dump flag; m75 was drawn on the new range check line among the ten rows of the scan dump lines (m75 to m84, drawn with `--since 7ac9a63`, the revision before the feature).
- Mutant draw of the register file and TCAM lines: rows m67 to m74 were drawn by `scripts/mutants.py draw` on the lines of `mbst_march` and `mbst_boot` changed by the feature, but the revision given to `--since` was not recorded, and a later draw from the candidate revisions did not give the same rows again. Each row was checked to be a candidate the script offers on a line changed since the feature began, with the script's own operator and text.
- OpenOCD after TRST: OpenOCD 0.12 treats the TAP as bypassed after it drives TRST, and a `drscan` without an `irscan` then stops OpenOCD on an internal assertion, so `top_jtag_openocd` reads the IDCODE after TRST through `jtag arp_init` and an explicit IDCODE `irscan`. That the instruction becomes IDCODE on TRST alone is checked by `tb_jtag` only.
- OpenOCD slow form: `openocd_10mhz` runs the identification, busy, TRST and core reset sections of the script at 10 MHz TCK, not the whole script, because the whole script took 376 s at that rate. The idle counts from 0 to 4 edges run at 50 MHz only.
- Debug bridge phases reached only with a stopped core clock: an Update-DR while an access is outstanding, and a Test-Logic-Reset while the request is raised but not yet taken, cannot occur with a 400 MHz core clock and a 46-bit scan at 50 MHz TCK. `tb_jtag` reaches them by stopping `i_clk`, which the specification allows, and the top-level tests do not.
- Reset answer after a core reset: a debug request that rises in the first cycles after a core reset ends is answered with the reset status and not performed, and the answer comes 24 core cycles after the reset ends (specified under Debug access). A debugger therefore repeats such an access.
- Back-to-back register accesses: an access taken in the cycle after one from the other requester is decided on forwarded views of the first one's effects (lock, key, configuration, queue, status clears, accepted start), a wide multiplexer in front of the read data and the checks. It meets timing in `make synth` (1,065.3 ps in `mbst_regs`) and is exercised by `tb_regs` and `top_debug_mix`, and its layout needs the unit's own 20 ps hold repair margin (above).
- Repeated code in the proofs: the bridge proof harness restates the unit's wiring of the two bridge halves, the TAP proof harness restates the wiring of the TAP and the data registers, and its reference holds the IEEE 1149.1 state table that the TAP also holds, and the miter of m57 keeps its own copies of the done and reset status codes, because it is read with the plain Verilog front end after flattening. A change of the package encoding must be made there too.
- Proof of the dump unit: `dump` proves the AXI write rules, the FIFO level, the hold bound and the end wait of `mbst_dump` (task `prove`, k-induction at depth 3, 3 s), and the order of the open header, the data bursts and the final header, the move of `DUMP_PTR`, the address of every data burst at A + 128 + 128n, its words pushed before its address and its place inside the buffer (task `order`, k-induction at depth 2, 158 s), at 2 partitions and 8 chains. It does not prove that a data burst of a region that is not clipped ends within the region, because the helper needs the product of the unit's pattern and chain counters and that induction ran past 15 minutes, nor any data value, because the induction that carries a tracked word through the FIFO also ran past 15 minutes. The harness testbench checks both (`data_in_region_a`, `beat_value_a` on one tracked word), and the unit bench and the top-level tests check the header fields and the words. Its cover task runs in a narrowed environment with the assertions left out (187 s alone on two cores), because the hold needs 31 words in the FIFO. It ran past the earlier 300 s limit beside the other tasks on two cores, so the dump tasks now have a 900 s limit. Its Verilator testbench builds with `-Wno-WIDTHTRUNC`, because the unit indexes its partition vectors with the package's 4-bit partition width.
- Scan dump tests at the top: the tests of `top_dump`, `top_dump_content` and `top_dump_faults` run on the default and the reduced build, both of 16 partitions, except `top_dump_content.dump_register_writes` and `top_dump_faults.buffer_reused_after_error`, which take on-line dumps and so run on the default build only. The APB write rules of `DUMP_BASE`, `DUMP_SIZE`, `DUMP_LIMIT` and `DUMP_TIMEOUT` are therefore not run on the reduced build. What memory holds after a burst answered with SLVERR is not specified, so the tests compare in memory only the words of bursts answered OKAY and check the others on the write data channel. `top_random` compares every dump it takes with the model's raw words and with the scan-out words seen at the ports. The port check finds each run where the scan-in words follow the stream of its record seed, so a retry that stops early is found too. The port words of a dumping run that is aborted or whose hold expires are compared by `top_dump_faults.lock_loss_in_dumping_run` and `hold_expiry` only, because `top_random` draws no abort in a dumping run. A dump of a test whose first pattern is a launch-on-shift pattern on a partition with transition faults is predicted after the session, from the chain content that the earlier runs on the partition left and from run 1's activity at the ports. `top_los_carry` takes two such dumps, one of a retry that passes and one of a retry that fails again. `top_random` may draw such a test for its dump, but none of its present seeds does. Base seeds 138 and 145, which are not in the regression, each take one, and in both the carried content changes neither the record nor the dump.
- Dump unit size: the dump FIFO of 32 by 128 bits is 4,096 bits, at the RAM wrapper's threshold, so it is built from 4,096 flops instead of a macro, which is most of the unit's 28,735 cells in `make synth`.
- Trim abort detail: the record detail of an aborted trim is not specified, and no abort can reach a trim in the first cycle of its run, because the test watchdog is at least 1,024 cycles and lock events do not affect a trim. The detail of an abort at a trim start is therefore not tested. `top_trim_start` checks the trim outputs in every cycle of a first run's start and of a retry's start.
- Empty column slots of a written repair word: the repair analysis writes a column slot that stays empty with the bits of the stored word (specified under Repair), while the model's encoder writes 0 in every empty slot. The fuse tests build their words with that encoder, so a fuse word that passes its CRC with bits in an invalid column slot is never loaded, and design and model have not been compared on one.
- One-cycle resets: `top_short_reset` drives each reset for exactly one cycle of its own clock (`i_rst_n`, `i_ref_rst_n`, `i_osc_rst_n`, `i_pll_obs_rst_n`, TRST over one TCK cycle, and the TMS and `DBG_CTRL` clears of the tck side) at points where state has just been loaded or is changing. Every `i_rst_n` case puts an APB read in its setup phase in the cycle the reset ends. For the counter-domain resets the access after the reset is a window request placed just after it, not in its exact first cycle, because the request is internal. Sixteen of its cases need repair, the oscillator unit or on-line sessions and run on the default build only. Several of its cases repeat the shape of cases in `top_reset` and `top_debug_mix` with a reset of one cycle in place of a longer one, instead of parametrizing those tests by the reset length.
