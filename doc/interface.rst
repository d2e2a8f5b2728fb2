Mirach-BIST interface specification
===================================

Mirach-BIST is the self-test subsystem of the switch. It runs an off-line
session from a schedule held in boot flash after every cold reset and, on
command from firmware, an on-line session on one partition or on the clock
unit while the rest of the chip carries traffic. This document gives what is
seen at the ports and registers of ``mbst_top``: the signals and their
timing, the register map, the flash image, the result record, the repair
words and the behaviour at every point where two requests meet. The types
named here are defined in ``rtl/common/mbst_pkg.sv``.

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_PARTITIONS``
     - 16
     - scan partitions (nine port and seven core partitions)
   * - ``NUM_CHAINS``
     - 128
     - scan chains per partition
   * - ``MAX_CHAIN_LENGTH``
     - 512
     - longest chain; the shift count is programmed per test
   * - ``NUM_GROUPS``
     - 16
     - memory groups; group g lies inside partition g
   * - ``GROUP_MACROS``
     - 16
     - collared macros per group
   * - ``NUM_ENGINES``
     - 8
     - march engines
   * - ``MEM_ADDR_WIDTH``, ``MEM_DATA_WIDTH``
     - 12, 144
     - largest macro, 4,096 words of 144 bits
   * - ``MACRO_CLASS``
     - ``{16{32'hA500_0000}}``
     - class of every macro position, 2 bits per position, with position p
       of group g at bits [32g+2p+1:32g+2p] (0 SRAM, 1 two-port register
       file, 2 TCAM, 3 reserved, which fails elaboration)
   * - ``ONLINE_EN``, ``REPAIR_EN``, ``OSC_EN``
     - 1, 1, 1
     - on-line mode, repair logic, oscillator unit
   * - ``FLASH_BASE``
     - 0
     - byte address of the flash image
   * - ``BOOT_WATCHDOG_CYCLES``
     - 2^20
     - fixed bound on fuse load plus boot fetch
   * - ``GLOBAL_RESET_CYCLES``
     - 64
     - width of the global reset request
   * - ``JTAG_IDCODE``
     - 0x14D42001
     - value of the JTAG identification register: [31:28] version,
       [27:12] part number, [11:1] manufacturer code, [0] always 1

The default ``MACRO_CLASS`` places two-port register files at positions
12 and 13 and TCAMs at positions 14 and 15 of every group, and SRAMs at the
other twelve. The class of a position is fixed when the chip is integrated,
and no register or record names it.

The default build has all three options. The reduced build clears
``ONLINE_EN``, ``REPAIR_EN`` and ``OSC_EN``. With an option cleared its
logic is absent, its outputs stay at their idle values, and its registers
stay mapped, read 0 with OKAY and refuse writes with PSLVERR. A flash record
that needs a cleared option fails the range check. Without ``OSC_EN`` the
trim outputs carry the fuse codes, taken from ``i_fuse_trim`` without a
register.

Clock domains and resets
------------------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - core
     - ``i_clk`` (400 MHz)
     - ``i_rst_n``
     - everything except the items below
   * - ref
     - ``i_ref_clk`` (100 MHz PCIe reference)
     - ``i_ref_rst_n``
     - window timer, counter samplers
   * - osc
     - ``i_osc_clk`` (RC oscillator, nominally 25 MHz)
     - ``i_osc_rst_n``
     - oscillator counter
   * - pll
     - ``i_pll_obs_clk`` (at most 400 MHz)
     - ``i_pll_obs_rst_n``
     - PLL observation counter
   * - tck
     - ``i_tck`` (JTAG, at most 50 MHz)
     - ``i_trst_n``
     - TAP controller, JTAG data registers, tck half of the debug bridge

Every reset except ``i_trst_n`` is active low and synchronous to its own
clock. The chip's reset controller delivers each one already synchronized.
``i_trst_n`` is asserted asynchronously, because TCK is stopped while no
debugger is attached and the TAP must still reach Test-Logic-Reset. The chip
must assert it at power-on, because a debugger that has no TRST line never
drives it (see Debug access). All APB, AXI, fuse,
partition and memory-group ports are synchronous to ``i_clk``. The inputs
``i_quiesce_ack``, ``i_cap_done``, ``i_pll_lock`` and ``i_clk_sel_ack`` are
asynchronous and pass through a two-flop synchronizer, so a change is seen
by the controller two or three cycles later. A change first sampled at the
rising edge of ``i_clk`` that ends cycle t is seen in cycle t + 2.

``i_rst_n`` is the cold reset. From its first cycle it ends every test
without a record, empties the result queue, drops quiesce requests, scan
enables, capture requests, clamps and collar strobes, and asserts every
``o_part_rst_req``. The partition reset requests stay asserted through the
fuse load, the boot fetch and the off-line session, except for a partition
whose test window is open, and all are released when the off-line session
ends (at once in bypass). A warm restart is not offered, because the state
of a partition caught in a test cannot be recovered. From the cycle after
the first cycle in which ``i_rst_n`` is low, no port accepts a transfer:
``o_pready``, ``o_arvalid``, ``o_rready``, ``o_awvalid``, ``o_wvalid``,
``o_bready``, ``o_fuse_ready``, ``o_mem_en``, ``o_shift`` and
``o_rep_shift`` stay low. ``o_rready`` and ``o_bready`` are high from the
first cycle after reset ends.

A ref, osc or pll reset alone affects the oscillator unit only. Each counter
domain sends a running flag, set after its own reset ends, to the ref domain.
A window during which the ref reset or the reset of the domain it counts is
applied, or whose running flag is low at either end, is reported to the core
as an invalid window, never as a count. A measurement requested in the first
cycle after such a reset ends is taken normally once the ref domain is out
of reset.

Ports
-----

APB4 completer
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - byte address, word aligned
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - write and read data
   * - ``i_pstrb``
     - in
     - 4
     - byte strobes; a write must have all four set
   * - ``i_pprot``
     - in
     - 3
     - ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - completion and error

An access completes with one wait state: ``o_pready`` is low in the first
cycle of the access phase and high in the second, with ``o_prdata`` and
``o_pslverr`` valid in that cycle. When the register block takes a debug
access in the first cycle of the APB access phase, the APB access completes
with two wait states instead (see Debug access). Never more than two. A write takes effect at
the end of the cycle in which ``o_pready`` is high. Reads have no side
effects. An unmapped or unaligned address returns PSLVERR and read data 0.
An access whose setup phase falls in the last cycle of a core reset is
answered normally.

AXI4 manager
~~~~~~~~~~~~

The read channels carry the boot fetch and nothing else. The write channels
carry the scan dumps (section Scan dumps).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_arvalid``, ``i_arready``
     - out, in
     - 1
     - address handshake
   * - ``o_arid``
     - out
     - 4
     - always 0
   * - ``o_araddr``
     - out
     - 32
     - byte address, 8-byte aligned
   * - ``o_arlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``o_arsize``, ``o_arburst``
     - out
     - 3, 2
     - always 3 (8 bytes) and INCR
   * - ``o_arlock``, ``o_arcache``, ``o_arprot``
     - out
     - 1, 4, 3
     - always 0
   * - ``i_rvalid``, ``o_rready``
     - in, out
     - 1
     - read data handshake; ``o_rready`` is held high
   * - ``i_rid``, ``i_rdata``, ``i_rresp``, ``i_rlast``
     - in
     - 4, 64, 2, 1
     - read data, response and last beat

Bursts never cross a 4 KB boundary. Any RRESP other than OKAY, or an RLAST
missing on the last beat or set on an earlier one, is an AXI error.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_awvalid``, ``i_awready``
     - out, in
     - 1
     - write address handshake
   * - ``o_awid``
     - out
     - 4
     - always 0
   * - ``o_awaddr``
     - out
     - 32
     - byte address, aligned to the burst's own size
   * - ``o_awlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``o_awsize``, ``o_awburst``
     - out
     - 3, 2
     - always 3 (8 bytes) and INCR
   * - ``o_awlock``, ``o_awcache``, ``o_awprot``
     - out
     - 1, 4, 3
     - always 0
   * - ``o_wvalid``, ``i_wready``
     - out, in
     - 1
     - write data handshake
   * - ``o_wdata``, ``o_wstrb``, ``o_wlast``
     - out
     - 64, 8, 1
     - write data, strobes (always all set) and last beat
   * - ``i_bvalid``, ``o_bready``
     - in, out
     - 1
     - write response handshake; ``o_bready`` is held high
   * - ``i_bid``, ``i_bresp``
     - in
     - 4, 2
     - response ID (not checked) and response

A write burst has 1 to 16 beats and starts at an address that is a multiple
of its own length in bytes rounded up to a power of two, so it never
crosses a 4 KB boundary. The beats of a burst are sent in address order,
bursts are sent in the order of their addresses, and WLAST marks the last
beat of each. At most four bursts are outstanding. Any BRESP other than
OKAY is an AXI error. A response that arrives while no burst is outstanding
breaks the protocol and is not handled.

The AXI port is reset by ``i_rst_n``. Integration rule: the interconnect's
port on this manager must be reset together with it, as AXI requires of both
ends of a link, because bursts in flight at a core reset are abandoned.

Scan partitions
~~~~~~~~~~~~~~~

Each signal below is one bit per partition p, and ``o_scan_in`` and
``i_scan_out`` carry one bit per chain c at index ``[p][c]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``o_scan_in[p][c]``
     - out
     - scan-in bit of chain c, valid with ``o_shift[p]`` and as the launch
       word of a launch-on-shift request
   * - ``i_scan_out[p][c]``
     - in
     - last flop of chain c, sampled in a cycle with ``o_shift[p]`` high
   * - ``o_scan_en[p]``
     - out
     - scan enable, high during shift, low around capture and outside tests
   * - ``o_shift[p]``
     - out
     - shift strobe, one cycle wide, at most one every four cycles; the
       partition shifts all chains once at the end of each strobe cycle
   * - ``o_cap_req[p]``
     - out
     - capture request
   * - ``o_cap_mask[p][3:0]``, ``o_cap_los[p]``
     - out
     - pulse mask and launch-on-shift of the request, held with
       ``o_cap_req[p]`` and 0 while it is low
   * - ``i_cap_done[p]``
     - in, async
     - capture done from the partition's clock controller
   * - ``o_clamp[p]``
     - out
     - isolation clamps
   * - ``o_quiesce_req[p]``, ``i_quiesce_ack[p]``
     - out, in async
     - quiesce handshake of on-line tests
   * - ``o_part_rst_req[p]``
     - out
     - partition reset request, high = held in reset

Memory groups
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_mem_test[g]``
     - out
     - 1
     - collars of group g in test mode
   * - ``o_mem_en[g]``, ``o_mem_we[g]``
     - out
     - 1
     - access strobe, write
   * - ``o_mem_sel[g]``
     - out
     - 4
     - macro within the group
   * - ``o_mem_addr[g]``
     - out
     - 12
     - word address
   * - ``o_mem_wdata[g]``
     - out
     - 144
     - write data
   * - ``i_mem_rdata[g]``
     - in
     - 144
     - read data of the selected macro
   * - ``o_mem_rd[g]``
     - out
     - 1
     - read strobe of a register file's read port
   * - ``o_mem_rd_addr[g]``
     - out
     - 12
     - read port address
   * - ``o_mem_plane[g]``
     - out
     - 1
     - TCAM plane of an access: 0 data, 1 mask
   * - ``o_mem_search[g]``
     - out
     - 1
     - TCAM search strobe, key on ``o_mem_wdata[g]``
   * - ``i_mem_hit[g]``, ``i_mem_multi_hit[g]``
     - in
     - 1
     - search result of the selected TCAM (at least one entry matched, and
       more than one matched)
   * - ``i_mem_hit_index[g]``
     - in
     - 12
     - lowest matching entry
   * - ``o_rep_shift[g]``, ``o_rep_data[g]``, ``o_rep_update[g]``
     - out
     - 1
     - soft-repair chain strobe, data and update

A read strobe in cycle t, on ``o_mem_en`` with ``o_mem_we`` low or on
``o_mem_rd``, returns its data on ``i_mem_rdata[g]`` in cycle t + L, where L
(1 to 3) is the read latency programmed in the test record. The collar ring
must keep that latency exactly. ``o_mem_test[g]`` rises at least one cycle
before the first strobe of a test on group g and falls only after the last
read data or search result of that test has returned.

Each class uses the group bus in its own way. ``o_mem_sel[g]`` selects the
macro for every strobe.

.. list-table::
   :header-rows: 1

   * - Class
     - Write
     - Read
     - Search
   * - SRAM
     - ``o_mem_en`` and ``o_mem_we``
     - ``o_mem_en`` with ``o_mem_we`` low
     - never
   * - register file
     - ``o_mem_en`` and ``o_mem_we`` (write port)
     - ``o_mem_rd`` with ``o_mem_rd_addr`` (read port)
     - never
   * - TCAM
     - ``o_mem_en`` and ``o_mem_we``, plane on ``o_mem_plane``
     - ``o_mem_en`` with ``o_mem_we`` low, plane on ``o_mem_plane``
     - ``o_mem_search``

``o_mem_en`` is never high with ``o_mem_we`` low on a register file
position, ``o_mem_rd`` is high only on a register file position, and
``o_mem_plane`` and ``o_mem_search`` are high only on a TCAM position.
``o_mem_plane`` is low except with ``o_mem_en``. A register file can take a
write and a read in the same cycle. Every other combination issues at most
one strobe per cycle. A search strobe in cycle t returns its result on
``i_mem_hit``, ``i_mem_multi_hit`` and ``i_mem_hit_index`` in cycle t + L,
as read data. Those inputs are sampled only in that cycle.
``i_mem_hit_index`` is compared only with ``i_mem_hit`` high, and a failing
search records its value in either case. What a macro drives on the index
after a miss is not specified, so the record of a failing search that
missed carries whatever the macro gave (the testbench macros drive 0). ``o_mem_addr`` and
``o_mem_rd_addr`` are meaningful only with their strobes.

A TCAM entry holds a data word and a mask word. Mask bit b set to 1 makes
bit b of the entry a don't care, and 0 makes it a care bit. An entry matches
a key when every bit below the data width is either a don't care or equal
to the key bit. The result names the lowest matching entry, ``i_mem_hit``
is high when at least one entry matches, and ``i_mem_multi_hit`` when two
or more do. A TCAM tested with a address bits has 2^a entries, and the test
record's data width is its key width.

The engine never issues a read and a write of the same register file word
in one cycle. The collar ring and the macros must keep the following rules,
because the engine relies on them.

- A read issued in the same cycle as a write of another word returns the
  contents that the read word had before the write.
- A read or search issued in any cycle after a write sees the write.

Clocks and trim
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``o_pll_req``, ``i_pll_lock``
     - out, in async
     - PLL request and lock
   * - ``o_clk_sel_req``, ``i_clk_sel_ack``
     - out, in async
     - move the partitions' capture clocks to the PLL, and acknowledge
   * - ``o_trim_coarse``, ``o_trim_fine``, ``o_trim_temp``
     - out
     - oscillator trim codes, 5, 7 and 4 bits

Fuses and faults
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_fuse_valid``, ``o_fuse_ready``, ``i_fuse_data``
     - in, out, in
     - 1, 1, 128
     - repair words from the fuse controller
   * - ``i_fuse_done``
     - in
     - 1
     - the fuse controller has no more words
   * - ``i_fuse_trim``
     - in
     - 16
     - trim codes from fuse, ``{temp, fine, coarse}``, stable after reset
   * - ``o_fuse_prog_valid``, ``i_fuse_prog_ready``, ``o_fuse_prog_data``
     - out, in, out
     - 1, 1, 128
     - fuse program requests
   * - ``o_fault_rec``, ``o_fault_unrec``
     - out
     - 1
     - recoverable and unrecoverable fault lines (levels)
   * - ``o_irq``
     - out
     - 1
     - interrupt (level)
   * - ``o_global_rst_req``
     - out
     - 1
     - global reset request after the off-line session

JTAG
~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_tck``
     - in
     - test clock, at most 50 MHz, may be stopped at either level
   * - ``i_tms``, ``i_tdi``
     - in
     - test mode select and test data in, sampled at the rising edge of TCK
   * - ``i_trst_n``
     - in async
     - test reset, asserted asynchronously, must be asserted at power-on
   * - ``o_tdo``, ``o_tdo_en``
     - out
     - test data out and its output enable, changed at the falling edge of TCK
   * - ``i_dbg_en``
     - in async
     - debug access enable from the chip's life-cycle control (level)

Handshakes
----------

Capture
~~~~~~~

A capture is a four-phase handshake with the partition's clock controller.
The controller raises ``o_cap_req[p]`` with ``o_cap_mask[p]`` and
``o_cap_los[p]`` and keeps all three until ``i_cap_done[p]`` is seen high.
It then drops ``o_cap_req[p]`` and waits until ``i_cap_done[p]`` is seen
low before it can raise the next request, so a late capture-done is never
counted twice. The mask is never 0. A test that is aborted while its
capture request is up still completes the handshake (or reaches the stuck
state) before the test ends, the partition is released or a retry starts.

A handshake that has not ended after 4,096 cycles marks the channel stuck.
The channel counts as stuck from the next cycle, which is the cycle before
the capture-timeout fault sets its sticky bit, and a request that is still
up is dropped in that cycle. The fault is raised once. The test ends as
failed with cause capture timeout and is not retried. A stuck channel stays
stuck until the next cold reset, and until then no capture request and no
scan strobe reaches the partition again. Later LBIST entries of the
partition are skipped as given under Execution slots, and the partition is
kept in reset with its clamps on as given under Quiesce. These rules are
the same for both launch modes.

Bit i of the mask asks for a capture pulse in cycle i of the capture
window, counted in cycles of the partition's capture clock (the PLL clock
for an at-speed test). The clock controller raises capture-done after the
last pulse of the mask.

A launch-on-capture request (``o_cap_los[p]`` low) is made with scan
enable low. ``o_scan_en[p]`` falls at least one cycle before
``o_cap_req[p]`` rises and stays low through the cycle in which capture-done
is seen low. The window starts at an edge that the clock controller chooses,
and the first pulse of the mask launches the transition that the later
pulses capture.

A launch-on-shift request (``o_cap_los[p]`` high) asks the clock
controller for one launch shift followed by the masked pulses.

1. The launch word, the scan-in word of the pattern's last shift, is on
   ``o_scan_in[p]`` from at least one cycle before ``o_cap_req[p]`` rises
   and is held until capture-done has been seen high.
2. ``o_scan_en[p]`` stays high through the whole request, and no
   ``o_shift[p]`` strobe is given from the pattern's last strobe until
   capture-done has been seen low.
3. The response bit that the launch shift moves out of each chain is
   sampled from ``i_scan_out[p]`` on the edge that raises ``o_cap_req[p]``.
   The chains have been still since the last strobe, and no launch can
   have happened before that edge.
4. The clock controller, after it sees the request, gives one shift pulse
   to every chain with its own scan enable high, so the chains shift in
   ``o_scan_in[p]``. It then drops its own scan enable through its own
   pipeline and gives the pulses of the mask, with cycle 0 of the window
   the capture-clock cycle right after the launch shift.

The scan enable of an at-speed launch-on-shift pattern therefore belongs to
the clock controller, because ``o_scan_en[p]`` does not settle within one
cycle of the capture clock. The capture clock is asynchronous to the
controller and can be faster, so the launch shift can come less than one
controller cycle after the request rises. A pulse of the mask is at speed
when it follows the previous edge of the window (the launch shift or the
previous pulse) by exactly one capture-clock cycle, so a mask with a gap
(``0101``) gives its later pulse two cycles and does not see a transition
that is slow by less than one cycle.

PLL and clock select
~~~~~~~~~~~~~~~~~~~~

``o_pll_req`` rises when the first at-speed LBIST starts or when the
oscillator unit needs the PLL counter, and falls when neither needs it. The
lock counts as qualified after 1,024 consecutive cycles of the synchronized
``i_pll_lock`` high, and any low cycle restarts the count. If lock does not
qualify within the lock timeout (``CLOCK_CFG`` register, units of 1,024
cycles) the lock-timeout fault is raised, every running at-speed LBIST ends
as skipped, a trace that waits for its PLL windows ends as described under
Oscillator trace, and the request is dropped.

After qualification and while an at-speed LBIST runs, ``o_clk_sel_req``
rises and the controller waits for the synchronized ``i_clk_sel_ack``
within the clock-select timeout (cycles). No at-speed capture is requested
before the acknowledge. A clock-select timeout raises its fault and ends the
running at-speed tests as failed. When the last requester lets go,
``o_clk_sel_req`` falls, the controller waits for the acknowledge to fall,
and ``o_pll_req`` falls.

``o_clk_sel_req`` rises only while the acknowledge is low. An acknowledge
that is still high when an at-speed LBIST needs the clock select, or that
does not fall after the request falls, raises a clock-select timeout once
the clock-select timeout has passed, and the running at-speed tests end as
failed (cause clock-select timeout).

A low synchronized lock at any time after qualification, including the
cycle right after the clock-select acknowledge, is a loss of lock. It
raises the lock-loss fault, aborts every running at-speed LBIST (status
fail, cause lock loss), ends a trace that holds the PLL need as described
under Oscillator trace, and runs the restore handshake (``o_clk_sel_req``
falls, the acknowledge is awaited low, ``o_pll_req`` falls).

After a lock timeout, or after the restore handshake of a loss of lock,
``o_pll_req`` stays low until every requester that held it in the cycle of
the event has let go. These are the at-speed LBISTs running at that time and
the oscillator unit if it needed the PLL then. The oscillator unit lets go
in the cycle after the event reaches it. A need raised after the event
does not prolong the wait, so a trace that reaches its PLL windows while an
aborted LBIST finishes its capture handshake waits only for that LBIST. Once
the requesters of the event have let go, a need that is still present raises
``o_pll_req`` again, and lock is qualified afresh under a new lock timeout.

Quiesce
~~~~~~~

In an on-line session the window of partition p opens as follows.
``o_quiesce_req[p]`` rises. The window opens once the synchronized
``i_quiesce_ack[p]`` has been high for the debounce count of consecutive
cycles (``QUIESCE_CFG``), and any low cycle restarts the count. If that
does not happen within the quiesce timeout (units of 1,024 cycles), the
quiesce-timeout fault is raised, ``o_quiesce_req[p]`` falls, and the
session's entries on p end as skipped. Once the acknowledge is qualified,
``o_clamp[p]`` rises and the window is open. With a debounce count D, the
clamp rises D + 2 cycles after the first cycle in which
``i_quiesce_ack[p]`` is high at a rising edge of ``i_clk`` and stays high,
the two cycles being the synchronizer. Without a qualified acknowledge,
``o_quiesce_req[p]`` stays high for T times 1,024 plus 1 cycles, T being the
quiesce timeout. An acknowledge qualified in the last of them still opens
the window. Otherwise the request falls and the fault is raised. An acknowledge that falls
while the window is open aborts the test running on p (status fail, cause
quiesce loss), raises the quiesce-loss fault, skips the remaining entries
on p, and closes the window as soon as no run on p is in progress. Closing
asserts ``o_part_rst_req[p]``, drops ``o_clamp[p]``, releases the reset and
drops ``o_quiesce_req[p]``, one step per cycle.

In the off-line session every partition is already in reset. Opening raises
``o_clamp[p]`` and releases ``o_part_rst_req[p]`` in the next cycle. The
window stays open until the session ends, when the reset is asserted again
and the clamps fall in the next cycle. After the session every partition is released together.

A timeout of 0 expires at once. A debounce count of 0 acts as 1, so the
window opens after the first cycle in which the synchronized acknowledge is
high. A
partition whose capture channel is stuck stays in reset with its clamps on
until the next cold reset. If it was on-line its quiesce request stays up.
A later on-line window request for it ends at once with the quiesce-timeout
fault, whether the channel stuck in an off-line or an on-line session, so
the scheduler never waits for a window that cannot open.

A window never closes while a run on its partition is in progress. This
covers a capture handshake that must finish and a soft-repair chain shift,
which is never interrupted, so a partition is never returned to traffic with
a half-loaded repair chain.

Fuse load and program requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fuse words are taken on ``i_fuse_valid`` and ``o_fuse_ready`` both high,
one at a time. ``o_fuse_ready`` is low for the 6 cycles after a word is
taken, while the word is checked and compared with the word already stored
for its macro, or for 2 cycles when the word fails its own checks (section
Repair word). The load ends at the first cycle with ``i_fuse_done`` high and
``i_fuse_valid`` low, or at a boot watchdog expiry, after which
``o_fuse_ready`` stays low. A word taken before the end is still checked and
stored, and the load is done (``FUSE_STATUS``) once it is. In the reduced
build ``o_fuse_ready`` stays low and the load is complete at once.

A fuse program request is held on ``o_fuse_prog_valid`` with
``o_fuse_prog_data`` until ``i_fuse_prog_ready``. It is taken at a rising
edge of ``i_clk`` with both high. Requests are released when the repair
logic takes the end of a passing verifying run (section Repair), and
``FUSE_CTRL`` is read at that moment only, once for each test. The enable in
effect is the value of the last ``FUSE_CTRL`` write whose ``o_pready`` cycle
came before that moment. The moment lies after the last read of the
verifying run and before the test's record is pushed, so a write made before
the verifying run ends, in the first run included, decides the test, and a
write made after the record is in the result queue issues no request for it.
Clearing the enable does not withdraw requests already released, and those
are all sent, with one exception. A released request that has not reached
the port is withdrawn when a later test allocates a new repair for the same
macro, because the repair RAM keeps one word per macro and the new word
holds the earlier spares too. The new word is requested when its own
verifying run passes, so when that run fails the macro gets no request until
a later test finds the fault again.

A core reset withdraws every request. ``o_fuse_prog_valid`` falls at the
first rising edge of ``i_clk`` with ``i_rst_n`` low, whether or not
``i_fuse_prog_ready`` came, and released requests that were not yet on the
port are lost too. A request taken at that first edge was transferred. The
fuse controller must accept a valid that falls without a ready and must not
program any part of such a request. The repair RAM is cleared by the reset,
so the next boot loads only the words the fuse controller holds. The macro
then comes up with its earlier fuse repair, and its new repair is allocated
and requested again only when a later test finds the fault again, with
programming enabled when that test's verifying run ends.

Soft-repair chain
~~~~~~~~~~~~~~~~~

The chain of group g is one 992-bit shift register made of the 62-bit
repair registers of its 16 collars, ``{macro 15, ..., macro 0}``. Each
``o_rep_shift[g]`` strobe moves every bit down by one and enters
``o_rep_data[g]`` at bit 991. The controller sends bit 0 of
``{repair[15], ..., repair[0]}`` first, so after 992 strobes every collar
holds its own word. The following ``o_rep_update[g]`` pulse copies the
shift register into the collars' active repair registers. Integration rule:
the collars' repair registers lie outside every scan chain and are cleared
only by power-on reset, never by a partition reset or the global reset.

A collar applies its active repair word to reads and writes of its macro in
test and in mission mode: a row covered by a valid spare row, and a data bit
covered by a valid spare column, are stored in spare cells instead.

Execution and results
---------------------

Sessions
~~~~~~~~

After ``i_rst_n`` the fuse load and the boot fetch run together, and the
soft-repair chains are loaded once the fuse load ends. The off-line session
starts when all three are done, unless the flash header selected bypass.
Bypass also waits for the repair chains to be loaded before the partitions
are released, and raises the session-done event. The off-line session runs
every stored entry marked off-line, in list order. When it ends, every
partition is released from reset, the global reset request pulses for
``GLOBAL_RESET_CYCLES`` if a tested partition's policy asks for it, and the
session-done event is raised. A partition counts as tested when an LBIST or
MBIST entry of it started in the session, and as failed when the record of
such an entry has status fail or timeout. The end of every session, off-line
or on-line, first waits until the dump unit has no write burst outstanding,
for at most ``DUMP_TIMEOUT`` cycles (section Scan dumps), so that neither
firmware nor a reset of the fabric meets a dump still in flight. The
controller is not reset by the global reset, so the results stay in the
queue.

Once the off-line session has ended, firmware can start an on-line session
through ``SESSION_CTRL`` for one partition (target 0 to 15) or for the clock
unit (target 16). It runs every stored entry marked on-line with that target
(LBIST of the partition or MBIST of its group, or the trim and trace
entries for the clock unit), in list order, and no other entry. Bypass
skips the off-line session only.

Execution slots
~~~~~~~~~~~~~~~

Each test runs on one slot: the LBIST slot of its partition, one of eight
march engines, or the oscillator unit. The scheduler keeps the four oldest
undispatched entries in a window and dispatches the oldest one that is
eligible. An entry is eligible when its slot is free, no other test runs on
its partition (LBIST of partition p and MBIST of group p exclude each
other), the running weights plus its weight fit within ``BUDGET``, its
partition's window is open, and a result-queue slot can be reserved.
Every entry counts the dispatches of younger entries ahead of it, and once
that count reaches four no younger entry is dispatched before it. At most
one entry is dispatched every second cycle. A march test takes the
lowest-numbered free engine.

An entry is dispatched as a skip, without a slot, when its target timed out
earlier in the session, it is an LBIST of a partition whose capture channel
is stuck, its partition had a quiesce timeout or loss, or its weight alone
exceeds the budget, in which case it waits until no slot is busy. A skip
takes a reservation like a start.

A test whose first run fails or times out runs once more when its record
asks for a retry, and a march test also when its first run allocated a new
repair. Aborts by lock loss, quiesce loss, lock timeout or clock-select
timeout are not retried. A test that times out on its last run marks its
partition, or the oscillator unit, as timed out, and every later entry of
the session for that target ends as skipped.

An LBIST whose run ends after its partition's capture channel has stuck is
never retried, whatever its record asks and whichever run it was. A run
that ends with cause capture timeout is always such a run, and its record
is fail with cause capture timeout, the runs started and LBIST detail 0
apart from the dump bits. A
run that found a mismatch while its last capture was in flight also ends
this way when that capture then times out, and its record keeps status
fail, cause mismatch and the run's detail.

The partition of a stuck channel stays marked until the next cold reset,
in every later session. Every LBIST entry of the partition dispatched while
it is marked is a skip with cause capture stuck, runs 0 and detail 0,
raises no fault and asks for no window. The entries of the partition's
memory group are not affected by the mark, because the collars do not use
the clock controller. In the session in which the channel stuck, the
window stays open until the session ends, so an MBIST of the group runs and
is recorded as usual. In a later on-line session the window cannot open
(see Quiesce).

When one entry meets several reasons to be skipped, the record names the
first of: schedule parity error (cause none), target timed out, capture
stuck, quiesce timeout or loss, over budget. When several abort requests
reach a slot in the same cycle, the cause recorded is the first of: quiesce
loss, lock loss, clock-select timeout, lock timeout, watchdog. A slot that
reports its own pass or fail in the cycle of an abort (for an LBIST, cycle A
of section LBIST) keeps its own status.

A quiesce timeout or loss holds the entries of its partition, a stuck
capture channel holds the LBIST entries of its partition, and a lock loss,
lock timeout or clock-select timeout holds the at-speed LBIST entries. The
event of a stuck channel is the cycle in which it becomes stuck. A held
entry is not dispatched in the cycle of the event or in the cycle after it.
Nothing is dispatched in a cycle where the oldest eligible entry is held,
and entries that the event does not hold can be dispatched in the cycle of
the event. After a lock loss, lock timeout or clock-select timeout, no
at-speed LBIST is started until the records of every at-speed LBIST that
the event aborted have been pushed, because the PLL request must fall
before it can rise again. Younger entries of other kinds can be dispatched
meanwhile, within the limit of four pass-overs.

A retry that cannot start ends the entry with one run, and its record
carries the detail of the first run. This happens when the descriptor reads
back with bad parity, and the record then keeps the first run's status and
cause. It also happens when the partition loses quiesce after the first run
has completed, and the record is then fail with cause quiesce loss. A
quiesce loss during the soft-repair chain shift that ends a march run with
a new repair is one such case. Whether the loss reaches the scheduler
before or after that run completes, the record names the first failing read
of the run that allocated the repair, and the verifying run is not started.

Every test watchdog starts when its run starts, is restarted for a retry,
and expires ``watchdog`` times 1,024 cycles later unless the run has
completed. A held cycle of the run's sequencer (section Scan dumps) is not
counted. The watchdog stops when the slot reports completion, so a run
that finished in time and waits for the scheduler is never timed out.

Result record
~~~~~~~~~~~~~

Every dispatched entry, started or skipped, yields exactly one 128-bit
record in the result queue.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 6:0
     - entry
     - schedule index
   * - 8:7
     - kind
     - 0 LBIST, 1 MBIST, 2 trim, 3 trace
   * - 12:9
     - target
     - partition or group, 0 for the oscillator kinds
   * - 15:13
     - status
     - 0 pass, 1 retried, 2 fail, 3 timeout, 4 skipped
   * - 17:16
     - runs
     - runs started, 0 to 2
   * - 21:18
     - cause, bits 3 to 0
     - see the cause table
   * - 22
     - online
     - the record belongs to an on-line session
   * - 23
     - cause, bit 4
     - see the cause table
   * - 31:24
     - reserved
     - 0
   * - 127:32
     - detail
     - kind-specific, from the last run started, 0 for a skip without a run

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - pass
     - passed on the first run
   * - retried
     - failed or timed out once and passed on the second run
   * - fail
     - failed on its last run, or aborted by lock loss, quiesce loss or
       clock-select timeout
   * - timeout
     - its watchdog expired on its last run
   * - skipped
     - not run (prior timeout of its target, stuck capture channel,
       quiesce timeout or loss, over budget, schedule parity error) or
       ended by a lock timeout

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - Cause
     - Name
   * - 0
     - none
     - 8
     - over budget
   * - 1
     - mismatch
     - 9
     - unrepairable
   * - 2
     - watchdog
     - 10
     - out of tolerance
   * - 3
     - lock loss
     - 11
     - invalid window
   * - 4
     - lock timeout
     - 12
     - trace limit
   * - 5
     - quiesce timeout
     - 13
     - clock-select timeout
   * - 6
     - quiesce loss
     - 14
     - capture timeout
   * - 7
     - target timed out
     - 15
     - capture stuck
   * - 16
     - class lacks element
     -
     -

Causes 17 to 31 are not used.

Detail, bits relative to bit 32 of the record:

.. list-table::
   :header-rows: 1

   * - Kind
     - Bits
     - Field
   * - LBIST
     - 63:0
     - MISR value at the failing compare, or the final MISR
   * - LBIST
     - 87:64
     - first failing interval, or the number of intervals on a pass
   * - LBIST
     - 90:88, 95:91
     - dump status and bits 4:0 of the dump sequence number (section Scan
       dumps), 0 for a run that took no dump
   * - MBIST
     - 3:0, 15:4
     - first failing macro and address
   * - MBIST
     - 23:16, 31:24
     - lowest failing bit and number of failing bits of that word
   * - MBIST
     - 33:32, 34
     - repair outcome, CAM overflow
   * - MBIST
     - 35
     - the first failure is a search
   * - MBIST, search
     - 15:4
     - searched address, or key bit of a bit walk
   * - MBIST, search
     - 16, 17, 29:18
     - returned hit, multiple hit and index
   * - trim, trace
     - 4:0, 11:5, 15:12
     - final coarse, fine and temperature codes
   * - trim, trace
     - 35:16, 43:36
     - final median count and windows used (saturates at 255)

The MBIST detail names the first failure of the last run. A failing
search sets bit 35 and leaves bits 31:30 at 0, and its index is the one the
macro returned, also on a miss. For cause 16 without an earlier failure the
detail names the macro and every other failure field is 0.

The MBIST repair outcome is 2 (unrepairable) when a macro of the last run
could not be repaired, otherwise 1 (repaired) when either run allocated a
new repair, otherwise 3 when the run failed with repair not enabled in the
record or not built, or with a failure that repair does not cover (a failing
read or search of a register file or TCAM, or cause 16), and otherwise 0
(none). Apart from quiesce loss, cause 16 and the cause mismatch of a
microcode parity error, a failing MBIST record has cause unrepairable (9)
when its repair outcome is 2, and cause mismatch (1) otherwise.

Completions meeting
~~~~~~~~~~~~~~~~~~~

Any number of slots can complete in the same cycle. The scheduler takes one
completion per cycle in round-robin order and the others wait without loss,
with their watchdogs stopped. A push and a pop of the result queue in the
same cycle both take effect. The off-line session holds at most 64 tests and
starts with an empty queue, so it never waits for a reservation. An on-line
session waits while no reservation is free and resumes when firmware pops a
record. A write to ``BUDGET``, ``QUIESCE_CFG`` or ``CLOCK_CFG`` while a
session runs returns PSLVERR, so a budget change can never leave running
weights above it.

Registers
---------

All registers are 32 bits wide. "Lock" marks a register whose writes
return PSLVERR and change nothing while the block is locked. "Idle" marks
one whose writes also return PSLVERR while a session runs or boot has not
finished. A write to a read-only register returns PSLVERR and changes
nothing. A write with ``i_pstrb`` other than ``4'hF`` to a writable
register returns PSLVERR and changes nothing. Bits outside a register's
fields are ignored on write, unless a rule below refuses the write, and
read as 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D420100
     - identification
   * - 0x004
     - KEY
     - WO
     - 
     - unlock key sequence
   * - 0x008
     - LOCK
     - RW
     - 1
     - [0] locked; writing 1 locks again, also while locked, and writing 0
       changes nothing
   * - 0x00C
     - BOOT_STATUS
     - RO
     - 0
     - [0] done, [1] flash schedule valid, [2] fallback, [3] bypass,
       [7:4] cause, [15:8] failing record or seed block, [23:16] entries
   * - 0x010
     - SESSION_STATUS
     - RO
     - 0
     - [2:0] state, [8:4] on-line target
   * - 0x014
     - SESSION_CTRL
     - WO, lock, idle
     -
     - [4:0] target, [8] start
   * - 0x018
     - BUDGET
     - RW, lock, idle
     - 0xFFF
     - [11:0] power budget
   * - 0x01C
     - RESET_POLICY
     - RO
     - 0
     - 2 bits per partition (0 none, 1 always, 2 on fail), from the header
   * - 0x020
     - FAULT_STATUS
     - W1C, lock
     - 0
     - [17:0] sticky sources, [30] injected recoverable, [31] injected
       unrecoverable
   * - 0x024
     - FAULT_CLASS0
     - RW, lock
     - see below
     - class of sources 0 to 15, 2 bits each
   * - 0x028
     - FAULT_CLASS1
     - RW, lock
     - 0x5
     - [1:0] class of source 16, [3:2] class of source 17
   * - 0x02C
     - FAULT_IRQ_EN
     - RW, lock
     - 0
     - [17:0] per source, [29] session done, [30] result queue level
   * - 0x030
     - FAULT_INJECT
     - WO, lock
     -
     - [0] set injected recoverable, [1] set injected unrecoverable
   * - 0x034
     - EVENT_STATUS
     - W1C, lock
     - 0
     - [0] session done
   * - 0x038
     - RQ_STATUS
     - RO
     - 0x100
     - [6:0] level, [8] empty, [9] full, [23:16] head sequence number
   * - 0x03C
     - RQ_THRESHOLD
     - RW, lock
     - 0
     - [6:0] level at which the queue alert rises, 0 disables it
   * - 0x040 to 0x04C
     - RQ_DATA0 to RQ_DATA3
     - RO
     - 0
     - head record bits [31:0] to [127:96], 0 when empty
   * - 0x050
     - RQ_POP
     - WO, lock
     -
     - [7:0] sequence number of the head record; removes it when the
       number matches, PSLVERR and no change when empty or not matching
   * - 0x054
     - PARITY_INJECT
     - WO, lock
     -
     - [0] flip the stored configuration parity bit
   * - 0x058
     - QUIESCE_CFG
     - RW, lock, idle
     - 0x00100010
     - [15:0] debounce cycles, [31:16] timeout in units of 1,024 cycles
   * - 0x05C
     - CLOCK_CFG
     - RW, lock, idle
     - 0x01000010
     - [15:0] lock timeout in units of 1,024 cycles, [31:16] clock-select
       timeout in cycles
   * - 0x060
     - FUSE_CTRL
     - RW, lock
     - 0
     - [0] fuse programming enable, read at the end of each verifying run
   * - 0x064
     - FUSE_STATUS
     - RO
     - 0
     - [0] fuse load done, [15:8] corrupt fuse words (saturates at 255)
   * - 0x068
     - TRIM_STATUS
     - RO
     - fuse codes
     - [4:0] coarse, [11:5] fine, [15:12] temperature
   * - 0x06C
     - BUILD
     - RO
     -
     - [0] ``ONLINE_EN``, [1] ``REPAIR_EN``, [2] ``OSC_EN``, [15:8]
       partitions, [23:16] groups, [31:24] engines
   * - 0x070
     - CAPTURE_TABLE0
     - RO
     - 0x01010301
     - capture table entries 0 to 3, entry e at [8e+4:8e]
   * - 0x074
     - CAPTURE_TABLE1
     - RO
     - 0x01010101
     - capture table entries 4 to 7, entry e at [8(e-4)+4:8(e-4)]
   * - 0x078
     - DUMP_BASE
     - RW, lock, idle
     - 0
     - [31:7] dump buffer base address bits [31:7], [6:0] 0
   * - 0x07C
     - DUMP_SIZE
     - RW, lock, idle
     - 0
     - [31:7] dump buffer size in bytes, bits [31:7], [6:0] 0; 0 takes no
       dumps
   * - 0x080
     - DUMP_LIMIT
     - RW, lock, idle
     - 0
     - [20:0] pattern limit, at most 2^20
   * - 0x084
     - DUMP_TIMEOUT
     - RW, lock, idle
     - 0x400
     - [15:0] dump timeout in cycles
   * - 0x088
     - DUMP_PTR
     - RW, lock, idle
     - 0
     - [31:0] offset of the next region from ``DUMP_BASE``, a multiple of
       128; writing 0 resets it
   * - 0x08C
     - DUMP_STATUS
     - RO
     - 0
     - [0] busy, [1] hung, [15:8] next dump sequence number

Every fault class defaults to recoverable (1), except the parity source,
which is unrecoverable (2) and is treated as unrecoverable whatever its
class. ``BUDGET``, ``RESET_POLICY``, ``QUIESCE_CFG`` and ``CLOCK_CFG`` take
the header's values when a flash image passes its checks.
``SESSION_CTRL`` belongs to ``ONLINE_EN``, ``FUSE_CTRL`` and
``FUSE_STATUS`` to ``REPAIR_EN``, and ``TRIM_STATUS`` to ``OSC_EN`` (see
Parameters and builds). A start written in any state other than idle
returns PSLVERR. A start of a target above 16, or of 16 without ``OSC_EN``,
returns PSLVERR and starts nothing.

The dump registers exist in every build. A write to ``DUMP_BASE`` or
``DUMP_SIZE`` with any of bits [6:0] set, or that would make the base plus
the size exceed 2^32, a write to ``DUMP_LIMIT`` above 2^20, a write to
``DUMP_TIMEOUT`` with any of bits [31:16] set, and a write to ``DUMP_PTR``
other than 0 or while ``DUMP_STATUS`` shows busy, return PSLVERR and change
nothing. ``DUMP_BASE``, ``DUMP_SIZE``, ``DUMP_LIMIT`` and ``DUMP_TIMEOUT``
take the values of the dump buffer record when a flash image that holds one
passes its checks, and ``DUMP_PTR`` is then 0. Parity covers those four
registers and not ``DUMP_PTR``.

Key and lock
~~~~~~~~~~~~

The block is locked after reset. Writing ``0x4D425354`` and then
``0xB2BDACAB`` to ``KEY`` in two consecutive writes unlocks it. Writes from
APB and from the debug port count alike, so the two key writes can come from
different requesters, and a write from either one between them breaks the
sequence. Reads
between the two writes are allowed. Any other write between them, including
a ``KEY`` write of another value, restarts the sequence, keeps the lock,
raises the key-sequence fault, and is itself handled as a write while
locked. A first ``KEY`` write of a wrong value also raises the key-sequence
fault. Writing the first value twice does not arm the sequence again, so
the next write must be the first value once more. A ``KEY`` write with a
partial strobe counts as a wrong value. ``KEY`` writes always return OKAY.
The sequence is tracked in the same way while unlocked, where a wrong key
raises the fault but never locks the block. While unlocked, the write that
breaks the sequence takes effect as usual. The block stays unlocked until
``LOCK`` is written with 1 or a cold reset. A ``SESSION_CTRL`` write with
the start bit clear changes nothing and returns OKAY. Write-only registers
read as 0.

Parity
~~~~~~

One parity bit covers all read-write configuration registers and
``RESET_POLICY``. It is recomputed on every accepted write to them and on
the boot load, but not on writes to ``FAULT_STATUS``, ``EVENT_STATUS`` or
the write-only registers. The checker is registered, and the parity fault
sets its sticky bit three cycles after the ``o_pready`` cycle of a
``PARITY_INJECT`` write. A mismatch raises the parity fault, which is
always unrecoverable. The fault is raised when the mismatch appears, and a
clear holds while the mismatch stays. ``PARITY_INJECT`` flips the stored bit
to test the checker. The scheduler keeps parity over every schedule RAM word
and over its own state registers. An entry read with bad parity is
dispatched as a skip and raises the parity fault. An upset of the count of
result queue reservations raises the parity fault too. The count is cleared
in the first cycle in which the scheduler holds no dispatched entry (no slot
busy and no record waiting to be pushed), and the session then continues.
The march microcode store has parity too, and an error fails the test that
reads it.

Faults and interrupt
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Source
     - Name
     - Source
     - Name
   * - 0
     - LBIST fail
     - 9
     - lock timeout
   * - 1
     - LBIST timeout
     - 10
     - lock loss
   * - 2
     - MBIST fail
     - 11
     - clock-select timeout
   * - 3
     - MBIST timeout
     - 12
     - quiesce timeout
   * - 4
     - oscillator test fail
     - 13
     - quiesce loss
   * - 5
     - oscillator test timeout
     - 14
     - key sequence
   * - 6
     - boot fallback
     - 15
     - parity
   * - 7
     - boot watchdog
     - 16
     - capture timeout
   * - 8
     - corrupt fuse word
     - 17
     - scan dump

The test sources are raised when the record is pushed, for status fail or
timeout. The scan dump source is raised by an AXI error on the write
channels and by an expiry of the dump timeout. Each source sets its sticky bit in ``FAULT_STATUS``, which is
cleared by writing 1. A set and a clear in the same cycle leave the bit set.
``o_fault_rec`` is high while a sticky source of class recoverable, or the
injected recoverable bit, is set. ``o_fault_unrec`` is high while a sticky
source of class unrecoverable, the parity source, or the injected
unrecoverable bit is set. Class 0 sources set their sticky bit and no line.
Class 3 drives no line either. A sticky bit is set in the cycle after its
event, and the fault lines and ``o_irq`` follow the sticky bits one cycle
later. ``o_irq`` is high while an enabled sticky source, the enabled
session-done event or the enabled queue alert is set. The queue alert is high while the
queue level is at or above a nonzero ``RQ_THRESHOLD``.

Result queue pop
~~~~~~~~~~~~~~~~

The queue numbers its records in push order. The head sequence number in
``RQ_STATUS`` [23:16] is the number of records popped since the cold reset,
modulo 256, and so names the record now at the head. A consumer reads
``RQ_STATUS``, then ``RQ_DATA0`` to ``RQ_DATA3``, and pops by writing the
sequence number it read to ``RQ_POP`` [7:0]. The pop takes effect only when
the written number equals the head sequence number. Otherwise the write
returns PSLVERR and the queue is unchanged, and the consumer must discard the
words it read, because another consumer popped the record in between. A pop
repeated by a retried handler is refused in the same way, so no record is
dropped.

Debug access
------------

The JTAG port gives a debugger the same register access as APB. Every
debug access goes through the register block's own access path, so the
address map, the strobe rule (a debug write always has all four strobes),
the key, the lock, the idle rule and the queue rules apply to it exactly as
to APB. A debug access that APB would answer with PSLVERR is answered with
the error status, and its read data is 0.

TAP
~~~

The TAP controller is the sixteen-state controller of IEEE 1149.1. TMS and
TDI are sampled at the rising edge of TCK. The instruction register is 5
bits and captures ``00001``. While the TAP is in Test-Logic-Reset the
instruction is IDCODE. Capture, shift and update take place at the rising
edge that leaves Capture-xR, Shift-xR and Update-xR, and a shift moves the
selected register one bit towards bit 0 with TDI entering its top bit.
``o_tdo`` and ``o_tdo_en`` change at the falling edge of TCK. At the falling
edge in Shift-IR or Shift-DR, ``o_tdo_en`` rises and ``o_tdo`` takes bit 0 of
the selected register. At the falling edge in any other state both fall to
0, so they stay high into the state that follows the shift by half a cycle.
While ``i_trst_n`` is low both are 0.

.. list-table::
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
     - Bits
   * - ``00001``
     - IDCODE
     - identification, captures ``JTAG_IDCODE``
     - 32
   * - ``01000``
     - DBG_CTRL
     - debug control and status
     - 32
   * - ``01001``
     - DBG_ACCESS
     - debug access
     - 46
   * - ``11111`` and every other code
     - BYPASS
     - bypass, captures 0
     - 1

An update of IDCODE or BYPASS does nothing.

.. list-table:: DBG_CTRL
   :header-rows: 1

   * - Bits
     - Capture
     - Update
   * - [3:0]
     - debug port version, 1
     - ignored
   * - [11:4]
     - length of DBG_ACCESS, 46
     - ignored
   * - [16]
     - sticky busy
     - ignored
   * - [17]
     - access outstanding: a request is raised or its acknowledge has not yet
       been seen low
     - ignored
   * - [31]
     - 0
     - 1 clears sticky busy
   * - others
     - 0
     - ignored

.. list-table:: DBG_ACCESS
   :header-rows: 1

   * - Bits
     - Capture
     - Update
   * - [1:0]
     - 0
     - operation: 0 none, 1 read, 2 write, 3 none
   * - [4:2]
     - status of the last access
     - register byte address bits [2:0]
   * - [13:5]
     - 0
     - register byte address bits [11:3]
   * - [45:14]
     - read data of the last access when its status is done, otherwise 0
     - write data

The operation field captures 0, so an Update-DR without a shift starts
nothing.

.. list-table:: Access status
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - none
     - no access has ended since the last tck reset
   * - 1
     - done
     - performed, read data valid
   * - 2
     - error
     - refused as APB would refuse it with PSLVERR, nothing changed
   * - 3
     - busy
     - the result is not yet back, or sticky busy is set (see below)
   * - 4
     - disabled
     - ``i_dbg_en`` was low when the access reached the core, nothing changed
   * - 5
     - reset
     - the core was reset during the access, which may or may not have been
       performed

Access handshake
~~~~~~~~~~~~~~~~

An Update-DR of DBG_ACCESS with operation read or write starts an access
when no access is outstanding and sticky busy is clear. It loads the request
payload (operation, address, write data) and raises the request to the core
at the same edge, and marks the result pending. The payload is not reset and
changes only when a request is raised. The core side sees the request through
a two-flop synchronizer, performs the access (or refuses it for
``i_dbg_en``), loads its answer (read data and status), which is not reset
either, and raises the acknowledge with it. The tck side sees the
acknowledge through a two-flop synchronizer, takes the answer as the result,
clears pending and drops the request. The core side then drops the
acknowledge, and the access stays outstanding until the tck side has seen
the acknowledge low. A new request is raised only after that, so it can
never be taken as answered by the acknowledge of an earlier one.

Pending and busy:

* A Capture-DR of DBG_ACCESS while the result is pending captures the busy
  status with zero data and sets sticky busy.
* An Update-DR of DBG_ACCESS with operation read or write while an access is
  outstanding performs nothing and sets sticky busy.
* While sticky busy is set, an Update-DR of DBG_ACCESS performs nothing, and a
  Capture-DR of DBG_ACCESS captures busy with zero data. An access already
  under way still ends, and its result is captured once sticky busy is
  cleared.
* Sticky busy is cleared by an update of DBG_CTRL with bit 31 set, and by a
  tck reset.

Between the Update-DR that starts an access and the Capture-DR that reads
its result, an access needs 4 rising edges of TCK in Run-Test/Idle at 50
MHz. The core side raises the acknowledge at most 7 core cycles, less than
one TCK period, after the request rises: up to 3 for the request
synchronizer, one for the request register, one more when an APB access is
taken first, one for the register answer and one for the acknowledge
register. The
acknowledge synchronizer then needs up to 3 edges, one of them for a
metastable first stage, and the result is taken at the edge after it. With
n edges in Run-Test/Idle the capture is at the (n + 2)th edge after the
update, so 3 edges would just suffice, and the fourth is margin. With 2 or
3 edges the capture returns either the result of this access or busy, never
the result of an earlier one. With 1 edge or none it always returns busy,
because the acknowledge synchronizer needs two edges before the result can
be taken. When a TCK period is longer than 8 core cycles,
the acknowledge is sampled cleanly at the first edge after it rises, so 3
edges suffice. The handshake itself holds at any ratio of the two clocks,
also with either clock stopped for a time, and only the idle count depends
on the ratio.

Requests meeting
~~~~~~~~~~~~~~~~

APB and the debug port share one access path, which takes at most one access
a cycle and answers it in the next. An APB access waits from the first
cycle of its access phase, and a debug access from the cycle its request is
presented to the register block. When both wait in the same cycle, the
requester that was not served last is taken first, and after a cold reset
APB goes first. The other is taken in the next cycle, so an APB access has
one or two wait states and a debug access is answered one or two cycles
after it is presented. A read returns the register values of the cycle in
which it is taken, the cycle before ``o_pready``. Accesses take effect in
the order they are taken, which decides the key sequence and the queue
sequence number, and an access taken in the cycle after another sees every
register effect of the first (lock, key, configuration, queue, status clears
and an accepted start). The parity check and events from the other units
keep the timing given for them.

``i_dbg_en`` passes through a two-flop synchronizer and is sampled in the
cycle a debug access is presented. A debug access that finds it low gets the
disabled status and is not presented to the register block, so it changes
nothing and does not break the key sequence. IDCODE, BYPASS and DBG_CTRL
work whatever its level.

Resets
~~~~~~

The TAP state and the instruction register take ``i_trst_n`` as a plain
asynchronous reset, released without a synchronizer, so the first rising
edge of TCK after ``i_trst_n`` rises already moves the TAP. TMS must be high
at the release, and Test-Logic-Reset with TMS high stays in place at that
edge. The control flops of the tck half of the bridge (request, pending,
outstanding, sticky busy, result status) are reset through a reset
synchronizer on TCK, asserted at once and released two edges after
``i_trst_n`` rises, and are also held in reset while the TAP is in
Test-Logic-Reset. Five TCK edges with TMS high therefore clear the bridge
from any state without TRST. A tck reset means either of these. After a tck
reset the result status is none, and the access stays outstanding until the
tck side has seen the acknowledge low.

A core reset (``i_rst_n``) clears the core half of the bridge and its
``i_dbg_en`` synchronizer. No register access is taken while the register
block is in reset. The core half looks at the request 2 cycles after the
reset ends, when its synchronizer has filled. A request that is high then
(already high during the reset, or risen in the first cycles after it) is
not performed. It is answered with the reset status 24 cycles after the
reset ends if it is still high then, and is owed nothing if it has fallen.
The wait lets the tck side finish taking an answer whose acknowledge the
reset cut. The reset answer changes a single flag of the answer and keeps
the status and data of the one before, so a tck side that takes the answer
while the flag changes, at any TCK rate, takes either the earlier answer
whole or the reset status, never a mix of the two. A request
that is low at that look is served normally when it rises.

.. list-table::
   :header-rows: 1

   * - Phase when the reset strikes
     - tck reset alone
     - core reset alone
   * - no access outstanding
     - nothing to end
     - nothing to end
   * - request raised, not yet taken by the core
     - the request falls. The core may still see it and perform the access.
       Its answer is dropped
     - answered with reset status after the reset, not performed
   * - access taken, acknowledge not yet seen by the tck side
     - the request falls, the access is performed and its answer is dropped
     - the acknowledge falls. The request is answered again with reset
       status after the reset, unless the tck side had already caught the
       first acknowledge, in which case it keeps that answer and drops the
       request
   * - result taken, acknowledge not yet seen low
     - the result is lost (status none)
     - the acknowledge falls. The tck side sees it low and ends the access

In every case the tck side takes at most one answer for each request, and
the core performs at most one access for each request, with the payload that
was loaded when the request rose.

Flash image
-----------

The image starts at ``FLASH_BASE`` with a 32-byte header followed by
``record_count`` records of 32 bytes and then by the seed blocks, one for
every three seeds of the header's seed count (rounded up). Seed blocks do
not count toward the 128 records. Byte i of a header or record is bits
[8i+7:8i] of the 256-bit value, and beat j of a 64-bit read holds bytes 8j
to 8j+7. Bytes 28 to 31 hold a CRC-32 (the IEEE polynomial, reflected, as
zlib computes it) over bytes 0 to 27, stored least significant byte first.

Header
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Rule
   * - 0 to 3
     - magic
     - 0x4D425354
   * - 4
     - record count
     - at most 128
   * - 5
     - flags
     - [0] bypass
   * - 6 to 7
     - budget
     - bits [11:0]
   * - 8 to 11
     - reset policy
     - 2 bits per partition
   * - 12 to 13, 14 to 15
     - lock timeout, clock-select timeout
     -
   * - 16 to 17, 18 to 19
     - quiesce debounce, quiesce timeout
     -
   * - 20 to 21
     - seed count
     - at most 512
   * - 22 to 27
     - reserved
     -
   * - 28 to 31
     - CRC-32
     -

Bypass takes effect only from a header whose CRC and fields are good and
an image whose records and seed blocks all pass their checks. The records are still fetched
and checked, so that on-line sessions can use them, and only the off-line
session is skipped. An image that fails any check selects the built-in
schedule and never bypass.

Records
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - record type
   * - 1
     - index (first address, instruction, entry or partition)
   * - 2
     - count
   * - 3
     - reserved
   * - 4 to 27
     - payload, 192 bits
   * - 28 to 31
     - CRC-32

.. list-table::
   :header-rows: 1

   * - Type
     - Record
     - Payload and range rules
   * - 0x01
     - test
     - a test descriptor; the i-th test record is schedule entry i
   * - 0x02
     - signatures
     - count 1 to 3 signatures of 64 bits at payload [63:0], [127:64],
       [191:128]; index plus count at most 256
   * - 0x03
     - microcode
     - count 1 to 4 instructions of 48 bits, instruction i at
       [48i+47:48i], with index plus count at most 32 and every
       instruction within the instruction rules
   * - 0x04
     - X-mask
     - index is the partition; payload [127:0], bit c masks chain c
   * - 0x05
     - range mask
     - count 1 to 3 entries of 64 bits; index plus count at most 16
   * - 0x06
     - trim table
     - payload [127:0], temperature code for coarse code c at [4c+3:4c];
       only with ``OSC_EN``
   * - 0x07
     - seed block
     - only after the records, see Seed blocks
   * - 0x08
     - capture table
     - payload [63:0], capture procedure e at [8e+4:8e]; at most one, before
       every test record
   * - 0x09
     - dump buffer
     - payload [31:0] base, [63:32] size, [95:64] pattern limit, [111:96]
       dump timeout; at most one, see Scan dumps

Any other type is an error, and so is a seed block among the
``record_count`` records. The trim table and the trim and trace tests
need ``OSC_EN``, on-line tests need ``ONLINE_EN``, and a march test with
repair enabled needs ``REPAIR_EN``.

Test descriptor, payload bits:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Rule
   * - 1:0
     - kind
     - 0 LBIST, 1 MBIST, 2 trim, 3 trace
   * - 5:2
     - target
     - partition or group, below 16
   * - 6, 7
     - off-line, on-line
     - at least one set
   * - 8
     - retry
     -
   * - 9
     - dump (LBIST only)
     - needs retry
   * - 23:16
     - weight
     -
   * - 39:24
     - watchdog bound, units of 1,024 cycles
     - not 0
   * - 48:40
     - seed base b (LBIST only)
     - see below
   * - 58:49
     - seed count S (LBIST only)
     - at most 512
   * - 62:59
     - patterns per seed, log2 (LBIST only), so P = 1 to 256
     - at most 8 when S is not 0
   * - 63
     - reserved
     - 0
   * - 191:64
     - kind fields
     - below

Bits [63:40] and bit 9 must be 0 in every record whose kind is not LBIST. In an LBIST
record with S not 0, b + S must not exceed the header's seed count, P times
L must be at least 8, and N times L must be at least 8. With S = 0 the seed
base and the patterns-per-seed field are not used and not checked. The test
runs T = N + S·P patterns, and every rule and count below that depends on
the number of patterns uses T.

LBIST fields, payload bits:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Rule
   * - 127:64
     - PRPG seed
     - not 0
   * - 151:128
     - pattern count N
     - 1 to 2^20, and T at most 2^20
   * - 161:152
     - chain length L
     - 1 to 512
   * - 166:162
     - interval exponent k
     - at most 20, and 2^k times L at least 8
   * - 174:167
     - signature base
     - base plus ceil(T / 2^k) at most 256
   * - 175
     - reserved
     -
   * - 176
     - at speed (capture on the PLL clock)
     -
   * - 179:177
     - first capture table entry f
     -
   * - 181:180
     - capture table entries used, minus one (n = 1 to 4)
     - f plus n at most 8; launch-on-shift in any of entries f to f + n - 1
       needs at speed

MBIST fields, payload bits:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Rule
   * - 68:64
     - program start
     - below 32
   * - 69
     - built-in program of each macro's class
     -
   * - 73:70, 77:74
     - first and last macro
     - first at most last
   * - 81:78
     - address bits
     - 1 to ``MEM_ADDR_WIDTH`` (12)
   * - 85:82
     - column bits
     - at most the address bits
   * - 86
     - fast row (else fast column)
     -
   * - 88:87
     - background
     - 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe
   * - 96:89
     - data width
     - 1 to 144
   * - 98:97
     - read latency
     - 1 to 3
   * - 99
     - repair enable
     - needs ``REPAIR_EN``

Trim fields, payload bits: [83:64] target count (not 0), [100:84] window
length in reference cycles (256 to 65,536), [116:101] reciprocal of counts
per fine step (unsigned, 12 fraction bits), [128:117] tolerance in counts.

Trace fields, payload bits: [83:64] and [103:84] oscillator low and high
limits, [123:104] and [143:124] PLL low and high limits, [167:151] window
length (256 to 65,536), [175:168] samples (at least 3). Each low limit must
not exceed its high limit.

Seed blocks
~~~~~~~~~~~

Seed block i (counted from 0) holds seeds 3i to 3i + 2 of the seed table.
Byte 0 is the type 0x07, byte 1 the block index i, byte 2 the number of
seeds in the block, which is 3 for every block but the last and the
remaining 1 to 3 seeds for the last, and byte 3 is reserved. Seed 3i + s is
at payload [64s+63:64s] for s below the count, and every seed in the block
must be nonzero. Byte 3 and the payload slots past the count are not
checked, and nothing after the last block of the header's seed count is
read. A block is
checked like a record, CRC first, then type and index, then count and
seeds, and its seeds are written into the seed RAM only after its own
checks pass. The seed RAM is not cleared by a reset. After a failed boot it
keeps the seeds of the blocks that passed, which the built-in schedule
never reads because it holds no LBIST.

Range-mask entry, 64 bits: [23:0] first pattern, [47:24] last pattern,
[54:48] chain, [58:55] partition, [63] valid. A valid entry needs a
partition below 16 and a first pattern not above the last.

Capture procedure, 5 bits: [3:0] pulse mask (not 0), [4] launch-on-shift
(else launch-on-capture). Bits [8e+7:8e+5] and [191:64] of the capture table
payload are reserved, and the index and count of the record are not
checked. The table is loaded only from this record and is read
back through ``CAPTURE_TABLE0`` and ``CAPTURE_TABLE1``. Without a capture
table record it keeps its reset values: entry 0 launch-on-capture with mask
``0001`` (one pulse), entry 1 launch-on-capture with mask ``0011`` (the two
pulses of a launch-on-capture transition test), and entries 2 to 7
launch-on-capture with mask ``0001``. A capture table record after a test
record, or a second capture table record, is out of range, so every test is
checked against the final table. A capture table record that passed its
checks stays loaded when a later record selects the built-in schedule, which
holds no LBIST.

March instruction, 48 bits: [0] down order, [3:1] last operation index,
[5:4] element type (0 one-port, 1 two-port, 2 TCAM, 3 bit walk), [6] solid
data, [7] end of program, and operation i at [5i+12:5i+8]. An operation has
[1:0] action (0 write, 1 read, 2 search), [2] data inverted, and [4:3] the
plane of a read or write (0 data, 1 mask) or the expected outcome of a
search (0 miss, 1 hit with multiple hit, 2 hit without multiple hit, 3 hit
with multiple hit unless the address is the highest). Operations above the
last operation index are not used and not checked. The instruction rules,
checked for every instruction of a microcode record:

.. list-table::
   :header-rows: 1

   * - Element
     - Rule
   * - one-port
     - every operation a write or a read with bits [4:3] at 0, solid data 0
   * - two-port
     - last operation index 1, operation 0 a read and operation 1 a write,
       bits [4:3] of both at 0, solid data 0
   * - TCAM
     - no action 3, and the plane of a read or write 0 or 1
   * - bit walk
     - every operation a search expecting a miss, solid data 0

Dump buffer record: the base and the size must be multiples of 128 and
their sum must not exceed 2^32, the pattern limit must not exceed 2^20, and
payload bits [191:112] must be 0. The index and count are not checked. A
second dump buffer record is out of range. The record is loaded into the
dump registers only when the whole image passes its checks.

More than 64 test records marked off-line is an error.

Checks and fallback
~~~~~~~~~~~~~~~~~~~

Records are checked in the order they arrive: CRC, then type, then range.
A record is written into its table only after its own checks pass, and the
schedule counts as valid only after every record has passed. Any failure
selects the built-in schedule and records the cause and an index in
``BOOT_STATUS``. For causes 4 to 7 the index is that of the failing
record, counted from 0 in image order. For causes 9 to 11 it is the index
of the failing seed block, counted from 0 from the first block, because the
image index of a seed block can pass 127. It is 0 for the header, an AXI
error and the boot watchdog.

.. list-table::
   :header-rows: 1

   * - Cause
     - Meaning
   * - 1
     - AXI error response or RLAST error
   * - 2
     - header CRC
   * - 3
     - header field (magic, record count)
   * - 4
     - record CRC
   * - 5
     - unknown record type
   * - 6
     - field out of range
   * - 7
     - more than 64 off-line tests
   * - 8
     - boot watchdog
   * - 9
     - seed block CRC
   * - 10
     - seed block type or index out of order
   * - 11
     - seed block count or a zero seed

A header seed count past 512 is a header field error (cause 3). An LBIST
record whose seeds lie outside the header's seed count is a field out of
range (cause 6) at that record.

``BOOT_WATCHDOG_CYCLES`` covers the fuse load and the fetch of the longest
image, a header, 128 records and 171 seed blocks (300 units of 32 bytes),
when the flash returns each unit within 3,400 cycles on average. The fuse
load runs beside the fetch and takes at most 7 cycles a word. A boot
watchdog expiry after the fetch has passed ends only the fuse load. It
raises the boot watchdog fault, and ``BOOT_STATUS`` and the fetched
schedule stay in force.

The built-in schedule replaces entries 0 to 15 with an MBIST of every
group that runs the built-in program of each macro's class (off-line,
weight 1, bound 0xFFFF, macros 0 to 15, ``MEM_ADDR_WIDTH`` address bits (12), 2 column bits,
fast column, solid background, 144 bits, read latency 1, no repair) and,
with ``OSC_EN``,
entry 16 with an oscillator trace (off-line, weight 1, bound 0xFFFF,
window 1,024, 3 samples, limits 0 to 0xFFFFF). It uses no table loaded from
flash and holds no LBIST, because LBIST needs stored signatures. The budget
and the other header-loaded registers keep their reset values. After a
watchdog expiry ``o_rready`` stays high and late beats are dropped.
The capture table keeps what a capture table record loaded before the
failure, and ``CAPTURE_TABLE0`` and ``CAPTURE_TABLE1`` read it back, although
the built-in schedule never uses it.

