Mirach-BIST architecture
========================

Mirach-BIST tests the switch at every boot from a schedule held in boot
flash, and tests one partition or the clock unit on command while the rest
of the chip carries traffic. One scheduler owns the list of tests and starts
them in list order within a power budget. Each test runs on an execution
slot: the LBIST slot of its partition, one of eight march engines, or the
oscillator unit. Every test ends with exactly one record in the result
queue. The ports, registers and formats are given in the interface
specification. This document describes how the design inside them is
organized.

Units
-----

``mbst_top`` instantiates the thirteen units and contains no logic of its
own. Each unit is one folder of ``rtl/``, and the per-partition and
per-engine copies are generate loops inside their unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``mbst_regs``
     - APB4 completer and debug port on one access path, key and lock,
       configuration registers with parity, status views, the 64-entry
       result queue with its head sequence number
   * - ``mbst_boot``
     - AXI4 read manager, CRC-32 per beat, header and record checks, table
       writes, built-in fallback schedule
   * - ``mbst_sched``
     - schedule RAM, session control, four-entry dispatch window,
       eligibility, slot bookkeeping, retry and skip, record formation
   * - ``mbst_fault``
     - boot watchdog, one watchdog per slot, sticky fault status, classes,
       injection, interrupt and fault lines
   * - ``mbst_part``
     - 16 partition channels (windows, clamps, quiesce, partition reset) and
       the global reset request
   * - ``mbst_clk``
     - PLL request and lock qualification, clock-select handshake, 16
       capture channels
   * - ``mbst_prpg``
     - 16 LBIST sequencers, each with a 64-bit PRPG and a phase shifter
   * - ``mbst_resp``
     - 16 response channels (X-mask, range mask, compactor, MISR, interval
       compare) and the shared signature RAM
   * - ``mbst_march``
     - 8 march engines, the microcode store, the engine-to-group crossbar,
       compare pipelines and fail queues
   * - ``mbst_bira``
     - 8 fault CAMs with must-repair and exhaustive allocation, the repair
       RAM, fuse load, soft-repair chains and fuse program requests
   * - ``mbst_osc``
     - oscillator and PLL counters in their own domains, windows in the
       reference domain, trim and trace
   * - ``mbst_jtag``
     - TAP controller, instruction and data registers, the TDO stage, and
       both halves of the debug bridge
   * - ``mbst_dump``
     - AXI4 write manager, the dump FIFO, region and header logic, the hold
       of the dumping sequencer and the dump timeout

Shared types (test descriptor, slot start and completion, result record,
flash layouts, repair words, fault sources, register addresses) are in
``mbst_pkg``. RAMs and synchronizers sit behind the wrappers in
``rtl/common``: ``mbst_ram_1p``, ``mbst_ram_1r1w``, ``mbst_sync`` and
``mbst_reset_sync``.

Slots
-----

The scheduler talks to every execution slot through the same three
signals. A start is a one-cycle pulse on the slot's bit of
``start_valid`` with the shared ``start`` bus, which carries the entry
index, the run number, the session kind and the whole test descriptor. An
abort is a one-cycle request. A completion is a valid and ready transfer of
``slot_done_t``, which gives the slot's status (pass, fail, aborted or
skipped), its own cause, the new-repair flag of a march run and 96 bits of
detail. The slot is the only source of a run's end: a watchdog expiry, a
lock loss, a clock-select timeout or a quiesce loss reaches the slot as an
abort request, and the slot ends the run and completes. A slot may finish
an in-flight handshake first (a capture, a soft-repair chain shift or an
oscillator window), so every aborted run still ends with its partition in a
known state.

Slot numbers are 0 to 15 for the LBIST slots, 16 to 23 for the march
engines and 24 for the oscillator unit.

Boot and sessions
-----------------

After a cold reset, ``mbst_bira`` takes the repair words from the fuse
controller while ``mbst_boot`` reads the flash image. The boot watchdog in
``mbst_fault`` bounds both. The boot unit fetches the 32-byte header and
then the records in INCR bursts of up to 16 beats, computes the CRC of each
32-byte unit one beat per cycle, and checks type and range fields in a short
pipeline behind the CRC. A record is written into its table (schedule RAM,
signature RAM, microcode store, X-masks, range-mask table or trim table)
only once its own checks pass. Any failure writes the built-in schedule
over the first entries instead. Once the fuse load ends, every group's
soft-repair chain is shifted with the stored repair words.

The scheduler starts the off-line session when boot, fuse load and chain
shift are done. It hands the end of every session to ``mbst_part``, which
closes the open windows, releases the partitions after an off-line session,
and raises the global reset request when a tested partition's policy asks
for it. On-line sessions start from ``SESSION_CTRL`` and run one target's
on-line entries.

