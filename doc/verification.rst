Verification
============

Mirach-BIST is verified in simulation with cocotb on Verilator against one
transaction-level reference model in ``dv/model``, with galois confirming the
PRPG and MISR polynomials and zlib computing the record CRCs. The top-level
environment in ``dv/env`` drives ``mbst_top`` only through its ports: the
flash is served over AXI, firmware is an APB agent, and the partitions, clock
controllers, PLL, oscillator, fuses and collared SRAM macros are Python
models. Unit testbenches in ``dv/unit`` exist for the units whose corner
cases the top reaches slowly, and take their expected values from the same
model. Proofs are described in the formal verification document.

Every simulation build has Verilator assertions on, starts from a random
initial state drawn from the test's seed, and records line, branch and user
coverage.

The partition unit testbench carries its own model of ``mbst_part`` and
requires every output edge in the same cycle as the model. Its quiesce tests
also check the clamp and timeout edges against the debounce and timeout
rules of the interface specification, at debounce counts of 0, 2, 25 and
65,535 and at the last cycle of the timeout.

The fuse load may still run when ``BOOT_STATUS`` reads done, so the
top-level tests that check ``FUSE_STATUS`` after boot first poll it until
the load is done, as firmware does. A load that is not done once the boot
watchdog has expired fails the test. ``fuse_load_after_boot`` sends the fuse
words hundreds of cycles apart, so that the load outlasts the boot fetch.

Every reset has no minimum width, so ``top_short_reset`` holds each reset
for exactly one cycle of its own clock, at points where state has just been
loaded or is changing, and checks the first cycle after it at the ports and
the next boot and session against the model. ``top_trim_start`` checks the
trim outputs in every core cycle of a trim session against the codes of the
model's search, and at each start of a run the step from the fuse codes
straight to the first trial code.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Does
   * - ``make test``
     - every unit, model and top-level test of both builds, in parallel
       workers (``TESTS`` selects a subset by pytest expression)
   * - ``make test-slow``
     - the long forms of tests whose short forms run in ``make test``
   * - ``make coverage``
     - merges the coverage that the last ``make test`` left under
       ``build/`` and checks it against the targets below
   * - ``make formal``
     - the SymbiYosys proofs and the Verilator runs of the same properties
   * - ``make mutants``
     - the deliberate one-line test bugs of ``dv/mutants/mutants.csv``
   * - ``make eqy``
     - the equivalence proofs of the mutant rows marked equivalent

Coverage
--------

The target is 90% of the RTL's lines and 90% of its branches, merged over
every test of both builds, and every cover point below hit at least once.
``make coverage`` fails on a missing or unparsable coverage file, on a figure
below target, on a missed cover point and on an exclusion that matches
nothing. Exclusions are listed in ``dv/cover/exclusions.txt``, each with its
reason. A cover point that no test reaches yet is listed there too, as
``unreached`` with its reason. It is reported as missed and is entered in
the known issues, and the target fails once such a point is hit, so that the
line is removed. The report is written to ``build/coverage/report.txt``.

