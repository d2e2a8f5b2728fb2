Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. Each row gives a failing case they showed, its severity, the fix taken
into the design, and the test or run that covers it. A row whose covering
test does not exist yet says so, and the case is then also listed in
``KNOWN_ISSUES.md``.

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
     - not yet written
   * - DR-2
     - A retried LBIST finished in time but waited behind other completions,
       and its watchdog expired meanwhile, giving two records or a timeout
       for a passing run.
     - high
     - The slot is the only source of a run's end. Expiry is an abort
       request, and the watchdog stops when the slot raises completion.
     - not yet written
   * - DR-3
     - With N not a multiple of 2^k the last patterns were never compared,
       N below 2^k compared nothing, and a signature base near the end read
       other tests' signatures.
     - high
     - The last interval is partial and compared after the final unload.
       The range check requires N of at least 1 and every signature inside
       the RAM.
     - not yet written
   * - DR-4
     - A core reset alone reran the off-line session on partitions that
       carried traffic.
     - high
     - A core reset is a cold restart. Every partition is held in reset from
       its first cycle until the off-line session ends, except while its own
       window is open.
     - not yet written
   * - DR-5
     - The temperature code came after the last measurement, a comparison
       search set only three fine bits, and the tolerance check made 35
       windows.
     - high
     - Temperature is applied after the coarse search, the fine code moves
       by the count error times a programmed reciprocal, and the third
       median is the tolerance check, 30 windows in all.
     - not yet written
   * - DR-6
     - At read latency 3 a four-deep fail queue overflowed on a stuck
       column and fail words were lost.
     - high
     - The fail queue holds at least 12 entries and a read is issued only
       while the free entries exceed the reads in flight.
     - not yet written
   * - DR-7
     - Skips pushed records without a reservation and met a full queue.
     - high
     - A skip passes the same evaluation as a start and takes a
       reservation.
     - not yet written
   * - DR-8
     - An off-line list of more than 64 tests waited forever for a
       reservation before firmware could read results.
     - medium
     - More than 64 off-line tests fail the range check. The queue level
       raises an interrupt for on-line sessions.
     - not yet written
   * - DR-9
     - One signature port for 16 channels with intervals of 12 to 16 cycles
       compared stale signatures.
     - medium
     - An interval must be at least 32 cycles. A compare waits for its
       signature, and an assertion checks that it never has to.
     - not yet written
   * - DR-10
     - Fuse repair in the collars was cleared by the partition's scan and
       resets and never reloaded.
     - high
     - The collar repair registers are outside the scan chains and are
       cleared only by power-on reset, stated as an integration rule.
     - not yet written
   * - DR-11
     - The built-in schedule held an oscillator trace in builds without the
       oscillator unit.
     - low
     - The trace entry is present only with ``OSC_EN``.
     - not yet written
   * - DR-12
     - A counter domain reset looked like a counter wrap.
     - medium
     - Each counter domain sends a running flag, and a window with the flag
       low at either end is invalid.
     - not yet written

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
       partition is in progress.
     - not yet written
   * - SR-2
     - A new repair was sent to the fuses before the second run had verified
       it, so a defective spare could be programmed for good.
     - high
     - A fuse program request is held until the second run passes, dropped
       when it fails or is aborted, and never made for a repair allocated in
       the second run.
     - not yet written
   * - SR-3
     - Trace measures the PLL but only LBIST requested it, so the fallback
       trace failed on a good chip.
     - high
     - The oscillator unit is a second PLL requester, and PLL windows start
       only after lock is qualified.
     - not yet written
   * - SR-4
     - An abort during capture dropped the request early, so a late capture
       corrupted the retry or a partition was released in capture.
     - high
     - An aborted run completes its capture handshake. A handshake that does
       not end within 4,096 cycles is reported and keeps the partition in
       reset.
     - not yet written
   * - SR-5
     - An aborted trim left the oscillator on a trial code.
     - medium
     - Any trim that does not pass, watchdog aborts and invalid windows
       included, returns the trim outputs to the fuse codes.
     - not yet written