Scheduler
---------

The schedule RAM holds up to 128 descriptors with parity. The dispatch
window keeps the four oldest undispatched entries of the session in flops
and refills them in order from the RAM. Its evaluation stage compares all
four candidates in parallel against the slot state, the exclusion rules,
the budget and the reservation count, and registers the result. The
dispatch stage then starts or skips the oldest eligible candidate. One
entry is dispatched at most every second cycle, so each evaluation sees the
busy state of the previous dispatch. Every candidate counts the dispatches
of younger entries ahead of it, and a count of four blocks all younger
entries.

Per slot the scheduler keeps the entry, run number, weight and the first
abort cause, and a small RAM keeps the detail of a first run whose retry is
pending. Completions are taken one per cycle in round-robin order. A
failing first run is restarted on the same slot when the entry asks for a
retry or a new repair was allocated, and the record is formed from the last
run. A record reservation is taken at dispatch and released at the push, so
the result queue can never overflow.

LBIST
-----

Each LBIST sequencer loads its PRPG from the seed, and for every pattern
issues one shift strobe every four cycles for the programmed chain length,
lowers scan enable, runs the capture handshake through ``mbst_clk``, and
raises scan enable again. The phase shifter is a generated constant table
of XOR taps. The response channel samples scan-out in the strobe cycle,
applies the chain's X-mask and the range-mask entries for the current
response, compacts 128 bits to 64 and steps the MISR. Each channel
prefetches its next interval's signature from the shared signature RAM
through a round-robin read port, so the compare at an interval end finds it
waiting. The first signature read of a run goes ahead of the other
channels' reads. Interval compares end the test at the first mismatch.

At run start the sequencer latches the up to four capture procedures of
the test from the capture table, which ``mbst_boot`` holds and loads from
flash, and steps through them pattern by pattern. A launch-on-shift pattern
gives one strobe less and places the word of its last shift on the scan
inputs with the capture request, so the partition's clock controller
performs the launch shift. The capture channel of ``mbst_clk`` carries the
pulse mask and launch mode to the ports and marks the cycle whose edge
raises the request, and the response channel samples the launch bit on
that edge as the last word of the previous response.

A test can add top-up patterns from stored seeds after its N pseudo-random
patterns. ``mbst_boot`` writes the seed blocks that follow the records into
a seed RAM in ``mbst_prpg``, which the sequencers read through a
round-robin port of their own. A sequencer reads the test's first seed when
the run starts, ahead of the other requesters, and keeps a two-entry seed
buffer filled while earlier patterns shift, so the PRPG is loaded at the
first shift of pattern N + iP without a lost cycle. The response channel
counts intervals over all N + SP patterns, and the MISR runs on across the
reloads.

Scan dumps
----------

A test that asks for dumps keeps a failing first run's interval, and its
retry writes the raw scan-out of that interval's patterns to system memory.
The scheduler passes the interval to ``mbst_dump`` when it decides the
retry (the arm event), and ``mbst_dump`` takes the dump when the retry
starts, unless its buffer size is zero or a dump is still in flight. The
response channel of every partition offers the word it has just sampled,
before any mask, and ``mbst_resp`` puts the dumping partition's word on one
128-bit path. ``mbst_dump`` skips the words before the interval, writes the
rest into a 32-word FIFO, and sends them in 16-beat INCR bursts behind a
4-beat open header. A burst is addressed only once its data is in the FIFO,
so an error or an abort never leaves a burst without its data.

When the FIFO is nearly full, ``mbst_dump`` holds the dumping sequencer:
``mbst_prpg`` delays a due strobe, or a due launch-on-shift request, and
reports the held cycle, which ``mbst_fault`` leaves out of the test
watchdog. A per-wait dump timeout bounds every hold and every wait on the
slave. The scheduler keeps the completion of a dumping run until the dump
has ended and puts the dump status into the record, and it holds the end of
a session while bursts are outstanding, for at most the dump timeout.

MBIST and repair
----------------

The march engines share a 32-instruction microcode store in flops and
constant built-in programs, one for each macro class. An engine runs one
operation per cycle with the next element prefetched, and is bound for the
whole test to its group through a crossbar registered in both directions.
Expected data and the compare enable travel down a delay line that matches
the programmed read latency plus the crossbar stages. Mismatching words go
into a fail queue of at least 12 entries, and a read is issued only while
the queue's free entries exceed the reads in flight. The queue drains into
the engine's fault CAM in ``mbst_bira``, which applies the must-repair
rules as faults arrive and runs the exhaustive spare allocation at the end
of each macro over several cycles.