The cover points are concurrent ``cover property`` statements in
``dv/cover``, bound into their units in every top-level build. Those of
``mbst_top`` observe the record push of the scheduler, the session state,
the boot status and the ports, so they count what the top level reached,
not what a unit test drove. The points of the march engines count at the
top level only. The points bound into ``mbst_boot``, ``mbst_bira_fuse``,
``mbst_bira_engine``, ``mbst_prpg_channel``, ``mbst_regs`` and
``mbst_jtag`` are also bound in the unit tests of those units, which count
toward them. The scan dump points of ``dv/cover/mbst_dump_cover.sv`` are
bound into ``mbst_top``, because a dump status counts only once it reaches
the record of the dumping run, and they read the dump unit's own signals
through their bind connections. They count at the top level only. The dump
hold points are those of ``mbst_prpg_channel``, and the points of the dump
buffer record, the dump flag and the dump registers are those of
``mbst_boot`` and ``mbst_regs``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Cover points
   * - Record status by kind
     - each of pass, retried, fail, timeout and skipped for LBIST, MBIST,
       trim and trace (``cp_<kind>_<status>``)
   * - Retries
     - a second run that passes, fails or times out
   * - Skip causes
     - target timed out, capture stuck, over budget, quiesce timeout,
       quiesce loss, lock timeout
   * - Abort and failure causes
     - lock loss, quiesce loss, watchdog, capture timeout, clock-select
       timeout
   * - Session modes
     - off-line, on-line for a partition, on-line for the clock unit, bypass
   * - Boot outcomes
     - stored schedule, and the fallback for each boot cause (AXI error,
       header CRC, header field, record CRC, record type, range, off-line
       count, watchdog)
   * - Repair outcomes
     - none, repaired, unrepairable and disabled in an MBIST record, CAM
       overflow, a fuse program request
   * - Capture procedures
     - a launch-on-capture and a launch-on-shift request, a gapped mask in
       each mode, and a lock loss, quiesce loss, watchdog abort and capture
       timeout while a launch-on-shift request is up
   * - Fuse words
     - a word dropped for its CRC, reserved bits, a spare column or a spare
       row past the build, or for a register file or a TCAM position, a
       second word that does not keep the first word's spares, and a core
       reset while a program request waits (the row case is reached only by
       the build with ``MEM_ADDR_WIDTH`` 10)
   * - Reseeding
     - a reload, a reload at L = 1 under launch-on-shift, two seeds
       buffered, a retry and an abort of a seeded test, a sequencer stall
       on a held seed port
   * - Seed table at boot
     - each seed block cause (CRC, type or index, count or zero seed), a
       block index of 128 or more, a header seed count, a watchdog among the
       seed blocks, a passing image with seeds, a short last block, a full
       table of 512 seeds
   * - Trim and trace outcomes
     - trim out of tolerance or with an invalid window, trace out of limits
       or with an invalid window
   * - Register files and TCAMs
     - each element type issued, a macro of each class tested, a two-port
       pair, a search of each expected outcome issued (outcome 3 at the
       highest address and below it) and failing, a failing read of a
       register file and of a TCAM, a class-lacks-element end on the first
       macro of a range and on a later one and for each element that each
       class lacks, its record, a search in a record's detail, repair
       outcome 3 from a failing run over a mixed range with repair enabled,
       and an SRAM repaired inside a mixed range
   * - Instruction rules
     - a stored instruction refused for each rule of each element type
   * - Uncovered fail words
     - a failing read and a failing search of a register file or TCAM
       taken by the repair logic, alone and beside a new repair or an
       unrepairable macro
   * - Scan dump statuses
     - each dump status in the record of a dumping run: none with
       ``DUMP_SIZE`` 0, complete, truncated, busy, bus error, hung, and
       incomplete by the end of the run, by an expired hold and by an
       expired wait on the slave
   * - Scan dump buffer and bursts
     - a full buffer, a pattern limit of 0, a region clipped at the end of
       the buffer, a ``DUMP_PTR`` reset, a session end that waits for
       bursts in flight and ends on their responses or on the timeout, and
       an error response to the open header, a data burst and the final
       header
   * - Scan dump holds
     - a shift strobe and a launch-on-shift request held by a dump
   * - Dump configuration
     - a dump buffer record refused for each rule (alignment, end past
       2^32, pattern limit, reserved bits, a second record), an image that
       loads one, a dump flag refused without the retry flag and on a kind
       other than LBIST, and a write refused for each rule of the dump
       registers (alignment and end of ``DUMP_BASE`` and ``DUMP_SIZE``,
       ``DUMP_LIMIT`` above 2^20, ``DUMP_TIMEOUT`` above 16 bits,
       ``DUMP_PTR`` other than 0 and while busy)
   * - Resets in mid-traffic
     - a core reset during a session, an APB transfer, an AXI burst, the
       fuse load, a march and a scan shift, and a ref, osc or pll reset
       while an oscillator test runs

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.csv`` to a copy of
the repository and runs the test named in the row, which must fail on the
copy and pass on a clean copy. A build error or a wall-clock time-out is no
kill, the testbench's cycle watchdog is one. Rows are drawn by
``scripts/mutants.py draw`` from the candidate lines of each unit, and each
later feature adds rows drawn on the lines it adds or changes. A row whose
line is rewritten is marked gone, and a survivor is either given a test that
kills it (``scripts/mutants.py items`` runs a row against single tests) or
proved equivalent with eqy (``formal/eqy``).

