# Times are in picoseconds, the unit of the ASAP7 libraries. The file also
# constrains a single unit taken as the top, so every port lookup tolerates
# ports that the current top does not have.

set clock_ports {i_clk i_ref_clk i_osc_clk i_pll_obs_clk i_tck}

# clocks
proc add_clock {name port period} {
  set pin [get_ports -quiet $port]
  if {[llength $pin] > 0} {
    create_clock -name $name -period $period $pin
  }
}

add_clock core i_clk 2500
add_clock ref i_ref_clk 10000
add_clock pll i_pll_obs_clk 2500

# The RC oscillator is nominally 25 MHz and runs faster at the fast corner and
# at the top trim codes. Its domain holds only the Gray-coded counter, the same
# design that meets the 2.5 ns PLL clock, so 40 ns leaves room for any trim.
add_clock osc i_osc_clk 40000

# JTAG runs at 50 MHz at most and may stop at either level.
add_clock tck i_tck 20000

# port delays
# The maximum delays leave 70% of the cycle to the block, and the minimum
# output delay of zero means the receiver's hold time is covered by its own
# wire.
#
# The delays refer to the clock pin of one of the unit's own flops of the
# same clock, not to the clock port. At the chip level the flops that launch
# a unit's inputs and capture its outputs hang from the same balanced tree as
# the unit's flops, and the reference pin gives the port delays the insertion
# of the unit's tree at each corner, 0 with ideal clocks before clock tree
# synthesis. Referred to the port edge, that insertion showed as -271 to
# -385 ps of hold slack on every input path of the larger units.
# The minimum input delay of 30 ps is the launching flop's clock-to-output,
# below the 32 ps of DFFHQNx1 at the fast corner.
proc reference_pin {clock} {
  set pins {}
  foreach pin [all_registers -rise_clock [get_clocks $clock] -clock_pins] {
    lappend pins [list [get_full_name $pin] $pin]
  }
  if {[llength $pins] == 0} {
    return {}
  }
  return [lindex [lsort -index 0 $pins] 0 1]
}

proc port_delays {clock ports max_in min_in max_out min_out} {
  if {[llength [get_clocks -quiet $clock]] == 0} {
    return
  }
  set inputs {}
  set outputs {}
  foreach port [get_ports -quiet $ports] {
    set name [get_full_name $port]
    if {[lsearch -exact $::clock_ports $name] >= 0} {
      continue
    }
    if {[get_property $port direction] == "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  set reference {}
  set pin [reference_pin $clock]
  if {[llength $pin] > 0} {
    set reference [list -reference_pin $pin]
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max $max_in {*}$reference $inputs
    set_input_delay -clock $clock -min $min_in {*}$reference $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max $max_out {*}$reference $outputs
    set_output_delay -clock $clock -min $min_out {*}$reference $outputs
  }
}

set counter_resets {i_ref_rst_n i_osc_rst_n i_pll_obs_rst_n}
set tck_ports {i_tms i_tdi i_trst_n o_tdo o_tdo_en}
set core_ports {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {[lsearch -exact $counter_resets $name] < 0 && [lsearch -exact $tck_ports $name] < 0} {
    lappend core_ports $port
  }
}

port_delays core $core_ports 750 30 750 0
port_delays ref i_ref_rst_n 3000 30 3000 0
port_delays osc i_osc_rst_n 12000 30 12000 0
port_delays pll i_pll_obs_rst_n 750 30 750 0

# TMS and TDI are sampled at the rising edge of TCK. TDO and its enable are
# launched at the falling edge and the debugger samples them at the next
# rising edge, so the output delays refer to the rising edge and leave the
# block half a period less the delay.
port_delays tck $tck_ports 6000 30 6000 0

# clock domain crossings
# The five clocks come from independent sources, so no crossing has a clock
# relationship to be timed by. Every crossing path ends in a synchronizer or in
# a register that loads only after a synchronized request or acknowledge, and
# is bounded as a data path instead, without clock latency and without a hold
# check. A Gray count sampled in ref is a single count step only while its
# bits and running flag arrive within one period of the fastest counted clock.
# The window result and the debug request payload are taken at least two core
# cycles after they launch, and the window command and the debug answer at
# least two cycles of the receiving clock, so each gets one receiving period.
# Any other pair of clocks must have no path, which the layout check enforces.
set crossing_bounds {
  osc ref 2500
  pll ref 2500
  ref core 2500
  tck core 2500
  core ref 10000
  core tck 20000
}
proc clock_exists {clock} {
  return [expr {[llength [get_clocks -quiet $clock]] > 0}]
}
foreach {from to bound} $crossing_bounds {
  if {[clock_exists $from] && [clock_exists $to]} {
    set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $bound
  }
}
foreach from {core ref osc pll tck} {
  foreach to {core ref osc pll tck} {
    if {$from ne $to && [clock_exists $from] && [clock_exists $to]} {
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# asynchronous inputs
# Quiesce acknowledge, capture done, PLL lock, clock-select acknowledge and
# debug enable change at any time and enter two-stage synchronizers, so the
# path from the port to the first stage is not timed.
set async_inputs [get_ports -quiet {i_quiesce_ack* i_cap_done* i_pll_lock i_clk_sel_ack i_dbg_en}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# TRST is an asynchronous reset that the debugger drives without regard to
# TCK, so its paths are not timed. The bridge flops see its release through a
# reset synchronizer on TCK. The TAP state and instruction flops take it
# directly, and a release close to a TCK edge is harmless, because TMS is high
# at the release and Test-Logic-Reset with TMS high loads the reset values
# again.
set tck_reset [get_ports -quiet i_trst_n]
if {[llength $tck_reset] > 0} {
  set_false_path -from $tck_reset
}