A group holds three classes of macro: one-port SRAMs, two-port register
files and TCAMs. The class of every position is the build parameter
``MACRO_CLASS``, so the engine looks it up in a constant table as it
prefetches a macro's first element, and no record names it. The
instruction carries an element type (one-port, two-port, TCAM, bit walk),
and an element that the class of the current macro lacks ends the test
before it issues anything on that macro. The built-in program bit runs the
program of each macro's class from constant tables: March C- on SRAMs,
March C- followed by a two-port pair on register files, and a 19-element
program on TCAMs. In a two-port element the issue stage places the read of
the next address beside the write of the current one. Searches carry their
expected outcome down the same delay line as read data, and a 14-bit search
compare (hit, multiple hit, index) sits beside the data compare. Register
files and TCAMs have no spares, so their failing words are marked uncovered
and never reach the fault CAM. ``mbst_boot`` checks every stored
instruction against the rules of its element type, and the fuse load in
``mbst_bira`` drops a fuse word for a position that is not an SRAM.

Oscillator
----------

The oscillator and PLL observation clocks each drive a Gray-coded counter in
their own domain, with a running flag that is set after the domain's reset
ends. The reference domain times windows and samples both counters through
per-bit synchronizers. Commands and results cross between the core and the
reference domain through a four-phase handshake whose data is held stable
while the request is up. The trim and trace sequencers run in the core
domain. The trace sequencer takes the lock-loss and lock-timeout pulses of
``mbst_clk`` and drops its PLL need when one of them concerns it.

Clock domains
-------------

.. list-table::
   :header-rows: 1

   * - Crossing
     - Method
   * - asynchronous inputs to core
     - two-flop ``mbst_sync`` per bit
   * - osc and pll counters to ref
     - Gray code, ``mbst_sync`` per bit
   * - running flags to ref
     - ``mbst_sync``
   * - core and ref commands and results
     - four-phase request and acknowledge, data held stable
   * - debug accesses between tck and core
     - four-phase request and acknowledge, payloads without reset held
       stable, bridge control released by ``mbst_reset_sync``

Every path between two clocks is bounded by a maximum delay in the timing
constraints, shorter than the time its synchronizer gives, and the layout
check fails on a crossing path without such a bound.

Debug access
------------

``mbst_jtag`` is one TAP on the chip's JTAG chain. It adds no test function,
because every debugger action is a register access that goes through the
same path, key and lock as firmware. The TAP controller, the instruction
register and the data registers run on TCK. The TDO stage is clocked on the
falling edge. The TAP state and the instruction register take
``i_trst_n`` without a synchronizer, so the TAP moves at the first edge
after the release, and the bridge control of the tck side is released
through ``mbst_reset_sync`` and also held while the TAP is in
Test-Logic-Reset.

An Update-DR of DBG_ACCESS loads the request payload and raises the request
in the same edge. The core half samples the payload only after its
synchronizer shows the request, performs the access on the debug port of
``mbst_regs``, loads the answer and raises the acknowledge. Neither payload
has a reset, so a reset of one side never changes bits that the other side
may still be sampling. A pending flag and a sticky busy flag on the tck side
keep a fast debugger from reading an earlier result as the answer to a later
access, and after a core reset the core half answers a request that is
already high with the reset status instead of performing it again.

``mbst_regs`` takes at most one access a cycle from APB and the debug port,
and gives the next one to the requester that was not served last. Because
the result queue is read by several accesses and popped by another, it keeps
a head sequence number, and a pop names the record it removes, so two
consumers never pair the header of one record with the detail of the next.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Wrapper
   * - schedule
     - 128 by 193 bits
     - ``mbst_ram_1p``
   * - signatures
     - 256 by 64 bits
     - ``mbst_ram_1p``
   * - seeds
     - 512 by 64 bits
     - ``mbst_ram_1p``
   * - repair words
     - 256 by 128 bits
     - ``mbst_ram_1p``
   * - result queue
     - 64 by 128 bits
     - ``mbst_ram_1r1w``
   * - first-run details
     - 25 by 96 bits
     - ``mbst_ram_1r1w``
   * - dump FIFO
     - 32 by 128 bits
     - ``mbst_ram_1r1w``

Arrays over 4,096 bits map to the ASAP7 fake macros in the implementation
build. Small tables (microcode, X-masks, range masks, trim table) are flops.

Timing
------

Every path must close at 400 MHz (2.5 ns) on ASAP7 at the slow corner,
where a 32-bit add takes about 1.1 ns. The wide paths are registered on both
sides: the crossbar to and from the groups, the 144-bit compare and its fail
encoding, the four-candidate eligibility check, the 64-bit CRC per AXI
beat, the parity trees, the CAM match and the allocation search.
