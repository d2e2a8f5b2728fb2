Design review
=============

The architecture was reviewed before design work. Each row gives a failing
case the review showed, its severity, the fix taken into the design, and
the test or run that covers it. Tests are named as module and cocotb test,
and a row whose test fails is also listed in ``KNOWN_ISSUES.md``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Only the header and test records had a CRC. A flipped end flag in the
       microcode made every march write without reading, so every macro
       passed, and the fallback ran the same unloaded store.
     - high
     - Every record carries a CRC-32 and all are checked before the schedule
       is valid. The built-in schedule uses a constant March C- program of
       its own.
     - ``top_fallback.fallback_runs_builtin_march``, ``top_boot.boot_checks_select_fallback``, ``tb_boot.test_record_crc``, and the long form ``top_fallback.fallback_fails_faulty_group`` (``make test-slow``)
   * - DR-2
     - A retried LBIST finished in time but waited behind other completions,
       and its watchdog expired meanwhile, giving two records or a timeout
       for a passing run.
     - high
     - The slot is the only source of a run's end. Expiry is an abort
       request, and the watchdog stops when the slot raises completion.
     - ``tb_sched_model.dr2_expiry_behind_completions``, ``top_review.completions_meet_watchdog``, ``top_review.completions_meet_watchdog_summary``, the port monitors' one-record check, formal ``sched`` (retry)
   * - DR-3
     - With N not a multiple of 2^k the last patterns were never compared,
       N below 2^k compared nothing, and a signature base near the end read
       other tests' signatures.
     - high
     - The last interval is partial and compared after the final unload.
       The range check requires N of at least 1 and every signature inside
       the RAM.
     - ``tb_resp.fault_in_partial_last_interval``, ``top_boot.partial_intervals_and_signature_end``, ``tb_boot.test_range_classes``
   * - DR-4
     - A core reset alone reran the off-line session on partitions that
       carried traffic.
     - high
     - A core reset is a cold restart. Every partition is held in reset from
       its first cycle until the off-line session ends, except while its own
       window is open.
     - ``top_reset.core_reset_mid_session``, ``top_reset.core_reset_idle_first_access``, formal ``part_channel`` and ``part``
   * - DR-5
     - The temperature code came after the last measurement, a comparison
       search set only three fine bits, and the tolerance check made 35
       windows.
     - high
     - Temperature is applied after the coarse search, the fine code moves
       by the count error times a programmed reciprocal, and the third
       median is the tolerance check, 30 windows in all.
     - ``tb_osc.trim_target_run``, ``tb_osc.temperature_code``
   * - DR-6
     - At read latency 3 a four-deep fail queue overflowed on a stuck
       column and fail words were lost.
     - high
     - The fail queue holds at least 12 entries and a read is issued only
       while the free entries exceed the reads in flight.
     - ``tb_march.stuck_column_latency3``, ``tb_march.march_c_cycle_budget``, the fail-queue assertion
   * - DR-7
     - Skips pushed records without a reservation and met a full queue.
     - high
     - A skip passes the same evaluation as a start and takes a
       reservation.
     - ``tb_sched_model.dr7_queue_not_drained``
   * - DR-8
     - An off-line list of more than 64 tests waited forever for a
       reservation before firmware could read results.
     - medium
     - More than 64 off-line tests fail the range check. The queue level
       raises an interrupt for on-line sessions.
     - ``tb_boot.test_offline_count``, ``top_boot.boot_checks_select_fallback``, ``top_regs.queue_full_online_session``
   * - DR-9
     - One signature port for 16 channels with intervals of 12 to 16 cycles
       compared stale signatures.
     - medium
     - An interval must be at least 32 cycles. A compare waits for its
       signature, and an assertion checks that it never has to. The first
       signature read of a run goes ahead of the other channels' reads,
       because a run with N below 2^k compares once, after its final
       unload, about 14 cycles after the start.
     - ``top_review.all_partitions_shortest_interval``, ``top_first_signature.first_signature_all_partitions``, ``tb_resp.compare_waits_for_signature``, ``tb_resp.first_signature_in_time``
   * - DR-10
     - Fuse repair in the collars was cleared by the partition's scan and
       resets and never reloaded.
     - high
     - The collar repair registers are outside the scan chains and are
       cleared only by power-on reset, stated as an integration rule.
     - ``top_review.fuse_repair_survives_resets``
   * - DR-11
     - The built-in schedule held an oscillator trace in builds without the
       oscillator unit.
     - low
     - The trace entry is present only with ``OSC_EN``.
     - ``top_reduced.reduced_main_path``
   * - DR-12
     - A counter domain reset looked like a counter wrap.
     - medium
     - Each counter domain sends a running flag, and a window with the flag
       low at either end is invalid.
     - ``tb_osc.osc_reset``, ``tb_osc.pll_reset``, ``top_reset.osc_reset_in_window``, ``top_reset.pll_reset_in_window``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A quiesce loss during the soft-repair shift before a retry closed the
       window with a half-loaded chain, leaving macros mapped to wrong
       spares in traffic.
     - high
     - A chain shift is never interrupted and the collars apply a chain only
       at its update pulse. A window closes only when no run on its
       partition is in progress. A retry that cannot start keeps the first
       run's detail, so the record names the first failing read of the run
       that allocated the repair.
     - ``top_review.quiesce_loss_during_repair_shift``, ``test_sched_smoke.quiesce_loss_before_retry``, ``tb_sched_model.quiesce_loss_before_retry``
   * - SR-2
     - A new repair was sent to the fuses before the second run had verified
       it, so a defective spare could be programmed for good.
     - high
     - A fuse program request is held until the second run passes, dropped
       when it fails or is aborted, and never made for a repair allocated in
       the second run.
     - ``top_review.fuse_program_after_verified_repair``, ``tb_bira`` fuse program cases
   * - SR-3
     - Trace measures the PLL but only LBIST requested it, so the fallback
       trace failed on a good chip.
     - high
     - The oscillator unit is a second PLL requester, and PLL windows start
       only after lock is qualified.
     - ``top_review.stored_trace_requests_pll``, ``tb_clk`` oscillator requester case, and the long form ``top_review.fallback_trace_requests_pll`` (``make test-slow``)
   * - SR-4
     - An abort during capture dropped the request early, so a late capture
       corrupted the retry or a partition was released in capture.
     - high
     - An aborted run completes its capture handshake. A handshake that does
       not end within 4,096 cycles is reported and keeps the partition in
       reset.
     - ``top_review.abort_in_late_capture_delays_retry``, ``top_review.capture_done_never_comes``, ``top_corner.watchdog_in_last_capture_of_retry``, formal ``clk_capture``
   * - SR-5
     - An aborted trim left the oscillator on a trial code.
     - medium
     - Any trim that does not pass, watchdog aborts and invalid windows
       included, returns the trim outputs to the fuse codes.
     - ``top_review.aborted_trim_returns_fuse_codes``, ``tb_osc.abort_mid_trim``

