set results $::env(PNR_RESULTS)
set reports $::env(PNR_REPORTS)

define_corners WC BC
foreach lib $::env(PNR_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(PNR_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set failures {}

# slack at both corners
foreach corner {WC BC} {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts [format "%s corner: worst setup slack %.1f ps, worst hold slack %.1f ps" $corner $setup $hold]
  if {$setup < 0 || $hold < 0} {
    lappend failures "negative slack at the $corner corner"
  }
}

# stated clocks
# Every clock port of the unit carries its clock at the period of the
# requirements (Clocks in the synthesis notes), in picoseconds.
set stated {i_clk {core 2500} i_ref_clk {ref 10000} i_osc_clk {osc 40000} i_pll_obs_clk {pll 2500} i_tck {tck 20000}}
set clock_ports {}
dict for {port clock} $stated {
  if {[llength [get_ports -quiet $port]] == 0} {
    continue
  }
  lappend clock_ports $port
  lassign $clock name period
  set found [get_clocks -quiet $name]
  if {[llength $found] == 0} {
    lappend failures "no clock $name on $port"
    continue
  }
  set sources [lmap pin [get_property $found sources] {get_full_name $pin}]
  set have [get_property $found period]
  puts [format "clock %s on %s: period %.1f ps, stated %d ps" $name [join $sources] $have $period]
  if {[lsearch -exact $sources $port] < 0 || abs($have - $period) > 0.05} {
    lappend failures "clock $name is not on $port at $period ps"
  }
}

# constraints as written with the final database, one statement per entry
set sdc [open $results/6_final.sdc]
set statements [split [regsub -all {\\\n\s*} [read $sdc] { }] "\n"]
close $sdc

# object names of every [get_ports {...}] or like query in a statement
proc named {query statement} {
  set names {}
  foreach {-> group} [regexp -all -inline [format {\[%s \{([^\}]+)\}\]} $query] $statement] {
    lappend names {*}$group
  }
  return $names
}

# port delays
# Every port other than a clock or a supply has a minimum and a maximum delay
# on both edges against a clock. A delay without a clock does not count.
set delays {}
foreach statement $statements {
  if {![regexp {^set_(input|output)_delay } $statement]} {
    continue
  }
  if {![regexp {\s-clock \[get_clocks } $statement]} {
    continue
  }
  set kinds {min max}
  if {[regexp {\s-min\M} $statement] && ![regexp {\s-max\M} $statement]} {
    set kinds min
  } elseif {[regexp {\s-max\M} $statement] && ![regexp {\s-min\M} $statement]} {
    set kinds max
  }
  set edges {rise fall}
  if {[regexp {\s-rise\M} $statement] && ![regexp {\s-fall\M} $statement]} {
    set edges rise
  } elseif {[regexp {\s-fall\M} $statement] && ![regexp {\s-rise\M} $statement]} {
    set edges fall
  }
  foreach name [named get_ports $statement] {
    foreach kind $kinds {
      foreach edge $edges {
        dict set delays $name $kind $edge 1
      }
    }
  }
}
set missing {}
set ports 0
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_ports $name] >= 0} {
    continue
  }
  set bterm [[ord::get_db_block] findBTerm $name]
  if {$bterm ne "NULL" && [lsearch -exact {POWER GROUND} [$bterm getSigType]] >= 0} {
    continue
  }
  incr ports
  foreach kind {min max} {
    foreach edge {rise fall} {
      if {![dict exists $delays $name $kind $edge]} {
        lappend missing "$name ($kind $edge)"
      }
    }
  }
}
puts "port delays: $ports ports other than clocks and supplies, [llength $missing] delays missing"
if {[llength $missing] > 0} {
  puts "ports without a delay: [join [lrange $missing 0 19] {, }]"
  lappend failures "[llength $missing] port delays missing"
}

# timing exceptions
# Only the exceptions of the synthesis notes may appear: the crossing bounds of
# the crossing table at their values, no hold check between two clocks, and
# false paths from the inputs that enter synchronizers and from TRST. Any other
# exception, or a command that moves clock edges or disables arcs, fails.
set bounds {core,ref 10000 ref,core 2500 osc,ref 2500 pll,ref 2500 tck,core 2500 core,tck 20000}
set async_inputs {i_quiesce_ack i_cap_done i_pll_lock i_clk_sel_ack i_dbg_en i_trst_n}
set exceptions 0
set refused {}
foreach statement $statements {
  set statement [regsub -all {\s+} [string trim $statement] { }]
  if {![regexp {^(set_false_path|set_max_delay|set_min_delay|set_multicycle_path|set_clock_groups|set_disable_timing|set_case_analysis|set_clock_latency|set_clock_uncertainty|set_timing_derate|set_max_time_borrow|set_data_check|set_clock_sense|set_sense|set_logic_zero|set_logic_one|set_logic_dc) } $statement]} {
    continue
  }
  incr exceptions
  set clocks [named get_clocks $statement]
  set port_names [named get_ports $statement]
  if {[regexp {^set_max_delay -ignore_clock_latency -from \[get_clocks \{(\w+)\}\] -to \[get_clocks \{(\w+)\}\] ([0-9.]+)$} \
      $statement -> from to value]} {
    if {[dict exists $bounds $from,$to] && abs($value - [dict get $bounds $from,$to]) < 0.05} {
      continue
    }
  } elseif {[regexp {^set_false_path -hold -from \[get_clocks \{(\w+)\}\] -to } $statement -> from]} {
    if {[llength $clocks] > 1 && [lsearch -exact [lrange $clocks 1 end] $from] < 0
        && [llength $port_names] == 0 && ![regexp {get_pins|get_cells|get_nets|-through} $statement]} {
      continue
    }
  } elseif {[regexp {^set_false_path -from } $statement] && [llength $port_names] > 0
      && ![regexp {get_pins|get_cells|get_nets|get_clocks|-through|-to|-setup|-hold} $statement]} {
    set known 1
    foreach name $port_names {
      if {[lsearch -exact $async_inputs [regsub {\[\d+\]$} $name {}]] < 0} {
        set known 0
      }
    }
    if {$known} {
      continue
    }
  }
  lappend refused $statement
}
puts "timing exceptions: $exceptions, [llength $refused] not in the synthesis notes"
foreach statement [lrange $refused 0 9] {
  puts "  $statement"
}
if {[llength $refused] > 0} {
  lappend failures "[llength $refused] timing exceptions not in the synthesis notes"
}