``make mutants`` skips the rows marked equivalent. ``make eqy`` reruns their
proofs instead. It applies each such row to a copy of its file under
``build/eqy`` in the same way as the mutant runs, and runs the proof named in
the row's status, which is an eqy proof except for m57, where eqy cannot
match the answer register and a SymbiYosys miter of the two versions is used.
The target fails when a proof fails, stays undecided, ends in an error or
runs past 900 s, and when a row's line is not found exactly once.
``.ci/run`` runs it after ``make formal``.

The rows of the scan dump were drawn on the lines changed since revision
7ac9a63. Rows m32 and m45 are gone, because their lines in
``mbst_boot_check`` gained the dump buffer record and the dump flag.

.. list-table::
   :header-rows: 1
   :widths: 8 32 32 28

   * - Row
     - Line
     - Fault
     - Outcome
   * - m75
     - range check of a capture table record (``mbst_boot_check``)
     - ``||`` to ``&&``
     - killed by ``test_boot``
   * - m76
     - beat select of the write data (``mbst_dump_axi``)
     - condition negated
     - killed by ``test_dump``
   * - m77
     - pattern count of an interval (``mbst_dump``)
     - ``<`` to ``<=``
     - equivalent, both arms equal where the two differ
   * - m78
     - ``AWLOCK`` (``mbst_dump``)
     - 0 to 1
     - killed by ``top_dump`` (``stuck_at_complete``), which checks the
       fixed write address fields
   * - m79
     - prescaler of the slot watchdog (``mbst_slot_watchdog``)
     - condition negated
     - killed by ``test_fault``
   * - m80
     - held flag of the sequencer (``mbst_prpg_channel``)
     - 0 to 1
     - killed by ``test_prpg``
   * - m81
     - write error of a refused dump register write (``mbst_regs``)
     - ``||`` to ``&&``
     - killed by ``test_regs``
   * - m82
     - ``DUMP_SIZE`` end check (``mbst_regs``)
     - 0 to 1
     - killed by ``test_regs``
   * - m83
     - dump bits of a passing LBIST detail (``mbst_resp_channel``)
     - fill 0 to fill 1
     - killed by ``test_resp``
   * - m84
     - reset value of the dump arm (``mbst_sched_record``)
     - 0 to 1
     - killed by ``test_sched_smoke`` (``quiet_after_reset``), which checks
       the scheduler's outputs from the first cycle out of reset

Random regression
-----------------

``top_random`` draws a schedule per seed from a fixed list of seeds. The
schedule mixes every test kind over random targets, with weights against the
budget, retry flags and injected scan and memory faults, and runs with AXI
backpressure, APB traffic and random quiesce behaviour. Every record is
checked against the model. The port monitors of ``dv/env/monitors.py`` run
in every top-level test and check the invariants that the ports show: the
running weights stay within the budget, no LBIST of a partition overlaps
MBIST of its group, every scheduled test yields one record and runs at most
twice, and on-line scan activity happens only while quiesce is acknowledged
and the clamps are on.

A session in which no trim or trace runs to a checked result (every one is
skipped or ended by its watchdog) runs the oscillator at 25 MHz and the PLL
observation clock at 50 MHz, as the directed tests that measure neither do.
The testbench changes the oscillator only while the block is idle between
sessions. In the other sessions the PLL observation clock runs at its
measured rate only while ``o_pll_req`` is high, because a trace counts it
only in PLL windows, which wait for the request and a qualified lock.

Seeds 101 to 107 also draw a PLL behaviour for every PLL request: lock lost
right after the clock-select acknowledge or later, no lock, chattering lock
that holds or never qualifies, a slow acknowledge or none. The records of
at-speed LBISTs are then predicted from the model and the runs seen at the
ports, and the monitors check the lock-timeout and clock-select-timeout
timing and the restore order. Seeds 201 to 203 run on the reduced build.

Most seeds of the default build also draw a capture table, the capture
procedures of every LBIST and transition faults on next-state nets, from a
generator of their own, so the schedule of a seed is the same as without
them. A partition with transition faults never starts a test with a
launch-on-shift pattern, because that launch depends on chain content left
by earlier activity, which the model does not carry from run to run.