Review of the transition-pattern plan
-------------------------------------

The plan for launch-on-shift patterns and programmable capture, and for
LFSR reseeding from stored seeds, was reviewed before its design work in the
same way. LR-1 and LR-3 bear on launch-on-shift, and LR-2, LR-4 and LR-5 on
reseeding.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - The capture clock is asynchronous and can be faster than the
       controller, so a clock controller that synchronizes the request in
       two flops of a fast clock launches before the controller's next
       edge. A launch bit sampled in the cycle after the request, or a
       launch word written on the request's own edge, gave a signature that
       depended on clock phase.
     - high
     - The launch word is on ``o_scan_in`` from at least one cycle before
       the request and is held until capture-done is seen, and the launch
       bit is sampled on the edge that raises the request.
     - ``top_los.procedures`` (zero-latency launch mode, L = 1 and 2, each
       procedure), ``top_los.long_chains`` (L = 512),
       ``top_los.all_partitions_mixed``, the scan-in and scan-enable checks
       of the partition model, the top-level assertion
       ``los_launch_word_held``, formal ``clk_capture`` (launch sample)
   * - LR-3
     - Records were checked as they arrived. A test without the at-speed
       flag that selected table entry 2 passed against its reset value, a
       later capture table record made entry 2 launch-on-shift, and the
       test then issued launch-on-shift requests without a clock switch.
       Swapping the records flipped the verdict.
     - medium
     - An image holds at most one capture table record, before every test
       record, and anything else fails the range check.
     - ``top_los_boot.capture_table_records`` (a record after a test
       record, two records, a test not at speed selecting a launch-on-shift
       entry), ``tb_boot.test_capture_table``
   * - LR-2
     - The LBIST kind fields had 16 free bits, and the capture table index
       and count plus the seed base, seed count (0 to 512) and
       patterns-per-seed exponent need 28.
     - medium
     - The seed fields take the common reserved bits [63:40] of the test
       descriptor, which must be zero in every other kind, and the capture
       fields keep the LBIST kind fields.
     - ``top_reseed_boot.seed_ranges_and_reserved_bits`` (one bit of
       [63:40] in MBIST, trim and trace records, bit 63 of an LBIST),
       ``top_reseed_boot.seed_field_limits`` and
       ``top_reseed.field_limits`` (every seed field at its limit and one
       past it), ``tb_boot.test_seed_fields``
   * - LR-4
     - The reload rule P·L ≥ 8 spaced the later seeds only. With N = 1,
       L = 1, k = 3 and P = 8 the first seed was needed about 12 cycles
       after the start, and 16 sequencers released together by the
       clock-select acknowledge could wait about 17 cycles for the
       round-robin port, so a sequencer stalled past the overhead limit.
       The first signature of release 1.0 had the same gap when N is below
       2^k.
     - low
     - The first seed is read at run start ahead of the round-robin order,
       and N·L ≥ 8 is required when S is not zero. The first signature is
       read the same way.
     - ``top_reseed.sixteen_partitions_tight`` (16 partitions at N·L = 8,
       L = 1, P·L = 8 released by the acknowledge, overhead measured, the
       sequencer's seed-ready assertion on),
       ``tb_prpg.sixteen_reseeded_partitions``,
       ``top_first_signature`` for the first signature
   * - LR-5
     - The failing-record field of the boot status had 7 bits, so seed
       block 0 (image index 128 and up) read as 0 and later blocks could not
       be named.
     - low
     - Seed blocks report through cause codes of their own (9 to 11), and
       the index field is 8 bits and holds the block index for them.
     - ``top_reseed_boot.seed_block_faults`` (every cause, blocks up to
       170, read over APB), ``tb_boot.test_seed_block_errors``,
       ``test_model_image`` seed block cases

Review of the JTAG access plan
------------------------------

The plan for a TAP of the block's own and a debug access port into the
register block was reviewed before its design work in the same way, with
OpenOCD's reset and scan paths worked through.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - JR-1
     - With one idle cycle too few, the Capture-DR after a read of the
       queue status came before its acknowledge and captured the previous
       access's result with status done, so the debugger took another
       register's value as the queue status.
     - high
     - The Update-DR that starts an access marks its result pending. A
       Capture-DR while it is pending captures busy with zero data and sets
       a sticky busy status, and the idle count an access needs is
       specified.
     - ``tb_jtag.idle_counts`` (0 to 4 edges), ``tb_jtag.sticky_busy``,
       ``tb_jtag.slow_tck``, ``top_jtag_openocd.openocd_50mhz`` and
       ``openocd_10mhz`` (busy with too few edges)
   * - JR-2
     - A core reset after the core performed a write but before any TCK
       edge saw the acknowledge made the core answer the still-high request
       with "not performed". A core reset just after the acknowledge was
       seen let the tck side load answer flops that the reset had cleared,
       and a TRST cleared the request payload while the core synchronizer
       still sampled it.
     - high
     - Request and answer payloads have no reset and are loaded only when
       their request or acknowledge rises. A request found high after a
       core reset is answered with a reset status that means "may have been
       performed", after a wait that lets the tck side finish taking an
       answer the reset cut.
     - ``tb_jtag.reset_trst``, ``tb_jtag.reset_tms``, ``tb_jtag.reset_core``
       (each reset at every phase, TCK running and stopped),
       ``top_debug_mix.core_reset_during_debug_access``,
       ``top_debug_mix.debug_access_at_reset_release``, formal
       ``jtag_bridge``
   * - JR-3
     - Firmware read the first word of a failing record, the debugger
       popped it, and firmware read the rest of the next record and popped
       that, so one record's header was logged with another's detail and
       the next record was never seen.
     - medium
     - The queue keeps a head sequence number, and a pop must write the
       number of the record it read, or it returns an error and pops
       nothing.
     - ``top_debug_mix.queue_drain_by_both``, ``tb_regs.tagged_pop``
       (repeated pop), ``tb_regs.sequence_wrap``,
       ``top_jtag_openocd.openocd_50mhz`` (record popped with its tag)
   * - JR-4
     - OpenOCD's default never asserts TRST, and five TMS-high clocks moved
       only the TAP state, so the bridge's busy flag and request kept their
       power-up values, which from X reached ``o_pready`` through the
       register arbiter.
     - medium
     - The chip asserts ``i_trst_n`` at power-on, the synchronized TRST
       clears the tck-side bridge control at once, and Test-Logic-Reset
       clears it too.
     - ``tb_jtag.sticky_tms_recovery``, gate-level
       ``outputs_known_after_reset`` (TRST held with TCK stopped,
       ``make gate``)
   * - JR-5
     - A TRST release through a two-flop synchronizer held the TAP in
       Test-Logic-Reset for two more TCK edges, so an SVF sequence of TRST
       off, one idle clock and an instruction scan ended in Run-Test/Idle
       with the instruction not loaded.
     - low
     - The TAP state and the instruction register take TRST as a plain
       asynchronous reset, released with TMS high. Only the bridge control
       uses the synchronized release.
     - ``tb_jtag.trst_first_edge``, formal ``jtag_tap`` (TAP state and
       instruction against the state table from the first edge after TRST)

Review of the register file and TCAM plan
-----------------------------------------

The plan for march tests of two-port register files and TCAMs was reviewed
before its design work in the same way, with the built-in programs worked
through on small macros, fault by fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - The register file program was March C- in two-port form only. In an
       8-word file whose write decoder also writes word 3 on a write of
       word 2, the read of word 3 in the same cycle returns the old value
       and the next cycle overwrites the stray write, so every element reads
       the expected value and the test passes. An up-coupling fault from
       word i to i + 1 hides the same way.
     - high
     - The built-in register file program is one-port March C- with reads
       on the read port, followed by two-port up(r0,w1) and down(r1,w0),
       12N + 2 operation cycles.
     - ``top_classes.class_sessions`` (write-decoder and up-coupling faults
       found under the built-in program, RTL and model agreeing),
       ``top_classes.class_cycle_counts``, ``tb_march.class_faults``,
       ``test_model_regfile.test_tr1_faults_found_by_the_one_port_part_only``
   * - TR-2
     - A down walk in which the entries up to the current one match returns
       index 0 at every address above 0, so a fault-free TCAM failed the
       built-in program, and that walk showed no encoder output but 0.
     - high
     - The down walk starts with every entry mismatching and at each
       address makes that entry match and then searches, expecting a hit
       there.
     - ``top_classes.tcam_sizes_to_1024``, the long form
       ``top_classes.tcam_sizes_largest`` (``make test-slow``), encoder bits
       stuck in ``top_classes.class_sessions``,
       ``test_model_tcam.test_every_encoder_bit_found_at_every_size``
   * - TR-3
     - The multiple-hit flag is 1 at every address of a walk but the
       highest, and an operation carried one expectation for all addresses,
       so "expected" failed a good TCAM, "not expected" failed it at once,
       and "not checked" never saw the flag stuck at 0.
     - high
     - A search can expect the multiple-hit flag unless the current address
       is the highest.
     - ``top_classes.class_sessions`` (multiple-hit flag stuck at 0 and
       at 1), ``test_model_tcam.test_tr3_one_flag_expectation_for_every_address_fails_a_good_tcam``
   * - TR-4
     - With a checkerboard or stripe background the entries held the
       background or its inverse by address, so more than one entry matched
       each key and the walks returned the wrong index on a fault-free TCAM.
     - high
     - Searches, and the writes that set them up, use solid data whatever
       the background. The background applies to the plane marches only.
     - ``top_classes.class_sessions`` (fault-free TCAMs and TCAM faults
       under each background and program),
       ``test_model_tcam.test_tr4_searches_use_solid_data_whatever_the_background``
   * - TR-5
     - The block could not see the class of a position. The fallback
       schedule ran SRAM March C- on register file and TCAM positions and
       failed a good chip at every fallback boot, and a record that named
       SRAM for a TCAM position marched the data plane and passed a stuck
       match line.
     - high
     - The class of every position is a build parameter, the record names
       no class, each macro runs the elements and built-in program of its
       own class, and an element that the class lacks fails the test before
       it reaches the macro.
     - ``top_classes.element_lacking_class``, ``tb_march.class_lacks_element``,
       TCAM faults that only searches find in ``top_classes.class_sessions``,
       and the long forms ``top_classes.fallback_fault_free_chip`` and
       ``top_classes.fallback_faulty_regfile_and_tcam`` (``make test-slow``)

Review of the scan dump plan
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SD-1
     - A slave that took one beat every 8 cycles stretched a dumping retry
       (N = 16,384, L = 256, k = 10) past its watchdog, so a signature
       failure was recorded as a timeout without detail, the partition was
       marked timed out and its MBIST skipped. A slave that never answered
       did the same and left the dump unit busy until the next cold reset.
     - high
     - Held cycles are not counted by the test watchdog. The dump timeout
       bounds every hold and every wait on the slave, and its expiry
       releases the sequencer, ends the dump as incomplete and raises the
       dump fault. The verdict is fixed at the mismatch, and a unit left
       with unanswered bursts reports later dumps as hung.
     - ``top_dump_faults.slow_slave_held_cycles``,
       ``top_dump_faults.hold_expiry``,
       ``top_dump_faults.slave_never_answers`` (address, data and response
       channels), ``tb_fault.watchdog_pause``, ``tb_dump.hold_timeout``,
       ``tb_dump.slave_wait_timeout``, formal ``dump`` (hold bound)
   * - SD-2
     - A retry dump at the buffer base that an error response ended left the
       previous dump's header in place, describing new data mixed with old,
       and a pointer moved past a dump without a header made the buffer
       impossible to walk.
     - high
     - The region is reserved at the start and the pointer moves past it.
       The header slot is written first with the open status, the region
       length and a sequence number, and the final header overwrites it
       last. The record carries the dump status and sequence bits.
     - ``top_dump_faults.buffer_reused_after_error``,
       ``top_dump_faults.bus_error``, ``top_dump_faults.sixteen_partitions_failing``
       (walked header to header)
   * - SD-3
     - With the FIFO full, the capture request of a launch-on-shift pattern
       still rose, and the launch word sampled on that edge had no room, so
       every later word moved by one strobe while the header said complete.
     - high
     - A launch-on-shift request is held, like a strobe, until the FIFO has
       room for its launch word. A request already up is never held.
     - ``top_dump_content.held_launch_on_shift``,
       ``tb_prpg.held_strobes_and_requests``
   * - SD-4
     - After an abort with bursts still unanswered, the session ended and the
       global reset pulsed while the dump was in flight, so a fabric in the
       global reset domain lost bursts and firmware could reuse a buffer
       still being written.
     - medium
     - The end of every session waits until the dump unit has no burst
       outstanding, for at most the dump timeout.
     - ``top_dump_faults.session_end_after_last_response``,
       ``top_dump_faults.late_response_ends_session_wait``,
       ``top_dump_faults.slave_never_answers``,
       ``test_sched_smoke.scan_dumps``, ``tb_dump.session_end_wait``
   * - SD-5
     - A mismatch found while a capture is in flight is kept over a later
       lock loss, but the plan said that a run ended by lock loss gives no
       failing interval, so whether the retry dumped was undefined.
     - low
     - The trigger is the first run's recorded cause. A dump is taken
       exactly when that cause is mismatch and the retry starts.
     - ``top_dump_faults.lock_loss_after_first_mismatch``,
       ``test_sched_smoke.scan_dumps`` (arms)

Code review
-----------

The landed design was reviewed against its specification. These rows are the
defects that review found, each fixed in the design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - The fuse word CRC check and the spare allocation of ``mbst_bira`` took
       about 4.4 ns and 4.1 ns, so the repair unit missed 400 MHz.
     - high
     - The CRC result is registered before the fuse program state, and the
       allocation enumerates its row candidates over several cycles with
       registered outputs.
     - ``make synth`` (334.6 ps of slack), ``tb_bira_alloc``, ``tb_bira_crc``, ``tb_bira``
   * - CR-2
     - A stuck column fails about half of all March C- reads, and the fault
       CAM took three cycles plus one per failing bit for every failing
       word, so the march slowed by a large factor on exactly the macros
       that need repair.
     - high
     - A failing read that changes nothing in the CAM is taken in one cycle.
       Only a read that writes the CAM holds the fail queue, for a bounded
       number of cycles given in the interface specification.
     - ``test_bira_rate`` (unit figure), ``top_repair_rate`` (top figure)
   * - CR-3
     - When only the oscillator unit waited for the PLL and lock timed out,
       its run ended only by its watchdog.
     - medium
     - A lock timeout ends a trace waiting for the PLL at once as skipped
       with cause lock timeout, and the trim outputs are left unchanged.
     - ``tb_osc.trace_lock_timeout``, ``top_osc_lock``
   * - CR-4
     - ``mbst_top`` carried no assertions, so a violation of a port-level
       invariant inside a passing test went unseen.
     - medium
     - Concurrent assertions at the end of ``mbst_top`` check the scan and
       memory exclusion, on-line scan only with quiesce and clamps, exit
       through reset, and no transfer during reset.
     - every top-level test
   * - CR-5
     - The scheduler's dispatch needed all 35 lock, clock-select and
       quiesce event inputs low at once, so random scan patterns could not
       test it (81.33% stuck-at coverage).
     - medium
     - A quiesce event holds only its partition's entries and a lock event
       only at-speed LBIST, and the slot summaries are registered.
     - ``make fault-coverage``, ``test_sched_smoke``
   * - CR-6
     - A trace that reached its PLL windows while an aborted at-speed LBIST
       still held the PLL after a lock loss or lock timeout kept the clock
       unit blocked, and the trace ended only by its watchdog.
     - medium
     - Only the requesters present at the lock event keep the request
       blocked. A later need gets a new request and lock qualification, or
       ends by the lock-timeout rule.
     - ``tb_clk.osc_need_during_lock_loss_restore``,
       ``tb_clk.osc_need_during_lock_timeout_hold``
   * - CR-7
     - A trace that was between two PLL windows when lock was lost kept the
       PLL need, so the clock unit waited for it during the restore and the
       run ended only by its watchdog.
     - medium
     - A loss of lock ends a trace in its PLL windows at once as failed with
       cause lock loss, without a retry, and the PLL need falls in the next
       cycle.
     - ``tb_osc.trace_lock_loss_in_window``,
       ``tb_osc.trace_lock_loss_between_windows``
   * - CR-8
     - A clock-select acknowledge that was already high when an at-speed
       LBIST needed the switch was waited out with no bound, so the test
       timed out twice and its partition was marked timed out. The same wait
       followed a clock-select timeout while the acknowledge stayed high.
     - medium
     - The select timer also runs while the acknowledge is awaited low, and
       its expiry is a clock-select timeout. After a timeout only the
       requesters present at it are held back.
     - ``top_hang.select_acknowledge_stuck_high``,
       ``tb_clk.select_acknowledge_high_before_request``,
       ``tb_clk.release_timeout_then_acknowledge_high``
   * - CR-9
     - An MBIST without repair that was aborted before any failing read
       reported repair outcome 3 (repair not enabled), as if it had failed.
     - low
     - The fail stream marks a run that had a failing read or a microcode
       parity error, and only such a run reports outcome 3.
     - ``top_hang.aborted_march_without_repair``,
       ``top_hang.aborted_march_without_repair_reduced``
   * - CR-10
     - An abort that reached a march engine during the chain shift closing
       a failed run was dropped, so a quiesce loss was recorded as mismatch
       and a watchdog expiry as fail, and later entries of the group were
       not skipped.
     - medium
     - The engine takes an abort until the run end of a failed run has been
       completed. A passing run stops taking aborts once its run end is
       queued, because fuse program requests can be released from then on.
     - ``top_hang.quiesce_loss_in_second_run_shift``,
       ``top_hang.watchdog_in_second_run_shift``
   * - CR-11
     - An upset of the scheduler's count of result queue reservations in a
       session was detected by parity but never corrected, so a count
       raised by the upset stopped every dispatch and the session did not
       end.
     - medium
     - The count is cleared in the first cycle in which no slot is busy and
       no record waits to be pushed, and the session continues.
     - ``test_sched_smoke.reservation_upset``
   * - CR-12
     - After a capture timeout the partition's capture channel stayed stuck
       until cold reset, yet a retry of the test and later LBIST entries on
       the partition, in the same session or a later one, were still
       started against it.
     - medium
     - A run that ends once its partition's channel is stuck, cause capture
       timeout included, is never retried. The scheduler marks the partition
       until cold reset and skips every later LBIST entry on it with the new
       cause capture stuck (15), without a window request. MBIST of the
       group is not affected.
     - ``top_stuck_channel.stuck_channel_offline``,
       ``top_stuck_channel.stuck_channel_online``,
       ``test_sched_smoke.capture_stuck``
   * - CR-13
     - A fuse word with a valid CRC was loaded whatever its reserved bits and
       spare numbers held, so a spare column past bit 143 took a spare that
       repaired nothing. Of two words for one macro the later one won even
       when it dropped a spare of the earlier one, and the specification
       said nothing of either case.
     - medium
     - A word with a reserved bit set or a valid spare outside the build is
       dropped like one with a bad CRC. Each word is compared with the
       stored word of its macro, and a later word that does not keep every
       valid spare in its slot clears the macro's repair and counts as
       corrupt. The sampling of ``FUSE_CTRL`` and the withdrawal of a
       program request by a core reset are specified.
     - ``top_fuse_words.reserved_bits_with_valid_crc``,
       ``top_fuse_words.spare_column_past_data_width``,
       ``top_fuse_words.spare_row_past_macro_words``,
       ``top_fuse_words.two_words_for_one_macro``,
       ``top_fuse_words.field_repair_second_word``,
       ``top_fuse_words.core_reset_while_program_waits``,
       ``top_fuse_words.fuse_ctrl_around_verifying_run``,
       ``top_fuse.fuse_soft_repair``, ``tb_bira.fuse_load_and_boot_shift``,
       ``tb_bira_narrow.spares_past_the_build``