LBIST
-----

The PRPG is a 64-bit Galois LFSR on P(x) = x^64 + x^63 + x^61 + x^60 + 1.
State bit i is the coefficient of x^i, and one step multiplies the state by
x modulo P, so ``s = (s << 1) ^ (s[63] ? 64'hB000000000000001 : 0)``. It is
loaded with the seed when a test starts. Shift k of the test (counting every
strobe and every launch shift, the final unload included) presents on chain
c the XOR of the state bits of S_k listed for c in the phase-shifter table,
where S_0 is the seed and S_k+1 is one step from S_k. The table is generated by
``scripts/gen_phase_taps.py`` and every pair of chains is at least 2^20 PRPG
steps apart.

A test with a seed count S above 0 continues after its N pseudo-random
patterns with S times P top-up patterns. Pattern N + iP, for i from 0 to
S - 1, starts from seed b + i of the seed RAM: its first shift is taken
from that seed, so S_k for k = (N + iP)·L is seed b + i instead of one step
from S_k-1, and the PRPG steps as usual between reloads, the final unload
included. The MISR, the intervals and the capture procedures run on across
the reloads, and pattern numbers j count all T = N + S·P patterns. A retry
starts again from the record seed and seed b.

The 16 sequencers read the seed RAM through a round-robin port of their
own. A sequencer reads seed b when its run starts, ahead of the round-robin
order as for the first signature, and keeps up to two seeds, so each later
seed is read while an earlier pattern shifts. The rules P·L at least 8 and
N·L at least 8 give every seed at least 32 cycles between its read request
and the shift that needs it, which covers the worst round-robin wait. In a
legal configuration a reload therefore adds no cycle, and the per-pattern
overhead limit holds across reloads.

Pattern j of a test (counted from 0) uses the capture procedure in entry
f + (j mod n) of the capture table, f and n being the test's first entry and
entry count, so one test can mix launch-on-capture, launch-on-shift and
stuck-at patterns. A launch-on-capture pattern shifts L bits, one strobe
every four cycles, then lowers scan enable, requests the capture, and
raises scan enable again. A launch-on-shift pattern gives L - 1 strobes,
places the word of its last shift on the scan inputs as the launch word,
and requests the capture with scan enable high, as described under
Capture. Its launch shift counts as shift L of the pattern for the PRPG.
At-speed captures of either mode wait for the clock switch.

From the second pattern on, the shifts of a pattern also unload the
previous pattern's response. Every strobe absorbs the word it samples, and
the bit sampled for a launch shift is absorbed as the last word of the
previous response, so each response is L words in both modes. The launch
of the first pattern absorbs nothing. One final unload of L strobes follows
the last capture, whatever the last pattern's procedure. The per-pattern
overhead beyond four cycles per strobe and the capture handshake (from the
cycle in which ``o_cap_req[p]`` rises up to, not including, the cycle in
which capture-done is seen low) is at most four cycles for every procedure
and for mixed tests.

Before the launch of a first pattern in launch-on-shift mode, the last flop
of each chain holds what the chain's first flop held before the test, which
the controller does not set. The transition that this launch makes therefore
depends on earlier activity, and only the patterns after it test
transitions from a known state. The controller gives no strobe outside a
run, so whether a partition reset changes the chains is decided by the
partition alone.

A response bit of chain c is forced to 0 when c is set in the partition's
X-mask, or when a valid range-mask entry names this partition and chain and
the response index j lies between its first and last pattern. The 128
masked bits are compacted to 64 (bit i is chain 2i XOR chain 2i+1) and
absorbed into a 64-bit MISR on Q(x) = x^64 + x^4 + x^3 + x + 1:
``M = (M << 1) ^ (M[63] ? 64'h1B : 0) ^ v``. The MISR starts at 0 and
accumulates over the whole test, so after inputs v_0 to v_n-1 it holds the
GF(2) remainder of the sum of v_i x^(n-1-i) modulo Q.

Each channel holds two prefetched signatures, the current interval's and
the next one's, because a partial last interval can be a single response
and only a full interval is long enough to cover the worst round-robin
wait. The first signature of a run is read ahead of the round-robin order
of the other channels' reads, because the first interval of a run with N
below 2^k ends after the final unload, which can be 14 cycles after the
start. Runs start at most one every second cycle, so the first signature is
in the channel four cycles after the start unless a boot write holds the
port or a read of a stopped run is still in flight. Interval i ends when the response of pattern min((i+1) 2^k, T) has been
absorbed, so the last interval may be partial and always ends after the
final unload. At the end of each interval the MISR is compared with
signature base + i. The first mismatch ends the test as failed, with that
interval's index and the MISR value in the record.

The compare of an interval ends in the fourth cycle after the one in which
its last word is sampled, which is the cycle of the strobe that absorbs it,
or the cycle before ``o_cap_req[p]`` rises when a launch shift absorbs it.
A run gives no strobe after the one that absorbs the last word of a failing
interval. When that strobe ends the shift of a launch-on-capture pattern,
the capture of that pattern is still requested, two cycles after the strobe,
and completed, and a launch shift completes its own capture. A run that fails
interval i therefore ends with the capture of pattern e + 1, e being the last
response of interval i, or with the final unload when e is T - 1. After the
final unload scan enable stays high until the test ends, and without an
abort it falls in the fifth cycle after the last strobe, whatever the
verdict.

An abort takes effect in cycle A of the sequencer. For a loss of lock A is
s + 2, s being the first cycle in which the synchronized lock is low, which
is cycle t + 2 when ``i_pll_lock`` is first sampled low at the rising edge
of ``i_clk`` that ends cycle t. For a quiesce loss A is the second cycle
after the first cycle in which the synchronized acknowledge is low, and for
a watchdog expiry it is the cycle after the expiry. For a lock timeout A is
the cycle after the one in which ``o_pll_req`` falls, which is 1,024·T + 1
cycles after it rose, T being the lock timeout. For a clock-select timeout
A is C + 2 cycles after the first cycle of the wait that timed out, C being
the clock-select timeout. That cycle is the one in which ``o_clk_sel_req``
rises or falls or, for an acknowledge still high when an at-speed LBIST
needs the clock select, the first cycle after qualification in which an
at-speed LBIST runs and the synchronized acknowledge is high. The run gives
no strobe after cycle A, and no capture request rises after cycle A + 1. If
no capture handshake is in progress, ``o_scan_en[p]`` is low from cycle
A + 1. A handshake in progress, which includes a request that rises in cycle
A + 1, is completed, and ``o_scan_en[p]`` is then low from the second cycle
after capture-done is seen low. A handshake is in progress in cycle A when
its request rose no later than cycle A + 1 and its capture-done is seen low
in cycle A or later. Scan enable rises in the cycle after a run starts, so
when a watchdog of W units expires with no capture handshake in progress,
``o_scan_en[p]`` is low from cycle R + 1,024·W + H + 1, R being the first
cycle of the run with scan enable high and H the run's held cycles. A core
reset ends a run without a handshake. ``o_shift[p]``, ``o_scan_en[p]`` and
``o_cap_req[p]`` are low from the cycle after the first cycle in which
``i_rst_n`` is low.

A verdict that arrives in the cycle of an abort wins over the abort, and a
mismatch found while a capture is in flight is kept over a later abort or
capture timeout. A mismatch is also kept over a loss of lock when the strobe
that absorbs the last response of its interval comes no later than cycle s,
although its compare ends after that cycle, because every response of the
interval was captured before the loss. A launch shift that absorbs it always
counts as coming before the loss, because no at-speed capture request rises
after cycle s + 2. A mismatch whose interval ends with a strobe after cycle s
is replaced by the abort. The interval that ends with the final unload is the
exception, because no capture follows its last strobe. Its mismatch is kept
only when its compare ends no later than cycle A, that is when its last
strobe comes no later than cycle s - 2, and is otherwise replaced by the
abort. An aborted run and a capture timeout leave the
LBIST detail at zero, except the dump status and sequence bits of a run that
took a dump (section Scan dumps).

Scan dumps
----------

An interval signature says which interval of an LBIST failed but not which
pattern or which cell. For diagnosis the block writes the raw scan-out of the
failing interval's patterns to system memory over the AXI write channels,
where a tool outside the chip compares it with simulated responses. The dump
unit takes one dump at a time.

Trigger
~~~~~~~

A test record with the dump flag (descriptor bit 9, which needs the retry
flag) takes a dump on its second run when its first run is recorded with
status fail and cause mismatch in interval i and the retry starts. The
mismatch that a run keeps over a later abort or lock loss counts, because
the trigger is the recorded cause. A first run with any other cause, a
retry that cannot start and a first run that passes take no dump. The second
run replays the patterns of the first from the same seeds, and it is
otherwise an ordinary retry with the usual verdict rules, so a test still
runs at most twice and yields one record.

When the second run starts, the dump unit decides in that cycle:

- with ``DUMP_SIZE`` 0 no dump is taken and the dump status is none;
- when the unit has given up on unanswered bursts the status is hung;
- when a dump is in progress or bursts are still outstanding the status is
  busy;
- otherwise the dump is taken and gets the next sequence number.

The sequence number counts the dumps taken since the cold reset, modulo
256, from 0. A run without a dump is not held and its record carries its
dump status with sequence bits 0.

Content
~~~~~~~

Let T be the test's pattern count (section LBIST), k its interval exponent,
L its chain length and F = i·2^k. The dump covers the responses of the C
patterns F to F + C - 1, with C the least of 2^k, T - F and the pattern
limit in ``DUMP_LIMIT``. The response of pattern j is the L words that the
response channel absorbs for it (section LBIST), in the order of
absorption, so the word that the launch shift of a launch-on-shift pattern
moves out is the last word of the previous response. A word is the 128 bits
of ``i_scan_out[p]`` as sampled, bit c from chain c, before the X-mask, the
range masks and the compactor. Word w of the dump (from 0) is word w mod L
of the response of pattern F + w div L.

Buffer and regions
~~~~~~~~~~~~~~~~~~

The buffer is ``DUMP_SIZE`` bytes from ``DUMP_BASE``. When a dump is
taken, the unit reserves a region at ``DUMP_BASE + DUMP_PTR`` within 16
cycles of the start and moves ``DUMP_PTR`` past the whole region in the same
cycle, so the buffer can always be walked from header to header.
``DUMP_STATUS`` shows busy from the cycle after the start until the dump
ends. The region is a 128-byte header slot
followed by 16 bytes per word, rounded up to a multiple of 128 bytes:

    length = min(128 + 128·ceil(C·L / 8), DUMP_SIZE - DUMP_PTR)

A region clipped at the end of the buffer holds (length - 128) / 16 words.
When ``DUMP_PTR`` is at or past ``DUMP_SIZE`` (after ``DUMP_SIZE`` was
lowered) the buffer is full: the dump keeps its sequence number but writes
nothing, leaves ``DUMP_PTR`` unchanged and ends at once with status
truncated. A pattern limit of 0 covers no pattern, so the region is the
header slot alone and the dump ends truncated. Word w is at byte address
A + 128 + 16w, where A is the region's start, with bits [63:0] in the beat
at that address and bits [127:64] in the next.

The header is 32 bytes at A, written first with the open status and zero
counts, and rewritten last with the final status and counts. The other 96
bytes of the slot are not written.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 31:0
     - magic 0x4D424450
   * - 0
     - 39:32
     - dump sequence number
   * - 0
     - 42:40
     - header status: 7 open, else the final dump status
   * - 0
     - 54:48, 59:56
     - schedule entry, partition
   * - 1
     - 31:0
     - region length in bytes, the header slot included
   * - 1
     - 41:32, 46:42
     - chain length L, interval exponent k
   * - 2
     - 23:0, 47:24
     - first pattern F, patterns written (0 while open)
   * - 3
     - 23:0
     - interval i
   * - 3
     - 63:32
     - words written (0 while open)

Every other header bit is 0. The words written are the words sent on the
write data channel, and the patterns written are the words written divided
by L, rounded down. A header that is not open therefore describes data that
is in memory, and an open header marks a region whose data may be missing or
stale. Firmware reads ``DUMP_PTR`` to find the end of the last region and
writes 0 to it to reuse the buffer. An access taken in the cycle after that
write reads 0, as after any register write (section Requests meeting).

Write bursts
~~~~~~~~~~~~

The open header is one burst of 4 beats at A. No data burst is addressed
before its response has arrived. The words then go out in bursts of 16 beats
at A + 128, A + 256 and so on, and the last burst of a dump can be shorter.
A burst is addressed only once all its beats are in the unit's FIFO, so the
data of an addressed burst is always sent in full. Once every word is sent
and every data burst answered, the final header is written as a burst of 4
beats at A, and the dump ends with its response.

Flow control
~~~~~~~~~~~~

The words reach the unit through a FIFO of 32 words. While the dump still
takes words and fewer than two words of the FIFO are free, the unit holds
the sequencer of the dumping partition. A held sequencer gives no shift
strobe, and it does not raise the capture request of a launch-on-shift
pattern, whose launch shift also moves a word out of every chain. That is
safe, because scan shifting has no minimum rate and no launch happens before
the request rises. Once a request is up, the capture is never held, and a
launch-on-capture request is never held. A cycle in which a strobe or such a
request is due and held is a held cycle. Held cycles are not counted by the
test watchdog.

At two beats per strobe and one strobe every four cycles a dump needs half
of the write data channel. With a slave that accepts a beat every cycle and
answers within the time the FIFO covers, the sequencer is never held, so a
dumping run keeps the per-pattern overhead limit of four cycles (section
LBIST).

Dump timeout
~~~~~~~~~~~~

``DUMP_TIMEOUT`` bounds every wait of the dump, counted in consecutive
cycles. A wait expires in the cycle that follows ``DUMP_TIMEOUT``
consecutive waiting cycles, so a timeout of 0 expires in the first cycle of
a wait, and a hold lasts at most ``DUMP_TIMEOUT`` + 1 held cycles.

- A hold of the sequencer expires after ``DUMP_TIMEOUT`` consecutive held
  cycles, counting held cycles only. The unit releases the sequencer, takes no further word, raises the
  scan dump fault and ends the dump as below with status incomplete.
- A wait on the slave expires after ``DUMP_TIMEOUT`` consecutive cycles
  in which a burst has been addressed and not yet answered and no handshake
  takes place on the write address, write data or write response channel. The dump ends
  at once with status incomplete and raises the scan dump fault, and its
  header is not rewritten. Because AXI cannot withdraw a burst, the unit
  keeps its valid signals up, sends the data of every addressed burst and
  waits for every response. Until the last one arrives it is hung:
  ``DUMP_STATUS`` shows busy and hung, and every dump due meanwhile gets
  status hung and is not taken. No test waits for it.

End of a dump
~~~~~~~~~~~~~

A dump stops taking words when it has taken every word it covers, when the
region is full, when the run ends (a verdict, an abort or a capture timeout
of the run), when its hold expires or after an AXI error. Words that arrive
later are not written. A dump that the end of its run stops has taken every
word it covers that the run absorbed before its end. The unit then sends the
words it holds in a last burst, waits for every response, writes the final
header, and ends with that header's response. After an AXI error no further
burst is addressed, the words not yet addressed are dropped, and the final
header is still written with status bus error. An error response to the
final header itself gives the record status bus error, and the header is not
written again. A wait on the slave that expires while the final header is in
flight gives status incomplete, whatever the header in memory says.

The scheduler takes the completion of a dumping run only once its dump has
ended, so the record carries the final dump status. The verdict of the run
is fixed at its mismatch or last compare, and an abort during the dump
leaves a verdict already reached unchanged. The run's watchdog stops at the
run's own end, so the wait for the dump is never counted.

.. list-table::
   :header-rows: 1

   * - Code
     - Dump status
     - Meaning
   * - 0
     - none
     - no dump was due, or ``DUMP_SIZE`` is 0
   * - 1
     - complete
     - every word of patterns F to the end of interval i is in memory
   * - 2
     - truncated
     - the pattern limit or the end of the buffer cut the dump, and the
       words it covers are in memory
   * - 3
     - busy
     - another dump was in progress, no dump taken
   * - 4
     - bus error
     - an AXI error ended the dump
   * - 5
     - incomplete
     - the run ended before the dump had its words, or the dump timeout
       expired
   * - 6
     - hung
     - the unit had given up on unanswered bursts, no dump taken

When several apply, the first of incomplete by a wait on the slave, bus
error, incomplete, truncated is reported.

A core reset ends every dump at once and abandons the bursts in flight,
which is why the interconnect's port must be reset with the block.
``DUMP_PTR`` returns to 0 and the sequence number to 0.

MBIST
-----

A march program is a list of elements from the program start to the first
instruction with its end flag. Each element visits every address in up or
down order and applies its operations (up to eight) to one address before
it moves to the next. An element has one of four types, and a macro runs
only the types of its class.

.. list-table::
   :header-rows: 1

   * - Element
     - Classes
     - Operations
   * - one-port
     - SRAM, register file, TCAM
     - reads and writes, one per cycle. In a register file reads go to the
       read port and writes to the write port, and in a TCAM both address
       the data plane.
   * - two-port
     - register file
     - one read and one write, issued as given below
   * - TCAM
     - TCAM
     - reads and writes of either plane and searches, one per cycle
   * - bit walk
     - TCAM
     - searches only, over key bits instead of addresses

A macro of ``2^a`` words has address ``{row, column}`` with the low
``column bits`` as column. In fast-column order the up sequence is 0, 1,
2 and so on. In fast-row order the row changes fastest: for every column in
ascending order, every row in ascending order. The down sequence is the
exact reverse of the up sequence. One-port and two-port elements follow the
fast-row bit on every class. TCAM elements always visit the entries in
numeric order (0 to 2^a - 1 up), whatever the fast-row bit, because a search
result names the lowest matching entry. A bit walk visits key bits 0 to
W - 1 (up) or W - 1 to 0 (down), W being the data width.

For data bit b of row r and column k the background is 0 (solid),
(r ^ k ^ b) & 1 (checkerboard), r & 1 (row stripe) or (k ^ b) & 1 (column
stripe). The data of a read or write is the background, or its inverse when
the operation's data-inverted bit is set. In a TCAM element with the solid
data bit set, reads and writes of both planes use 0 instead of the
background, so a mask plane written with inverted solid data is all don't
care and with plain solid data all care. A search key is always solid, all
zeros, or all ones when the operation's data-inverted bit is set. A bit walk
at key bit b searches for that solid key with bit b inverted. Bits at or
above the data width are written 0, sent as 0 in a key and not compared.

A search expecting a miss fails unless ``i_mem_hit`` and
``i_mem_multi_hit`` are both low. A search expecting a hit fails unless
``i_mem_hit`` is high and ``i_mem_hit_index`` equals the current address,
and unless ``i_mem_multi_hit`` matches its expectation: high (outcome 1),
low (outcome 2), or high exactly when the current address is below
2^a - 1 (outcome 3).

In a two-port element the read of the next address in the element's order
is issued on the read port in the same cycle as the write of the current
address. The element reads its first address alone, then writes each
address together with the read of the next, and writes its last address
alone, so it takes N + 1 cycles on a macro of N words. Because the read of
the next word does not see the write of the current one, a two-port element
finds faults between the two ports but cannot replace a one-port element
for coupling and decoder faults between neighbouring words.

The built-in program bit of the test record runs on every macro the
built-in program of its class. In the notation below d and m are reads (r)
and writes (w) of the data and mask plane, s is a search with its key
polarity, and the outcome of a search follows it in brackets. The
operation cycles of a program are the cycles in which it issues strobes on
a macro of N words and W data bits. A paired cycle of a two-port element
counts once, so the register file program takes 10N + 2(N + 1) operation
cycles.

.. list-table::
   :header-rows: 1

   * - Class
     - Built-in program
     - Operation cycles
   * - SRAM
     - March C-: up(w0), up(r0,w1), up(r1,w0), down(r0,w1), down(r1,w0),
       up(r0), one-port
     - 10N
   * - register file
     - the March C- above, then two-port up(r0,w1) and down(r1,w0)
     - 12N + 2
   * - TCAM
     - 19 elements, listed below
     - 30N + 2W

The TCAM program, elements in order:

.. list-table::
   :header-rows: 1

   * - Elements
     - Type
     - Operations
     - Finds
   * - 1 to 6
     - TCAM
     - March C- over the data plane: up(wd0), up(rd0,wd1), up(rd1,wd0),
       down(rd0,wd1), down(rd1,wd0), up(rd0)
     - data cells and decoder
   * - 7 to 12
     - TCAM
     - the same over the mask plane
     - mask cells
   * - 13
     - TCAM, solid
     - up(wd0,wm0), so every entry matches key 0
     -
   * - 14
     - TCAM, solid
     - up(s0 [hit, multiple hit unless highest], wd1)
     - every match line and encoder output with higher matches present
   * - 15
     - TCAM, solid
     - down(wd0, s0 [hit, multiple hit unless highest])
     - the same, entries above matching
   * - 16
     - bit walk
     - up(s0 [miss]), every entry holding 0 and all care
     - comparator and mask bits that never mismatch
   * - 17
     - TCAM, solid
     - up(wd1)
     -
   * - 18
     - bit walk
     - up(s1 [miss]), every entry holding all ones and all care
     - the same in the other polarity
   * - 19
     - TCAM, solid, end
     - up(wm1, s0 [hit, no multiple hit], wm0)
     - mask bits that do not mask

An engine tests macros first to last of its group one after another. A
failing read or search never ends a run. It runs its program on every macro
of its range unless a microcode parity error, cause 16 or an abort ends it.
The engine looks up the class of each macro as it reaches it. An element
whose type the class of the current macro lacks ends the test as failed with
cause 16 (class lacks element) before the element issues anything on that
macro, so a search never reaches an SRAM and a two-port element never
reaches a one-port macro. Earlier elements have run on that macro, and the
run then ends as an aborted run does (below). The macro on which the element
is refused gets no repair analysis, and the test ends with cause 16 even
when an earlier macro of the run was unrepairable. An abort taken before the
run end of such a test is queued ends the test as aborted. Such a test is
retried under its own retry policy, like any failure.

Every element issues one operation per cycle (two in the paired cycles of a
two-port element) and never stalls on a fault-free macro. From the first
strobe on a macro to its last read data or search result, a fault-free
macro takes at most the operation cycles of its program plus 32 cycles, at
read latency 1 to 3.

A stored program without an end flag ends after instruction 31. A parity
error in the microcode store raises the parity fault and fails the test with
cause mismatch. An aborted march run finishes its reads and searches in
flight, lets the repair logic close the run (including a chain shift for a
repair allocated earlier in the run), and keeps its first failure in the
record. An abort that arrives while the repair logic closes a run with a
failing read or a parity error, as during the chain shift that ends it,
aborts the test in the same way. A run without either keeps its own status
once its run end is queued for the repair logic, because fuse program
requests can be released from then on.

Repair
------

Repair applies to the SRAM positions of a test's range only. Failing reads
and searches of register files and TCAMs never reach the fault CAM, and the
repair outcome of such a failure is given under Result record. With repair
enabled in the test record, every failing read of an SRAM goes
to the engine's fault CAM as failing (row, bit) pairs, where the row is the
address shifted right by the column bits. Each macro has two spare rows and
four spare columns, less those its existing repair word already uses. A
failing read with row r and failing bits S is handled in this order:

#. Bits covered by a spare column in use are dropped. A read whose row has
   a spare row allocated in this run is dropped.
#. If nothing is left, the read is done.
#. If the distinct bits of row r, those left in the read together with
   those of its CAM entries, exceed the free columns, row r must be
   repaired: it takes a free spare row and its CAM entries
   are deleted. With no free spare row the macro is unrepairable.
#. Otherwise each bit b, in ascending order, is entered as (r, b) unless
   already present. A full CAM (eight entries) overflows and makes the
   macro unrepairable. If the entries of bit b then exceed the free spare
   rows, column b must be repaired: it takes a free spare column and its
   entries are deleted. With no free spare column the macro is
   unrepairable.

When the macro ends, an exhaustive search covers the remaining entries.
The candidate rows are the distinct CAM rows, ordered by their oldest
entry still in the CAM. For n from 0 up to the free spare rows, the n-row subsets are tried
in lexicographic order of their positions in that list. The first subset
whose remaining entries have at most as many distinct bits as free columns
wins, and those bits take columns in ascending order. If none fits, the
macro is unrepairable. The new repair word keeps the existing spares and
fills empty row slots, lowest first, with the must-repair rows and then the
chosen rows, and empty column slots, lowest first, with all new columns
(must-repair and chosen together) in ascending bit order. Row slots that
stay empty in a word that the repair analysis writes are 0, and column slots
that stay empty keep their bits from the stored word. An unrepairable macro
keeps its repair word unchanged. The CAM is cleared at the start of every
macro.

The repair logic of each engine takes one failing read per cycle from the
fail queue. A read changes nothing in the CAM when step 1 or 2 ends it, or
when every bit left after step 1 is already held as an entry of its row,
the entries of that row do not exceed the free spare columns and the
entries of each of those bits do not exceed the free spare rows. Such a
read is taken in one cycle, back to back with the reads around it, and
never stalls the march engine. A read that changes the CAM (an entry added
or deleted, a must-repair row or column, or the macro made unrepairable)
is a CAM write and holds the fail queue for at most 9 cycles. The first
failing read of each macro also counts as a CAM write, because it loads the
macro's repair word into the CAM. It holds the queue for at most 5 more
cycles once the repair RAM grants the read, and the shared RAM port can
keep it waiting up to 24 cycles while every other requester is active.

With repair enabled, a March C- of a 4,096-word macro takes at most
10N + 32 cycles plus 16 cycles for each CAM write from the start of the run
to its last read data, when the repair RAM port is free.

A new repair updates the repair RAM and is shifted into the group's chain
before the test ends, so the second run verifies it. A fuse program request
for it is issued, when ``FUSE_CTRL`` enables programming, only after the
second run has passed. It is discarded when the second run fails or is
aborted, and a repair first allocated in the second run is never programmed.

Repair word
~~~~~~~~~~~

A fuse word and the data of a fuse program request have the 128-bit layout
below. The repair RAM keeps only the repair and the CRC of each macro at the
macro's own address, so a word read back from it has the macro field of
that address and zero reserved bits, and its CRC still covers them.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 12:0, 25:13
     - spare rows 0 and 1: [12] valid, [11:0] row
   * - 34:26, 43:35, 52:44, 61:53
     - spare columns 0 to 3: [8] valid, [7:0] bit
   * - 63:62
     - reserved, 0
   * - 71:64
     - macro, group times 16 plus macro in group
   * - 95:72
     - reserved, 0
   * - 127:96
     - CRC-32 over bytes 0 to 11 (bits [95:0])

The fuse words are checked in the order they are taken. A word is corrupt
when any of the following holds:

- its CRC does not match,
- a reserved bit is set,
- a valid spare column names bit ``MEM_DATA_WIDTH`` (144) or higher,
- a valid spare row has a bit set at or above bit ``MEM_ADDR_WIDTH``,
- the macro field is ``NUM_GROUPS`` times ``GROUP_MACROS`` or more,
- the macro field names a position whose class is not SRAM.

A corrupt word is dropped. It raises the corrupt-fuse fault, is counted in
``FUSE_STATUS`` and changes no repair. Only these fields are checked. The
row or bit of a slot whose valid bit is clear may hold any value and is
kept, and two slots may name the same spare. In the default build the row
field is as wide as ``MEM_ADDR_WIDTH``, so no row fails its check there.

The controller does not know the size of each macro. A valid spare row at or
past the last row of a smaller macro (rows are addresses shifted right by
the test's column bits) passes the checks and is loaded. It takes one of
the macro's spare rows, both in the collar and in the repair analysis, and
never matches an address the macro uses, so it repairs nothing and the
macro has one spare row fewer for new repairs. A spare column at or past
the data width of a narrower macro is loaded in the same way.

A word that passes the checks is compared with the word stored for its
macro earlier in the same load. It replaces that word when every valid
spare of the stored word is also valid in the same slot of the new word,
with the same row or bit. Otherwise the stored word is cleared, so the
macro gets no repair from either word, and the new word counts as corrupt
(fault and ``FUSE_STATUS``). A later word for the macro is compared with
the cleared word, which has no spares, and is loaded. A macro without a
stored word takes its first good word.

The repair RAM checks the CRC of a stored word on every read. A word that
reads back with a bad CRC raises the parity fault at that read and counts as
no stored word. A later fuse word for the macro in the same load is then
taken as its first good word, without the comparison and without counting
as corrupt, and a macro whose stored word still reads back bad gets no
repair from the chain load. The fuse controller must send the
words of one macro in the order in which they were programmed, because a
program request carries the whole word, the spares of the earlier words
included.

Oscillator trim
---------------

A measurement counts the oscillator (or the PLL observation clock) over a
window of 256 to 65,536 reference cycles. Trim mode starts from coarse 0,
fine 64 and the fuse temperature code. For coarse bit b from 4 down to 0 it
sets the bit, takes the median m of three windows, and keeps the bit when m
does not exceed the target count. The temperature code is then taken from
the trim table at the coarse code. The fine search starts at 64 and takes
the median m of five windows twice. After each it adds
floor(((target - m) times reciprocal + 2048) / 4096) to the fine code,
clamped to 0 to 127. A third median of five windows at the final codes is
the tolerance check, so a trim uses 30 windows. The trim passes when the
third median lies within the tolerance of the target. An invalid window
ends the trim as failed with cause invalid window. A trim that fails or is
aborted, by its watchdog included, returns the trim outputs to the fuse
codes. Before a trim has passed the trim outputs carry the fuse codes, and
during a trim they carry its trial codes. A trace never changes the trim
outputs, so they keep the codes of the last passing trim, or the fuse
codes, through every trace however it ends. The trim outputs are registered,
so they follow ``i_fuse_trim`` one cycle late. After every change of the
trial codes the unit waits 64 cycles for the oscillator to settle before
the next window starts. An abort ends the run at once and drops the result
of the window in flight.

Oscillator trace
----------------

A trace measures ``samples`` windows of the oscillator and then ``samples``
windows of the PLL observation clock. The PLL is requested for the PLL
windows, which start only once lock is qualified. Each source is filtered by
the median of its last three windows, so a single outlier is dropped. The
trace fails with cause trace limit at the first filtered count outside its
low and high limits, and with cause invalid window on an invalid window.
Otherwise it passes.

The record carries the trim codes in use, the last filtered count and the
windows used. On a limit fail the count is the failing one. On an invalid
window it is the last filtered count before that window, of either source,
or 0 when the trace has no filtered count yet, and the windows used include
the invalid one.

A lock timeout while the trace waits for lock ends the run at once with
status skipped and cause lock timeout. A loss of lock while the trace holds
the PLL need, in a PLL window or between two of them, ends the run with
status fail and cause lock loss. Neither is retried. The result of a window
in flight is dropped. The record counts only the windows that returned
before the event and gives the last filtered count over them, so after a
lock timeout the count is the last filtered oscillator count. A loss that
arrives while the median of a returned window is being formed waits for that
median, which delays the record by up to three cycles. The oscillator unit
lets go of the PLL need in the cycle after the event reaches it, so the
clock unit completes its restore handshake without a watchdog. An event that
reaches the unit in the cycle its PLL need rises was raised before the need
and leaves the trace running. The clock unit raises the lock-timeout or
lock-loss fault. The fail record of a lock loss also raises the oscillator
test fail fault, and a lock timeout raises no oscillator test fault. A lock
timeout or loss during a trim or during the oscillator windows of a trace
has no effect on the oscillator unit.

Counter domains
---------------

The counters are Gray-coded and sampled in the reference domain through
per-bit synchronizers. The running flag of a counter domain rises 16 counted
cycles after its reset ends, so even a one-cycle reset of a fast clock is
seen by the reference sampler. A window opens at the first sample with the
flag up and is invalid if the flag is seen low at any sample inside it. A
request that is already up when the reference domain leaves reset gets an
invalid reply without a measurement. The design assumes a maximum-skew
constraint on the Gray sampler paths below one period of the fastest
counted clock.