The seeds of the default build also draw seed tables into the image and
reseeded LBISTs, each keeping its drawn pattern count as N + S·P, from a
generator of their own.

The seeds of the default build also draw register file, TCAM and mixed
ranges, with faults of their classes and the class programs, from a
generator of their own, so the SRAM draws of a seed are unchanged.

Register files and TCAMs
------------------------

``dv/model/regfile.py`` and ``dv/model/tcam.py`` model a two-port register
file and a TCAM beside the SRAM model, each with its own fault catalogue,
and raise an error when the engine breaks a collar rule (a read and a write
of one word in one cycle, a search or plane select on a position of another
class). The memory bank builds each position with the model of its class
from the default ``MACRO_CLASS`` and drives the search results at the read
latency. The reference model runs the new elements, the built-in program of
each class, the class-lacks-element end and repair on SRAM positions only.

The model tests show that every fault class of both models is found by the
built-in program of its class at each background, and which classes the
weaker stored programs miss, including the programs that the design review
rejected (TR-1 to TR-4). ``tb_march`` checks every strobe, fail word and
record of the engine against the model for each fault class under the
built-in and three stored programs of each class. ``top_classes`` runs
groups of all three classes in one session on several engines at read latency
1 to 3 with each background, compares every record with the model's, and
prints the agreement per class and the cycle count of each class program. It
also holds the bad inputs (an element that a macro of the range lacks, fuse
words for register file and TCAM positions, repair over a mixed range), TCAM
sizes of 2 to 1,024 entries, and as long forms the fallback boot on a
fault-free chip and with a faulty register file and TCAM, and TCAMs of
2,048 and 4,096 entries.

Debug access
------------

``dv/env/jtag.py`` drives the TAP pins as a debugger does and follows the
TAP with the model in ``dv/model/tap.py``, checking ``o_tdo_en`` and every
known TDO bit at each TCK cycle. ``dv/model/debug.py`` holds the field layout
of the debug registers and the outcome of a debug access under the register
rules, including the tagged pop.

``tb_jtag`` tests ``mbst_jtag`` alone, pin by pin, with a register-block
responder that answers after one or two cycles and logs every access
presented to it. Every presented access must equal exactly one access the
debugger started, field for field. It walks all 32 TAP transitions, the IR
capture value, IDCODE after TRST and after five TMS-high clocks, BYPASS and
unused codes, every idle count from 0 to 4 edges, the sticky busy rules,
each reset alone (TRST, Test-Logic-Reset, core) at every phase of the
handshake with TCK running and stopped, the recovery of a set busy flag with
TMS alone, an instruction scan on the first TCK edge after TRST, a
chattering ``i_dbg_en`` and pins toggled with TCK stopped.

``top_jtag_openocd`` runs OpenOCD 0.12 as a subprocess against the simulated
block over its ``remote_bitbang`` adapter. The server in ``dv/env/bitbang.py``
listens on the loopback address on a port chosen by the system, turns each
command into pin changes half a TCK period apart and fails the test on a
command it does not know, and every exchange is bounded in count and time.
The configuration and the Tcl script are in ``dv/tests/cases``. Every scan
seen on the pins is replayed against the register model. The test fails when
``openocd`` is missing. It runs the whole script at 50 MHz TCK and the parts
that depend on the rate at 10 MHz. In the 10 MHz form TCK runs at 10 MHz
while ``DBG_CTRL`` or ``DBG_ACCESS`` is the instruction, and at 50 MHz
otherwise, because IDCODE and BYPASS scans (OpenOCD's chain scans among
them) never leave the TCK domain.

``top_debug_mix`` runs firmware APB traffic and debug accesses at once. It
checks every access of both against the model, the APB wait states against
the debug accesses that met them, the key sequence across the two
requesters, and a shared drain of the result queue in which every record is
read once and whole and stale pops are refused.

Builds
------

``make test`` runs the default and reduced builds of ``mbst_top``, and a
third build with ``MEM_ADDR_WIDTH`` 10 for ``top_narrow``, the fuse row check
and the address bit range of a march record that the default build cannot
reach. ``make lint`` checks all three. The scan dump tests run on the default
and reduced builds, except the two that take on-line dumps, which the
reduced build cannot run.
