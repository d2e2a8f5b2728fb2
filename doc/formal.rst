Formal verification
===================

Five blocks are proved with SymbiYosys where simulation reaches their corner
cases poorly: the result queue, the slot watchdog, the capture channel, the
scheduler and the partition channel. Each proof runs on a small harness in
``formal/`` (``mbst_formal_<unit>.sv``) that instantiates one unit, keeps a
reference model of it written from the interface specification, and states
every property twice. The immediate assertion is what Yosys proves. The same
property as a concurrent assertion, named with an ``_a`` suffix, is checked
in Verilator while a random testbench of the same harness
(``mbst_formal_<unit>_tb.sv``) drives it with the parameters of the proof.
Harnesses are not part of the design and are not listed in any ``rtl/*.f``.
The testbenches use a fixed seed, run between 200,000 and 2,000,000 cycles,
and fail if a case they count, such as an expiry, a stuck channel or a
retry, never occurs.

``make formal`` runs every task of every ``formal/*.sby`` file and then every
testbench, prints one line per task with its result and time, prints the
total time, and writes the same lines to ``build/formal/summary.txt``. It
fails on any result other than a pass. An unknown result, an unreached cover
and a task that runs past its limit of 300 s count as failures.

Method
------

Every task uses the ``smtbmc`` engine with Yices 2. The unbounded proofs are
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
is lost, duplicated, reordered or corrupted.

Properties
----------

The result column gives the outcome of the last run of ``make formal``.
Unbounded proofs are by k-induction, and bounded ones count clock cycles
from reset.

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
   * - ``pulse_count_held``
     - ``o_cap_two`` equals ``i_capture_two`` of the request while
       ``o_cap_req`` is high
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
   * - ``ready_reserved``, ``ready_fair``
     - every candidate reported ready, start or skip, is valid, has a
       result reservation, and has no older entry passed over four times
     - ``mbst_sched_eval``
     - smtbmc, Yices
     - unbounded
     - pass
   * - ``weight_within_budget``
     - the weights of the tests in progress, from start to record, never
       exceed the budget
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 15 cycles
     - pass
   * - ``one_test_per_partition``, ``lbist_apart_from_mbist``
     - a test starts only on a partition with no test in progress, so LBIST
       of partition p never runs with MBIST of group p
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 15 cycles
     - pass
   * - ``push_not_full``, ``reservations_fit``
     - the queue level plus the tests in progress never exceeds 64, so no
       record is pushed into a full queue
     - ``mbst_sched``
     - smtbmc, Yices
     - bounded, 15 cycles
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
       keeps ``i_capture_two`` with it. Done is free. For the progress proof
       done changes only to the value the request had in the cycle before
       and differs from the request for at most 3 cycles in a row.
   * - ``mbst_part_channel``
     - ``ONLINE_EN`` 1 and 0
     - Reset first. Busy rises only after a cycle with the window open,
       which holds because a dispatch needs an open window and is held off
       in the cycle of a quiesce loss and at the session end.
   * - ``mbst_sched_eval``
     - as built, 4 candidates, pass limit 4
     - Reset first. The running weight is within the budget, as the
       scheduler keeps it, so the sum cannot wrap.
   * - ``mbst_sched``
     - as built, 25 slots and a 128-entry schedule RAM
     - One reset at the start. The schedule RAM starts with any content and
       boot writes nothing, so every schedule, words with bad parity
       included, is available from the first cycle. Boot status and repair
       ready are constant, and the budget changes only at boot and while
       idle. A slot raises done only for a run it was started on and holds
       it until taken, and the watchdog expires only on a started slot. The
       queue starts at any level up to 64 and is popped at will. Windows,
       lock and quiesce events, on-line commands and the release are free.

The scheduler is too large for an unbounded proof, so it is checked for 15
cycles from reset, and its slowest property takes about 3 minutes. The cover task
reaches a push at a queue level of 63 at cycle 8, two tests that fill the
budget exactly at cycle 11 and three tests in progress at cycle 13. The
first start of a second run needs 16 cycles, so retries lie beyond the bound
and are covered by the random testbench only.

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

Not covered
-----------

The queue path of ``mbst_regs`` (pop by an APB write) and the session
sequencing of ``mbst_part`` around the channels are not proved. The
scheduler's invariants hold only up to the bound above. The capture channel
is proved at a small timeout; the timer width is the only part that depends
on it.
