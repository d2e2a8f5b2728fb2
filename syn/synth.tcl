yosys -import

# One unit of mbst_top per run, so the units can be mapped in parallel. The
# run for "top" maps the top level with every unit left as a black box.
set top mbst_top
set units {regs boot sched fault part clk prpg resp dump march bira osc jtag}
set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)
set libs $::env(SYN_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set seq_lib [lsearch -inline $libs *SEQ*]

set lib_args {}
foreach lib [concat $libs $macro_libs] {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $::env(SYN_DONT_USE) {
  lappend dont_use_args -dont_use $cell
}

# macros as black boxes
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs {*}$macro_libs

# elaborate the whole top, so every unit gets the parameters of its instance
read_slang -D SYNTHESIS -D MBST_ASAP7_MACROS --keep-hierarchy --ignore-assertions \
  --top $top -f rtl/mbst.f
setattr -unset init
hierarchy -check -top $top

if {$unit eq "top"} {
  set module $top
  foreach other $units {
    blackbox "mbst_${other}\$${top}.u_${other}"
  }
} else {
  set module "mbst_${unit}\$${top}.u_${unit}"
  hierarchy -top $module
}

synth -top $module -flatten -noabc

# name flops after their registers, so timing reports show them
yosys rename -wire
dfflibmap -liberty $seq_lib {*}$dont_use_args
opt

set constr [open $out/$unit.constr w]
puts $constr "set_driving_cell $::env(SYN_DRIVER_CELL)"
puts $constr "set_load $::env(SYN_LOAD)"
close $constr
abc {*}$lib_args {*}$dont_use_args -constr $out/$unit.constr -D $::env(SYN_PERIOD)

splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$::env(SYN_TIEHI) -locell {*}$::env(SYN_TIELO)
check -assert -mapped

write_verilog -noattr -nohex -nodec $out/$unit.v

# summary line: cells, flops and area
set report [tee -q -o $out/$unit.stat -s result.string stat {*}$lib_args $module]
set cells 0
set area 0.0
set flops 0
regexp {\n\s*(\d+)\s+[0-9.E+-]+\s+cells\n} $report -> cells
regexp {Chip area for module [^:]*: ([0-9.]+)} $report -> area
foreach {-> count} [regexp -all -inline {\n\s*(\d+)\s+[0-9.E+-]+\s+DFF\S*} $report] {
  incr flops $count
}
set summary [open $out/$unit.summary w]
puts $summary [format "%-8s %9d %8d %12.1f" $unit $cells $flops $area]
close $summary
