Formal verification
===================

Twelve blocks are proved with SymbiYosys where simulation reaches their corner
cases poorly: the result queue, its pop path through the register block, the
slot watchdog, the capture channel, the scheduler, the partition channel, the
partition unit around the channels, the debug bridge between TCK and the
core clock, the TAP controller with the JTAG data registers, the march
engine with its issue stage, the march compare unit, and the scan dump unit
with its FIFO and AXI write engine. Each proof runs on a small harness in
``formal/`` (``mbst_formal_<unit>.sv``) that instantiates one unit, keeps a
reference model of it written from the interface specification, and states
every property twice. The immediate assertion is what Yosys proves. The same
property as a concurrent assertion, named with an ``_a`` suffix, is checked
in Verilator while a random testbench of the same harness
(``mbst_formal_<unit>_tb.sv``) drives it with the parameters of the proof.
Harnesses are not part of the design and are not listed in any ``rtl/*.f``.
The testbenches use a fixed seed, run between 200,000 and 2,000,000 cycles,
and fail if a case they count, such as an expiry, a stuck channel or a
retry, never occurs. The two march harnesses have no testbench, as
described under March engine.

``make formal`` runs every task of every ``formal/*.sby`` file and then the
testbenches side by side, prints one line per task with its result and
time, prints the total time, and writes the same lines to
``build/formal/summary.txt``. The number of parallel tasks is taken from
``NUM_CORES`` and defaults to every core. It
fails on any result other than a pass. An unknown result, an unreached cover
and a task that runs past its limit count as failures. The limit is 600 s
for the scheduler tasks (``sched`` and ``sched_eval``), 900 s for the march
engine and scan dump tasks, and 300 s for the others. On a machine loaded by
layouts, ``sched_eval`` ``prove`` ran past 300 s, and the scan dump cover
task, which takes about 190 to 230 s alone on two cores, ran past 300 s
beside the other tasks of a ``.ci/run`` on two cores.

Method
------

Every task except those of the debug bridge and the TAP uses the ``smtbmc``
engine with Yices 2. The unbounded proofs are
by k-induction. Their harnesses also assert how the unit's registers relate
to the reference model (read through hierarchical references); these helper
assertions are proved along with the properties and are what makes the
induction close. The bounded checks start from reset and hold for the stated
number of clock cycles. A cover task for each harness shows that the
properties are exercised: it must reach every cover statement, or the task
fails.

The result queue is checked with a tracked token. The first push taken with
an arbitrary pick signal carries an arbitrary record value, and the harness
counts the records ahead of it. The token must be the head whenever that
count is zero and must leave with the pop taken at that point. Since the
token's position and value are arbitrary, this covers every record: nothing
is lost, duplicated, reordered or corrupted. The token, the reference level
and the induction helpers on the queue state are kept in one module,
``mbst_formal_queue_token``, which the result queue and register block
harnesses both instantiate.

The register block is checked with the same token, pushed at the scheduler
port and followed to the APB side. A pop is the ``o_pready`` cycle of a
write to ``RQ_POP`` without PSLVERR, and the requester holds the address
until then, so the harness reads the completed access from the ports. The
read data of an access is taken in the cycle before ``o_pready``, so a read
of ``RQ_DATA0`` to ``RQ_DATA3`` is compared with the token whenever the
token was the head in that cycle. A firmware loop that reads the four words
and then pops therefore sees every record once, in push order.

The partition harness models the two-flop synchronizer of the quiesce
acknowledge and counts the consecutive cycles in which its output was high.
An on-line window is one that is open while ``o_quiesce_req`` is high. A
partition counts as in test from a cycle with its clamps on and its reset
released until the next cycle with its reset asserted.

The scheduler is too large for an unbounded proof, so its properties are
checked from reset for a bound. At full size the bound reaches the first
records but no retry. The retry tasks run the same harness on a reduced copy
of the package in a narrowed environment, given in the table of sizes below,
which can be checked deep enough for a complete retry and the session end
after it. ``formal/run.sh`` writes that copy to ``build/formal/reduced/``
before the proofs and stops if any constant it rewrites is not found.

The debug bridge is checked with both clocks as inputs of the solver
(``multiclock on``), so each solver step is one toggle of the core clock and
may also move TCK, TRST and the core reset. A small module read by the Yosys
Verilog front end (``mbst_formal_jtag_bridge_clocks``) keeps the values of
the previous step, because the slang front end has no global clock. TCK rises
only after at least ``RATIO`` core clock edges since its last rise and may
run slower or stop. The harness instantiates the two halves of the bridge,
``mbst_jtag_bridge_tck`` and ``mbst_jtag_bridge_core``, with a model of the
TAP in front of the tck half and a model of the register block behind the
core half. Each rise of the request is numbered, and the harness keeps the
payload of the update that raised it, the number current at each access the
core presents, at each rise of the acknowledge and at each core reset, and
the response of each completed access. An answer is taken when the request
falls without a tck reset at that edge. The answer must then carry the
response of that request's own access (done or error), or follow an access
that never took place (disabled), or follow a core reset after the request
rose (reset).

These tasks use ``abc bmc3``, which reaches 64 steps in under a minute,
where ``smtbmc`` with Yices 2 took several seconds a step beyond step 50. The
cover task uses ``smtbmc`` with Boolector, several times faster than Yices 2
on this harness.

The TAP harness instantiates ``mbst_jtag_tap`` and ``mbst_jtag_dr`` as
``mbst_jtag`` connects them and compares them with a reference written from
the IEEE 1149.1 state table and the interface specification, without
reference to the units' internals. The reference keeps the state, the
instruction, the instruction shift register and one data shift register
whose length follows the instruction, with TDI entering its top bit. TDO is
compared at every step, so the proof also checks the register lengths, the
capture values and the order in which the bits leave. The proof runs with
``multiclock on`` and TCK toggling at every solver step, so two steps are
one TCK period, and a small module read by the Yosys Verilog front end
(``mbst_formal_jtag_tap_clock``) keeps the previous TCK value. TRST, TMS, TDI
and the bridge status are free at every step.

The properties are proved for every depth with ``abc pdr``, which needs no
induction helpers and so no names inside the units. ABC first simplifies the
model (``dc2``) and merges the registers it proves equal by induction
(``scorr``), which shortens the TDO task. The TDO and update value
properties take most of the effort, so each has a task of its own, and the
three tasks run in parallel. The data registers pass the bridge status into DBG_ACCESS
unchanged, and the tck half of the bridge forces the busy status with zero
data while sticky busy is set and zero data unless the status is done. The
harness assumes this rule of the free status inputs and proves it on an
instance of ``mbst_jtag_bridge_tck`` driven by the data registers, with its
core side free. The cover task uses ``smtbmc`` with Boolector to 40 steps.

Properties
----------

The result column gives the outcome of the last run of ``make formal``, and
for the TAP rows of the runs described under Run time. The march properties
are listed under March engine. Unbounded proofs are
by k-induction with ``smtbmc`` and by property-directed reachability with
``abc pdr``, and bounded ones count clock cycles from reset. Of the two bounds given for the scheduler, the first is the
full-size check and the second the check of the reduced configuration.

.. list-table::
   :header-rows: 1
   :widths: 22 38 14 8 11 7

   * - Property
     - Meaning
     - Unit
     - Engine
     - Proof
     - Result
   * - ``level_counts``, ``flags_follow_level``
     - ``o_level`` equals pushes taken minus pops taken, and the empty and
       full flags follow it
     - ``mbst_result_queue``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``token_at_head``
     - every record leaves in push order, once, with its data
     - ``mbst_result_queue``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``full_refuses_push``
     - a push into a full queue without a pop in the same cycle is not
       taken
     - ``mbst_result_queue``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``push_and_pop``
     - a push and a pop in the same cycle both take effect
     - ``mbst_result_queue``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``head_seq_counts_pops``
     - the head sequence number equals the number of pops taken since
       reset, modulo 256
     - ``mbst_result_queue``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``expiry_exact``
     - ``o_expired`` pulses exactly bound × 1,024 cycles after the start
       pulse (a bound of 0 counts as 65,536), unless done was seen before
     - ``mbst_slot_watchdog``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``expiry_once``, ``expiry_not_after_done``
     - at most one expiry per start, and none after done
     - ``mbst_slot_watchdog``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``request_rises_on_low_done``, ``request_held_until_done``
     - ``o_cap_req`` rises only after a cycle with done low and falls only
       after a cycle with done high, or when the channel gives up
     - ``mbst_clk_capture``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``request_fields_held``, ``request_fields_zero``,
       ``request_mask_nonzero``
     - ``o_cap_mask`` and ``o_cap_los`` equal the mask and launch mode of
       the request while ``o_cap_req`` is high, so the mask is never 0 and
       both stay stable, and are 0 while it is low
     - ``mbst_clk_capture``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``launch_before_rise``, ``launch_once``, ``launch_for_los``
     - ``o_launch_sample`` is high exactly in the cycles before a rise of
       ``o_cap_req`` with ``o_cap_los`` high, at most once per request, and
       every acknowledged launch-on-shift request had its sample
     - ``mbst_clk_capture``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``ack_after_handshake``, ``ack_once``, ``ack_pulse``
     - the acknowledge is a single pulse, at most one per request, and only
       after request high, done high, request low and done low
     - ``mbst_clk_capture``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``busy_through_request``
     - ``o_capture_busy`` is high from the request to the acknowledge, and
       while stuck
     - ``mbst_clk_capture``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``stuck_at_timeout``
     - a handshake not acknowledged ``TIMEOUT_CYCLES`` + 1 cycles after the
       request leaves the channel stuck
     - ``mbst_clk_capture``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``stuck_not_early``, ``stuck_event_before_stuck``, ``stuck_kept``,
       ``stuck_quiet``
     - never stuck before the timeout, the fault event one cycle before,
       stuck until reset, and no request or acknowledge while stuck
     - ``mbst_clk_capture``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``ack_in_bound``, ``never_stuck``
     - with a partition that answers within 3 cycles, every request is
       acknowledged within 9 cycles and the channel never gives up
     - ``mbst_clk_capture``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``reset_held_outside_window``
     - until the off-line session is released, the partition reset is low
       only with the clamps on and only from the cycle before the window
       opens until the reset is asserted again after it closes (design
       review, DR-4)
     - ``mbst_part_channel``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``clamp_while_open``
     - the clamps are on whenever the window is open
     - ``mbst_part_channel``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``reset_after_idle``, ``unclamp_after_idle``
     - the partition reset is asserted again, and the clamps removed, only
       after a cycle in which the partition was not busy
     - ``mbst_part_channel``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``start_fits_budget``, ``start_partition_free``, ``start_slot_free``,
       ``start_window_open``
     - a candidate reported ready to start fits the budget, its partition
       runs nothing, its slot or an engine is free and its window is open,
       all from the inputs of the cycle before
     - ``mbst_sched_eval``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``start_not_stuck``
     - a candidate reported ready to start is never an LBIST of a partition
       whose capture channel is stuck
     - ``mbst_sched_eval``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``ready_reserved``, ``ready_fair``
     - every candidate reported ready, start or skip, is valid, has a
       result reservation, and has no older entry passed over four times
     - ``mbst_sched_eval``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``online_window_quiesced``
     - an on-line window is open only with the clamps on, the reset
       released and the synchronized acknowledge high for more than the
       debounce count (at least 1) of consecutive cycles before
     - ``mbst_part``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``window_clamped``
     - every open window has its clamps on and its reset released
     - ``mbst_part``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``unclamp_in_reset``
     - the clamps fall only with the partition reset asserted in that cycle
       and the one before
     - ``mbst_part``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``quiesce_drop_after_reset``
     - the quiesce request falls only with the clamps off in that cycle and
       the one before, and with the reset asserted since the partition was
       last in test
     - ``mbst_part``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``closed_at_release``
     - every window is closed when the session hand-off ends
     - ``mbst_part``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``level_counts``
     - ``o_rq_level`` equals pushes minus completed pop writes
     - ``mbst_regs``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``token_at_head``
     - the queue head is the token whenever no record is ahead of it
     - ``mbst_regs``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``token_read_at_head``
     - a read of ``RQ_DATA0`` to ``RQ_DATA3`` while a record is the head
       returns that record's word, so records are read in push order, each
       until its pop
     - ``mbst_regs``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``empty_reads_zero``, ``empty_pop_refused``
     - an empty queue reads as 0 and a pop of it returns PSLVERR
     - ``mbst_regs``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``one_access_a_cycle``
     - APB and the debug port are never answered in the same cycle
     - ``mbst_regs``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``apb_two_waits``, ``debug_two_waits``
     - an APB access has at most two wait states, and a debug access is
       answered one or two cycles after it is presented
     - ``mbst_regs``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``debug_read_at_head``
     - a debug read of ``RQ_DATA0`` to ``RQ_DATA3`` returns the head record's
       word, and the queue properties above hold with pops from both ports
     - ``mbst_regs``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``answer_once``, ``answer_own_ack``
     - the tck side takes an answer only for a request that is up and was
       not cut by a tck reset, so at most one for each request, and only
       with an acknowledge raised after that request rose
     - debug bridge
     - abc bmc3
     - bounded, 64 steps
     - pass
   * - ``answer_value``
     - the answer taken is the response of the request's own access, the
       disabled status only without an access, or the reset status only
       after a core reset
     - debug bridge
     - abc bmc3
     - bounded, 64 steps
     - pass
   * - ``answer_in_bound``
     - a request that meets no reset of either side is answered within 8
       TCK edges
     - debug bridge
     - abc bmc3
     - bounded, 64 steps
     - pass
   * - ``request_payload_loaded``, ``request_payload_kept``
     - the request rises only at an update, with the payload of that update,
       and keeps it while it is up
     - debug bridge
     - abc bmc3
     - bounded, 64 steps
     - pass
   * - ``access_after_request``, ``access_once``, ``access_payload``
     - the core presents an access only for a request, at most one for each,
       and always with that request's payload
     - debug bridge
     - abc bmc3
     - bounded, 64 steps
     - pass
   * - ``payload_held``
     - the payload does not change while the core sees the request
     - debug bridge
     - abc bmc3
     - bounded, 64 steps
     - pass
   * - ``answer_held``
     - the answer does not change while the tck side is to take it at its
       next edge
     - debug bridge
     - abc bmc3
     - bounded, 64 steps
     - pass
   * - ``request_low_in_trst``
     - the request is low while TRST is low, also with TCK stopped
     - debug bridge
     - abc bmc3
     - bounded, 12 steps
     - pass
   * - ``bridge_status_rule``
     - the tck half reports busy with zero data while sticky busy is set,
       and zero data unless the status is done
     - debug bridge
     - abc pdr
     - unbounded
     - pass
   * - ``state_match``, ``reset_in_trst``, ``reset_after_five``
     - the TAP state follows the IEEE 1149.1 state table at each rising edge
       of TCK, is Test-Logic-Reset at once while TRST is low, and after
       five rising edges with TMS high from any state
     - TAP
     - abc pdr
     - unbounded
     - pass
   * - ``instruction_match``
     - the instruction is loaded from the instruction shift register at the
       edge that leaves Update-IR, and is IDCODE throughout
       Test-Logic-Reset
     - TAP
     - abc pdr
     - unbounded
     - pass
   * - ``tdo_match``, ``tdo_en_match``, ``tdo_off_in_trst``
     - TDO and its enable change at the falling edge, carry bit 0 of the
       instruction or selected data register in Shift-IR and Shift-DR, and
       are 0 in every other state and while TRST is low. With the reference
       registers this fixes the capture value ``00001`` and length of the
       instruction register, and the capture value and length of each data
       register: IDCODE, DBG_CTRL, DBG_ACCESS, and BYPASS for ``11111`` and
       every unused code
     - TAP
     - abc pdr
     - unbounded
     - pass
   * - ``capture_match``, ``update_match``, ``value_match``,
       ``busy_clear_match``
     - the capture and update commands to the bridge are high exactly in
       Capture-DR and Update-DR of DBG_ACCESS, the update carries the 46
       shifted bits, and a busy clear is given exactly in Update-DR of
       DBG_CTRL with bit 31 set
     - TAP
     - abc pdr
     - unbounded
     - pass
   * - ``idcode_default``
     - the built ``JTAG_IDCODE`` is 0x14D42001
     - TAP
     - abc pdr
     - unbounded
     - pass
   * - ``weight_within_budget``
     - the weights of the tests in progress, from start to record, never
       exceed the budget
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 15 and 22 cycles
     - pass
   * - ``one_test_per_partition``, ``lbist_apart_from_mbist``
     - a test starts only on a partition with no test in progress, so LBIST
       of partition p never runs with MBIST of group p
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 15 and 22 cycles
     - pass
   * - ``push_not_full``, ``reservations_fit``
     - the queue level plus the tests in progress never exceeds 64, so no
       record is pushed into a full queue
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 15 and 22 cycles
     - pass
   * - ``dispatch_once``
     - an entry is started or skipped at most once per session
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 14 and 22 cycles
     - pass
   * - ``record_of_started``, ``record_of_skipped``, ``record_fields``
     - a record with runs is pushed only for an entry in progress and ends
       it, and carries the kind and target of its start, and a skip record
       names no entry in progress
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 14 and 22 cycles
     - pass
   * - ``records_before_end``
     - no entry is left without its record at the session end
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 14 and 22 cycles
     - pass
   * - ``retry_after_first_run``, ``record_counts_runs``
     - a second run starts only on the slot of its entry, after the first
       run's completion was taken and at most once, and the record counts
       the runs started
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 14 and 22 cycles
     - pass

Several of these are also stated inside the units and run in every unit and
top-level test: the scheduler's running weight against the budget, its one
test per partition and LBIST against MBIST checks and its push into a full
queue check, the queue's level and flag checks, and the capture and
partition channels' checks on the acknowledge, the request rise, the stuck
state and the clamps. Those read the units' internal state, whereas the
harness properties are stated at the ports.

Sizes and environments
----------------------

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Size
     - Environment
   * - ``mbst_result_queue``
     - as built, 64 records of 128 bits (the unit has no size parameter)
     - Reset first. The contract environment pushes only into a queue that
       is not full and pops only a queue that is not empty. The free
       environment drops both rules.
   * - ``mbst_slot_watchdog``
     - as built, 16-bit bound and 1,024-cycle unit (no parameter reduces
       the prescaler, and none is needed by the induction)
     - Reset first. A start never comes with done high, since a slot is
       started only while idle.
   * - ``mbst_clk_capture``
     - ``TIMEOUT_CYCLES`` 6, and 9 for the progress proof
     - Reset first. The LBIST side holds its request until the acknowledge
       or a stuck channel, drops it in the cycle after the acknowledge and
       keeps a mask other than 0 and the launch mode with it. Done is free. For the progress proof
       done changes only to the value the request had in the cycle before
       and differs from the request for at most 3 cycles in a row.
   * - ``mbst_part_channel``
     - ``ONLINE_EN`` 1 and 0
     - Reset first. Busy rises only after a cycle with the window open,
       which holds because a dispatch needs an open window and is held off
       in the cycle of a quiesce loss and at the session end.
   * - ``mbst_part``
     - 2 partitions, ``GLOBAL_RESET_CYCLES`` 4, ``ONLINE_EN`` 1 and 0
     - Reset first. The quiesce debounce and timeout are fixed, because
       they are written only between sessions and every window loads them
       again. No window is requested from the session end until
       ``o_release_done``. Everything else is free.
   * - ``mbst_regs``
     - as built
     - Reset first, and free after it. The requester holds an access until
       ``o_pready``. The scheduler never pushes into a full queue, as the
       scheduler proof shows. Keys, locks and all other inputs are free.
   * - ``mbst_regs``, debug tasks
     - as built
     - As above, with a debug requester that holds each request until
       ``o_dbg_ready`` and drops it in the next cycle. It reads and pops like
       APB, so pops of both ports enter the reference queue.
   * - debug bridge
     - TCK at most half the core clock (``RATIO`` 2) and a holdoff of 6 core
       cycles, three TCK periods as the built 24 cycles are at 8 to 1. The
       testbench runs the built ratio and holdoff.
     - Both resets at power-on, then TRST, Test-Logic-Reset and the core
       reset at any time. TRST and the core reset are held over one TCK edge
       at power-on, except in the ``trst`` task. A capture of ``DBG_ACCESS`` comes at least 4 edges
       after Test-Logic-Reset or a busy clear, and an update that starts an
       access at least 1 edge after a capture, against 13 and 46 edges for a
       real TAP, which needs an instruction scan and 45 shifts. The register
       block answers each access one or two cycles after it is presented,
       with any data and error flag. ``i_dbg_en`` is free.
   * - TAP and data registers
     - as built, ``JTAG_IDCODE`` 0x14D42001. The testbench also runs
       0x2BAD5A43.
     - TRST at power-on, then TRST, TMS and TDI free at every step. The
       bridge status is free within the rule that ``bridge_status_rule``
       proves, and the core side of the bridge instance is free.
   * - ``mbst_sched_eval``
     - as built, 4 candidates, pass limit 4
     - Reset first. The running weight is within the budget, as the
       scheduler keeps it, so the sum cannot wrap.
   * - ``mbst_sched``
     - as built, 25 slots and a 128-entry schedule RAM
     - One reset at the start. The schedule write is tied off, so the
       schedule RAM keeps any first content and every schedule, words with
       bad parity included, is available from the first cycle. Boot status
       and repair ready are constant, and the budget changes only at boot
       and while idle. A slot raises done only for a run it was started on
       and holds it until taken, and the watchdog expires only on a started
       slot. The queue starts at any level up to 64 and is popped at will.
       A capture channel becomes stuck only while an LBIST runs on its
       partition and then stays stuck. Windows, lock and quiesce events,
       on-line commands and the release are free.
   * - ``mbst_sched``, retry tasks
     - 4 partitions, 2 engines, 16 entries, so 7 slots
     - As above, with at most one entry in the schedule, no lock, lock
       timeout, clock-select timeout, quiesce event or stuck capture
       channel, a queue that starts
       empty and is not popped, and zero details. With two entries, or with
       the events, pops and details left free, each further cycle took
       more than a minute from cycle 17 to 19 on, too slow for the run.

Cycles are counted from 0, the reset cycle, so a bound of 15 cycles checks
cycles 0 to 14. At full size the cover task reaches a skip record and a
push at a queue level of 63 at cycle 8, two tests that fill the budget
exactly at cycle 11, three tests in progress at cycle 13 and the start of a
second run at cycle 15, one cycle past the full-size bound. In the reduced
configuration the retry cover task reaches the start of a second run at
cycle 15, the record of an entry with two runs at cycle 19 and the session
end after it at cycle 21. The 22-cycle check therefore includes a complete
retry, its record and the ``records_before_end`` check at the session end
that follows.

The bridge tasks count solver steps from power-on, two to a core cycle, so
64 steps are 32 core cycles and at most 16 TCK edges. The cover task reaches
an answer taken with each of the done, error, disabled and reset statuses
between steps 50 and 58, the reset status of a request whose access was
performed at step 62, an access presented after a tck reset dropped its
request at step 41 and the start of a second request at step 58. The 64-step check therefore covers the first request with a reset
of either side in each phase of its handshake, but not a long series of
requests, which the bridge testbench runs for 2,000,000 core cycles at the
built ratio.

The TAP cover task counts steps in the same way, two to a TCK period. It
reaches each of the sixteen states by step 15, a data register shift under
IDCODE, DBG_CTRL, DBG_ACCESS, BYPASS and the unused code ``00000`` by step
29, Test-Logic-Reset by five TMS-high edges from Shift-DR and from Pause-IR,
a busy clear and a capture of DBG_ACCESS by step 27, and an update of
DBG_ACCESS at step 35. A complete scan of DBG_ACCESS from TRST takes 62 TCK
edges, 124 steps, which neither ``smtbmc`` with Boolector (step 81 after 4
minutes) nor ``btormc`` (step 100 after 5 minutes) reached within the time
limit. The proof holds at every depth, so it covers such scans, and the
testbench runs about 760 of them among 40,000 scans of random length,
over 1,000,000 TCK periods in all.

Run time
--------

The last ``make formal`` ran with ``NUM_CORES=4`` and took 500 s in all.
Every proof task not listed below took 22 s or less, and every testbench
48 s or less, build included.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Task
     - Check
     - Time
   * - ``sched`` ``retry``
     - all scheduler properties, reduced configuration, 22 cycles
     - 291 s
   * - ``sched`` ``invariants``
     - budget, exclusion and reservation properties, full size, 15 cycles
     - 206 s
   * - ``sched`` ``records``
     - record and run properties, full size, 14 cycles
     - 128 s
   * - ``sched`` ``cover``
     - full-size reachability, 16 cycles
     - 94 s
   * - ``sched_eval`` ``prove``
     - evaluation stage, unbounded
     - 89 s
   * - ``sched`` ``retry_cover``
     - reduced reachability, 22 cycles
     - 54 s
   * - ``jtag_bridge`` ``cover``
     - bridge reachability, 64 steps
     - 145 s
   * - ``jtag_bridge`` ``protocol``
     - answer and access properties, 64 steps
     - 71 s
   * - ``dump`` ``cover``
     - scan dump reachability, narrowed environment, 37 cycles
     - 153 s

The two bridge rows come from an earlier run of ``formal/run.sh`` with
``NUM_CORES=3``. The last run on the present RTL, with ``NUM_CORES=4`` on a
machine shared with synthesis, layouts and tests, took 618 s in all, with
the bridge ``protocol`` task at 38 s, ``held`` 5 s, ``trst`` 2 s, ``cover``
117 s and each bridge testbench 43 s or less. Every task and testbench
passed in it except ``result_queue`` ``free``, whose new sequence property
counted pops of an empty queue in its model. The model was corrected to
count the pops taken, and that task then passed alone.

The TAP tasks and testbenches were added after that run and were timed
alone through the same script with ``NUM_CORES=4``, on the machine under a
load of about 17. The ``tdo`` task took 65 s, ``cover`` 35 s, ``value``
17 s, ``control`` 8 s and ``bridge`` 4 s, each testbench 18 s with its
build, and the whole 70 s.

The march tasks were added after that run and are timed under March engine.

The dump row and the dump times under Scan dump come from a later complete
run of ``make formal`` with ``NUM_CORES=2``, pinned to four cores of a
machine under a load of 6 to 17, which took 521 s in all. In that run the
``slot_watchdog`` ``cover`` task ran past its 300 s limit at cycle 1,020,
as it also does when run alone on the same sources, and every other task
and testbench passed.

Defect found by the proofs
--------------------------

``stuck_at_timeout`` failed on the first version of ``mbst_clk_capture``. A
transition of the handshake in the cycle in which the timer reached its last
count took priority over the timeout, and the timer then ran past the only
value it was compared with. The timeout is now checked ahead of done in every
handshake state, and the property passes.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Description
   * - Stimulus
     - A capture request is taken, and the synchronized done changes in the
       cycle in which the handshake timer reads ``TIMEOUT_CYCLES`` − 1, so
       the channel takes a step of the handshake instead of giving up. Done
       then stays high. In the proof trace, with a timeout of 6, done falls
       in the wait state at cycle 5 and rises in the request state at cycle
       7, the expiry cycle.
   * - Expected
     - ``o_capture_stuck`` high and ``o_cap_req`` low ``TIMEOUT_CYCLES`` + 1
       cycles after the request.
   * - Seen before the fix
     - The channel moves to its drop state and waits for done to fall. It
       gives up only when its timer has wrapped back to the last count,
       2^w cycles late for a w-bit timer: 8 cycles in the proof and 8,192
       at the built size.

After the fix every capture task passes, with the progress proof at a
timeout of 9 cycles against a handshake of at most 9.

Defects of the debug bridge found by the proofs
-----------------------------------------------

``answer_held`` failed, and so did the ``jtag_bridge`` testbench, which
reaches the same case at the built ratio and holdoff.

.. list-table:: ``answer_held``
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Description
   * - Stimulus
     - The core raises the acknowledge, the tck synchronizer samples it, and
       a core reset drops it before the tck side takes the answer. TCK runs
       slower than its maximum, so the tck side takes the answer more than
       the holdoff after the reset. In the testbench TCK has a period of 26
       core cycles there.
   * - Expected
     - The answer is held while the tck side may sample it.
   * - Seen before the fix
     - The core answered the request again with the reset status when the
       holdoff ended and loaded the answer register in the TCK period before
       the take edge. Depending on the TCK rate and phase, the take could
       fall on the change and capture a mix of the two answers. The holdoff
       covered the take only at the fastest TCK.

The reset answer now sets a single flag next to the answer register and
leaves the status and data of the earlier answer in place. The tck side
takes the reset status when the flag is set, so a take that meets the
change gets either the earlier answer whole or the reset status, and
``answer_held`` passes on the status and data.

``request_low_in_trst`` failed on a version of ``mbst_jtag_bridge_tck``
whose control reset was synchronous to TCK. There the request kept its
power-on value while TRST was held with TCK stopped, and the core performed
an access with an unknown payload. It passes on the present version, whose
control flops take the synchronizer output as an asynchronous reset.

March engine
------------

The collar rules of register files and TCAMs are proved on the march engine
and on its compare unit, each in a harness of its own. These two harnesses
have no random testbench. The same rules are stated as concurrent
assertions in ``mbst_march_issue``, in ``mbst_march`` at the group ports
against ``MACRO_CLASS``, and in ``mbst_march_compare``, and those run in
every unit and top-level test.

The engine harness (``mbst_formal_march_engine``) instantiates
``mbst_march_engine`` with its issue stage and built-in program table. The
start descriptor, the microcode word and its parity error at every fetch,
the aborts, the compare results, the fail queue level (up to its capacity)
and the repair answers are free inputs. A stored instruction can therefore
break the instruction rules that the boot unit checks, and the properties
still hold. Group 0 has the default classes, and group 1 cycles SRAM,
register file and TCAM from position 0 up. The properties are stated at the
engine's strobe outputs, which the crossbar registers unchanged for the one
engine bound to a group.

The compare harness (``mbst_formal_march_compare``) drives
``mbst_march_compare`` with free operations, read data and search results
and keeps its own record of every issued operation by age. It assumes one
kind of operation per cycle, and a read latency of 1 to 3 and a data mask
that change only while nothing is in flight, because the engine sets both
at a test start after the previous run has drained. Its reference takes the
operation issued latency + 3 cycles before the compare stage and the result
returned in the cycle before it, and applies the outcome rules of the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 26 44 12 10 8

   * - Property
     - Meaning
     - Harness
     - Proof
     - Result
   * - ``regfile_word_pair``
     - never a read and a write of one register file word in one cycle
     - engine
     - unbounded
     - pass
   * - ``tcam_strobes``
     - a search or plane select only on a TCAM position
     - engine
     - unbounded
     - pass
   * - ``regfile_read_port``
     - a read-port strobe only on a register file position
     - engine
     - unbounded
     - pass
   * - ``regfile_write_only``, ``plane_with_strobe``
     - ``o_mem_en`` on a register file only with a write, and a plane
       select only with ``o_mem_en``
     - engine
     - unbounded
     - pass
   * - ``class_has_element``
     - while the engine runs an element, the class of the current macro
       has that element type, so an element the class lacks issues nothing
     - engine
     - unbounded
     - pass
   * - ``search_at_latency``, ``retire_at_latency``
     - a search or read is compared exactly latency + 3 cycles after it is
       issued, and nothing else is compared
     - compare
     - unbounded
     - pass
   * - ``search_outcome``, ``read_outcome``
     - a compared search fails exactly when the result returned at its
       latency breaks its expected outcome, and a read exactly when a bit
       below the data width differs
     - compare
     - unbounded
     - pass
   * - ``search_result_kept``, ``search_address_kept``,
       ``fail_follows_push``, ``search_detail_kept``
     - a failing search pushes the returned hit, multiple hit and index with
       its macro and searched address, and the failure detail of the next
       cycle carries the same
     - compare
     - unbounded
     - pass

Both harnesses also assert induction helpers. In the engine these state
that the class follows the macro, that the address stays inside the
element and that a pending two-port write is for the word read in the cycle
before. In the compare they state that its delay line holds the reference's
operations.

.. list-table::
   :header-rows: 1
   :widths: 18 30 12 40

   * - Harness
     - Size
     - Engine
     - Depth
   * - engine
     - 2 groups, 3 address bits, 8 data bits, fail queue of 4
     - smtbmc, Yices
     - k-induction at depth 8, cover to 24 cycles
   * - compare
     - 3 address bits, 16 data bits
     - smtbmc, Boolector
     - k-induction at depth 10, cover to 12 cycles

The compare harness keeps 16 data bits because a failing search is pushed
in the data field of the fail word, and its 16-bit result must fit there.
Boolector is used for it because the base case at depth 10 ran past the
300 s limit with Yices 2 on a loaded machine, and passed in 23 s to 68 s
with Boolector.

The engine cover task reaches a two-port pair, a read-port read and a write
alone on a register file, a search, a bit walk search, a plane read and a
plane write, a search on group 1 and a class end, all by cycle 6. The
compare cover task reaches a passing and a failing search at each read
latency (cycles 5 to 7), a passing miss, a failing read and the detail of a
failing search.

Each property was also seen to fail on a changed copy of the RTL. Taking
the compare one stage late fails ``retire_at_latency``, dropping the index
compare fails ``search_outcome``, and a compare stage fed from a fixed
delay stage fails ``search_at_latency``. Giving the read port the write
address fails ``regfile_word_pair``, strobing the read port on TCAMs fails
``regfile_read_port``, and a class table in which TCAMs take two-port
elements fails ``class_has_element``. With the class gate on the search
strobe removed, ``tcam_strobes`` still passes, because
``class_has_element`` already keeps searches to TCAM positions.

The four march tasks, run as ``formal/run.sh`` runs them with four cores
on a machine loaded by layouts and tests, took 1 s (engine ``prove``), 2 s
(engine ``cover``), 23 s (compare ``prove``) and 15 s (compare ``cover``).

The proofs cover neither the crossbar nor the fail queue, and they check no
addresses, data or element order. The march unit testbench checks those
cycle by cycle against the reference model.

Scan dump
---------

The dump harness (``mbst_formal_dump``) instantiates ``mbst_dump`` with its
FIFO and its AXI write engine, with 2 partitions and 8 chains. Two
partitions are enough for the rule that the hold goes to the dumping one
only, and the chain count only sets the width of the raw word, whose value
no proved property reads. The FIFO depth of 32 words, the burst of 16 beats and
the limit of four bursts outstanding are package constants and are proved
as built. The harness numbers the bursts in the order of their addresses,
keeps the length of each from its address handshake, counts the beats,
the last beats and the responses, and keeps a reference FIFO level from the
unit's push, pop and flush. Every input is free within the environment
below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Side
     - Rule
   * - reset
     - Reset first. It may be asserted again at any time.
   * - registers
     - ``DUMP_BASE`` and ``DUMP_SIZE`` are multiples of 128 with a sum of at
       most 2^32, and ``DUMP_LIMIT`` is at most 2^20, as the register checks
       keep them. The configuration does not change while a dump runs (busy
       and not hung) or while the session end is requested, as the idle
       rule of the registers guarantees, and no pointer reset comes while
       the unit is busy.
   * - scheduler
     - At most one start a cycle, with a chain length other than 0 and an
       interval exponent of at most 20. No start of a partition whose run
       has not stopped or whose dump is pending. The end request comes only
       while no dump is pending, and no start comes with it. Arms and the
       rest of the start payload are free.
   * - sequencers
     - A run is active from its start to its stop, and a stop comes only
       during a run. A word leaves the chains (a strobe or a launch shift)
       only in a cycle in which the partition is not held, and at most two
       are in flight, a strobe and the launch shift right behind it. A raw
       word is valid only for a word in flight, during the run, and from the
       third cycle after the start on, when the unit's counters are set.
       Held is reported only while the hold is up. The delay from shift to
       raw word is free, and so is the rate, so a strobe word and a launch
       word may arrive in consecutive cycles.
   * - slave
     - The ready signals, ``i_bid`` and ``i_bresp`` are free. A response
       comes only for a burst whose address handshake and last beat are both
       done and which has not been answered.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``aw_held``, ``aw_payload_held``
     - AWVALID stays high with the same address, length, size and burst
       type until AWREADY
   * - ``aw_fields``, ``aw_fixed``
     - AWLEN at most 15, AWSIZE 3 and INCR, and AWID, AWLOCK, AWCACHE and
       AWPROT 0
   * - ``aw_aligned``, ``aw_in_page``
     - a burst starts at a multiple of its length in bytes rounded up to a
       power of two, and no burst crosses a 4 KB boundary
   * - ``w_held``, ``w_payload_held``, ``w_strobes``
     - WVALID stays high with the same data, strobes and WLAST until WREADY,
       and WSTRB is all ones
   * - ``w_addressed``, ``w_lead``
     - a data beat belongs to a burst whose address has been presented.
       The data of the burst on AWVALID may go out before its address
       handshake, and no other, so the data channel runs at most one burst
       ahead of the address handshakes.
   * - ``w_beat_in_burst``, ``w_last_beat``
     - every burst has exactly AWLEN + 1 beats, with WLAST on the last beat
       and on no other
   * - ``outstanding_max``
     - at most four bursts between the rise of AWVALID and the response
   * - ``reset_quiet``
     - AWVALID and WVALID are low in every cycle that follows a reset
       cycle. The reset is synchronous, so in the first cycle of a reset
       they still show the state before it.
   * - ``fifo_count``, ``fifo_level``
     - the FIFO level equals the pushes minus the pops since the last
       flush, and is at most 32
   * - ``fifo_no_overflow``, ``fifo_no_underflow``
     - no push into a full FIFO, with or without a pop, and no pop of an
       empty one
   * - ``hold_dumping``, ``hold_pending``
     - a hold only while the dump takes words, only to the dumping
       partition, and only while its run is active and its dump pending
   * - ``held_bound``
     - at most ``DUMP_TIMEOUT`` + 1 consecutive held cycles
   * - ``end_clear_bound``
     - ``o_end_clear`` is high from the (``DUMP_TIMEOUT`` + 1)th cycle of
       an end request on, for as long as the request stays high

The ``prove`` task proves every property above for every depth, by
k-induction at depth 3 with ``smtbmc`` and Boolector, in 3 s. The induction
helpers state that the region, data and burst addresses and the dump pointer are
multiples of 128, that the outstanding count and the burst queue of
``mbst_dump_axi`` hold the bursts of the harness records whose data is not
yet loaded, with their lengths and the beat count, that the FIFO level
splits into its RAM, head and read stages, that the FIFO level plus the
words in flight is at most 32 while the dump takes words, that the pending
flag follows the dump phase, and that the held and end wait counters of the
unit equal the harness counts. The properties and the helpers name
registers inside the unit, and the phase codes are repeated in the harness
because the slang front end cannot reach an enumeration through a
hierarchical name.

The harness also keeps a record of each dump, written from the Scan dumps
section of the interface specification. A dump starts with the rise of
busy. Its region starts at ``DUMP_BASE`` plus ``DUMP_PTR`` as of the start
cycle (0 with a pointer reset in that cycle), and the region ends at
``DUMP_BASE`` plus ``DUMP_PTR`` once the pointer has moved. A burst whose
address is the region start A is a header, and any other burst is a data
burst. The record counts the data bursts and their words (two beats each)
and the words pushed into the FIFO, and notes the open header, the first
response, any error response, a data burst shorter than 16 beats and the
final header. Every idle cycle clears it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - ``start_quiet``
     - no burst outstanding and AWVALID and WVALID low when a dump starts
   * - ``burst_in_dump``, ``beat_in_dump``
     - AWVALID rises only while busy and not hung, never in the start cycle
       and never after the final header has been presented. WVALID is high
       only while busy.
   * - ``open_first``
     - the first burst of a dump is a header of 4 beats at A
   * - ``data_after_open``
     - a data burst is presented only after the first response of the dump,
       which answers the open header, never after an error response and
       never after a data burst of fewer than 16 beats
   * - ``final_after_data``
     - the second header has 4 beats and is presented only once every
       earlier burst is answered and, without an error response, every
       pushed word is addressed
   * - ``push_in_dump``
     - a word is pushed only while busy and not hung, and never from the
       presentation of the final header on
   * - ``region_reserved``
     - ``DUMP_PTR`` reads the moved value from the 17th cycle after the
       start cycle on, as a reservation within 16 cycles of the start gives
   * - ``region_bounds``, ``region_once``
     - ``DUMP_PTR`` moves once in a dump, by at least the 128-byte header
       slot and to at most ``DUMP_SIZE``
   * - ``data_placed``
     - data burst n of a dump (from 0) is at A + 128 + 128n and has an even
       number of beats
   * - ``data_in_buffer``
     - a data burst starts at or above A + 128, ends at or below
       ``DUMP_BASE`` + ``DUMP_SIZE``, and comes after the pointer has moved
   * - ``data_pushed``
     - a data burst is presented only once every word it carries has been
       pushed

The ``order`` task proves these for every depth, by k-induction at depth 2
with ``smtbmc`` and Yices, in 158 s. Yices is used there because it found
the induction counterexamples of wrong helpers in a few seconds, where
Boolector took up to a minute. Its helpers tie the record
to the unit: the phase to the headers sent and answered, the region and
data addresses and the pointer to the record, the unaddressed words to the
words pushed less the words addressed, the words of the queued data bursts
to the words addressed less the words popped, the word capacity of the
buffer to the words pushed, and the class and length of every outstanding
burst to the period of the dump. Together with ``aw_in_page`` of the
``prove`` task, no burst crosses a 4 KB boundary.

Three further properties are checked by the testbench only. A data burst
ends at or below the region end (``data_in_region_a``), a data beat carries
a word already pushed (``beat_pushed_a``), and one tracked word appears at
its address (``beat_value_a``). The tracked word is the first word pushed
in a cycle in which the free input ``i_pick`` is high, and the beat at
A + 128 + 16w carries bits [63:0] of word w and the beat 8 bytes higher
bits [127:64]. The region end of a dump that is not clipped is
128 + 128·ceil(C·L/8) bytes from A, and a helper that keeps the pushed words
within it needs the product of the unit's pattern and chain counters. With
those product helpers the ``order`` induction ran past 15 minutes, so the
proof bounds data bursts by the buffer end, which is the region end of a
clipped region. The induction that carries the tracked word through the
FIFO RAM, the burst queue and the data channel also ran past 15 minutes,
so those helpers are not kept.

The ``order`` task was added after the complete run above and was timed
with the other dump tasks through ``sby``, two at a time on two cores that
other simulations also used. ``prove`` took 3 s and ``order`` 158 s, and
``cover``, started beside ``order``, ran past its 300 s limit. Alone on the
same cores ``cover`` reached all its points in 187 s, against 233 s in a run
before the ``order`` task was added.

The cover task runs in a narrowed environment, a subset of the proof's, so
every trace it finds is also one of the proof's environment. The buffer is
64 KB at address 0 with no pattern limit and no pointer reset, every start
is a second run with the dump flag, the first interval, no seeds, an
interval exponent of at most 4 and a chain length of at most 4, and the
raw words are 0. The assertions are removed before the search
(``chformal``), which makes it about twice as fast. It reaches a slave
wait expiry, data ahead of its address and an end wait cut with a burst
outstanding at cycle 9, a hung unit still sending data at cycle 10, a final header with status
bus error at cycle 15, a complete dump with open header, data and final
header at cycle 27, four bursts outstanding at cycle 31, a held cycle at
cycle 35 and a hold expiry at cycle 37. A hold needs 31 words in the FIFO,
so it cannot come earlier. The same search in the full environment and
with the assertions kept took about 10 minutes to reach the hold expiry on
the loaded machine.

The testbench (``mbst_formal_dump_tb``) runs 1,000,000 cycles. Its
sequencers give a strobe every four cycles and a launch shift after the
last strobe of a launch-on-shift pattern, stop some runs early, and are
held while the hold is up. The tracked word is picked in one push in 16.
Its slave alternates between fast, slow, steady
(a beat every fourth cycle) and stalled phases, answers each burst up to 12
cycles after its last beat, with SLVERR for 1 burst in 60. The registers
change between dumps, with pointer resets, end requests and rare resets.
The environment rules are checked as assertions on it. It fails if it
sees no complete dump, held cycle, hold expiry, slave wait expiry, bus
error, end wait cut with a burst outstanding, cycle with four bursts
outstanding, data beat ahead of its address handshake, or beat of a tracked
word. The run counts 397 complete dumps, 15,033 held cycles, 8 hold
expiries, 437 slave wait expiries and 774 beats of tracked words, and takes
10 s with its build. The unit
indexes its partition vectors with the 4-bit partition number of the
package, so the 2-partition build is compiled with ``-Wno-WIDTHTRUNC``.

Each change below, made to a copy of the RTL, was seen to fail both the
proof task named and the testbench, the latter on a harness property or on
one of the unit's own assertions.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Change
     - Proof
     - Testbench
   * - hold at 32 words instead of 31
     - ``fifo_room``
     - FIFO assertion
   * - a burst issued while AWVALID waits
     - ``aw_payload_held``
     - write engine assertion
   * - WLAST one beat late
     - ``w_last_beat``
     - write engine assertion
   * - a fifth burst outstanding
     - ``outstanding_max``
     - unit assertion
   * - data bursts 64 bytes apart
     - ``region_aligned``
     - ``aw_aligned_a``
   * - the hold kept in the cycle that ends taking
     - ``hold_dumping``
     - ``hold_dumping_a``
   * - a beat loaded without WREADY
     - ``beat_loaded``
     - write engine assertion
   * - the hold expiry one cycle late
     - ``held_count_matches``
     - ``held_bound_a``
   * - the end wait cut one cycle late
     - ``end_clear_bound``
     - ``end_clear_bound_a``
   * - the hung state left with bursts outstanding
     - ``beat_in_dump``, ``idle_quiet`` (``order``)
     - ``beat_in_dump_a``
   * - the final header's response leading back to the data phase
     - ``final_end`` (``order``)
     - ``burst_in_dump_a``
   * - the dump ended without the final header's response
     - ``beat_in_dump`` (``order``)
     - ``beat_in_dump_a``
   * - an open header of 8 beats
     - ``open_first`` (``order``)
     - ``open_first_a``
   * - data bursts addressed in the open phase once the header is sent
     - ``data_after_open`` (``order``)
     - ``data_after_open_a``
   * - the open phase ended at the header's address handshake
     - ``data_phase`` (``order``)
     - ``data_after_open_a``
   * - the final header addressed with bursts outstanding
     - ``final_after_data`` (``order``)
     - write engine assertion
   * - the final header addressed while the dump takes words
     - ``taking_running`` (``order``)
     - ``push_in_dump_a``
   * - the pointer moved in the data phase
     - ``region_once`` (``order``)
     - ``region_reserved_a``
   * - the pointer moved 128 bytes past the region
     - ``region_length`` (``order``)
     - ``region_bounds_a``
   * - the pointer moved again with every data burst
     - ``region_once`` (``order``)
     - ``region_once_a``
   * - the first data burst one slot late
     - ``data_next`` (``order``)
     - ``data_placed_a``
   * - a word capacity one word too large
     - ``words_capacity`` (``order``)
     - unit assertion
   * - every data burst addressed with 8 words
     - ``data_pushed`` (``order``)
     - unit assertion
   * - the two halves of every word swapped
     - not proved
     - ``beat_value_a``
   * - the region length rounded down
     - not proved
     - unit assertion

Where the proof names a helper, the change breaks the induction there
before the property's own counterexample, which is longer than the depth of
the base case. The proof found no defect in the unit.

With the unit's assertions left out (``SYNTHESIS`` defined), the testbench
fails on ``data_in_region_a`` for the larger capacity and the rounded
region length, and on ``data_pushed_a`` for the 8-word bursts.

The proofs check no data values. The words and the header fields are
checked by the unit testbench against its reference model, and the word
placement and the region end also by the harness testbench as above.

Not covered
-----------

The scheduler's properties hold only up to the bounds above. A retry is
checked only in the reduced configuration and the narrowed environment, so a
retry deferred by a lock event, a retry cancelled by a quiesce loss and a
retry that meets a second entry are covered by the random testbench only. The capture channel is proved at a small timeout, and
the timer width is the only part that depends on it. The partition unit is
proved with 2 partitions, and its channels do not interact except through
the shared session phase. The debug bridge is proved at a TCK of at most half
the core clock, with the holdoff scaled to it, and up to the bound, so a
second request after a reset is checked only by the testbench. The solver
steps do not model metastability, so ``answer_held`` and ``payload_held``
stand in for the data stability that the synchronizers need. The TAP proof
repeats the connections of ``mbst_jtag`` instead of instantiating it, and
runs with the built ``JTAG_IDCODE`` only, while the testbench also runs a
second value. Its
cover task stops short of a complete DBG_ACCESS scan, which only the
testbench reaches. The march engine is proved at 2 groups, 3 address bits
and 8 data bits and the compare unit at 3 address bits and 16 data bits,
without the crossbar and the fail queue, and neither march harness is run
in Verilator. The scan dump unit is proved with 2 partitions, its proof
bounds data bursts by the buffer end instead of the region end, and it
proves no data value.