# clock domain crossings
# Every register input that a register of another clock reaches is a crossing
# endpoint, found from the netlist, and must be timed under a crossing bound of
# the constraints. An endpoint that a false path or a clock group takes out of
# timing, or that is timed as if its clocks were related, fails here.
set crossings {}
if {[llength [all_clocks]] > 1} {
  foreach to [all_clocks] {
    foreach pin [all_registers -clock $to -data_pins] {
      foreach start [get_fanin -to $pin -flat -startpoints_only] {
        foreach from [get_property $start clocks] {
          if {$from ne $to} {
            dict set crossings "[get_name $from] [get_name $to]" [get_full_name $pin] 1
          }
        }
      }
    }
  }
}
dict for {pair pins} $crossings {
  lassign $pair from to
  set worst {}
  set unbounded 0
  foreach name [dict keys $pins] {
    set ends [find_timing_paths -from [get_clocks $from] -to [get_pins $name] -path_delay max \
      -unconstrained -group_path_count 1 -endpoint_path_count 1]
    set end [lindex $ends 0]
    if {$end eq {} || ![$end is_path_delay] || [$end is_unconstrained]} {
      incr unbounded
      puts "crossing $from to $to: no bound at $name"
    } elseif {$worst eq {} || [$end slack] < $worst} {
      set worst [$end slack]
    }
  }
  set count [dict size $pins]
  if {$worst eq {}} {
    puts "crossing $from to $to: $count endpoints, none bounded"
  } else {
    puts [format "crossing %s to %s: %d endpoints, %d bounded, worst slack %.1f ps" $from $to $count \
      [expr {$count - $unbounded}] [expr {$worst * 1e12}]]
  }
  if {$unbounded > 0} {
    lappend failures "$unbounded endpoints of the crossing $from to $to without a bound"
  }
}

# endpoints without a timing check
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints
set unconstrained [string trim [sta::redirect_string_end]]
if {$unconstrained ne {}} {
  puts $unconstrained
  lappend failures "unconstrained endpoints"
} else {
  puts "unconstrained endpoints: none"
}

# clock insertion, the spread is the error of the port delays
foreach clock [all_clocks] {
  foreach corner {WC BC} {
    puts "[get_name $clock] clock at the $corner corner"
    report_clock_latency -clocks $clock -scenes $corner -digits 1
  }
}

# reference pins of the port delays, early and late arrival at each corner
proc clock_arrival {clock pin corner delay} {
  sta::redirect_string_begin
  report_checks -from $pin -to [get_clocks $clock] -corner $corner -path_delay $delay -format full_clock_expanded
  set report [sta::redirect_string_end]
  set name [get_full_name $pin]
  foreach line [split $report "\n"] {
    set fields [regexp -inline -all {\S+} $line]
    if {[lindex $fields 3] eq $name} {
      return [lindex $fields 1]
    }
  }
  return {}
}

set references {}
foreach statement $statements {
  if {[regexp {\-clock \[get_clocks \{([^\}]+)\}\].*-reference_pin \[get_pins \{([^\}]+)\}\]} $statement -> clock pin]} {
    dict set references $clock $pin
  }
}
dict for {clock name} $references {
  set pin [get_pins $name]
  foreach corner {WC BC} {
    set early [clock_arrival $clock $pin $corner min]
    set late [clock_arrival $clock $pin $corner max]
    if {$early eq {} || $late eq {}} {
      puts "$clock reference pin $name at the $corner corner: no path from it"
    } else {
      puts [format "%s reference pin %s at the %s corner: early %.1f ps, late %.1f ps" $clock $name $corner $early $late]
    }
  }
}

# routing
set block [ord::get_db_block]
set unrouted 0
set routed 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  incr signal_nets
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {[$net getWire] ne "NULL"} {
    incr routed
  } elseif {$terms > 1} {
    incr unrouted
  }
}
set violations 0
set drc [open $reports/5_route_drc.rpt]
foreach line [split [read $drc] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr violations
  }
}
close $drc
puts "nets: $signal_nets, unrouted: $unrouted, router DRC violations: $violations"
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}
if {$violations > 0} {
  lappend failures "$violations router DRC violations"
}

# parasitics
# The slacks above hold only if the extracted parasitics cover every routed net.
set spef [open $results/6_final.spef]
set extracted [llength [regexp -all -inline -line {^\*D_NET } [read $spef]]]
close $spef
puts "parasitics: $extracted nets extracted, $routed nets routed"
if {$extracted < $routed} {
  lappend failures "parasitics of [expr {$routed - $extracted}] routed nets missing"
}

if {[llength $failures] > 0} {
  puts "error: [join $failures {, }]"
  exit 1
}
puts "result: pass"
