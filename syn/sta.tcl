set top mbst_top
set units {regs boot sched fault part clk prpg resp dump march bira osc jtag}
set out $::env(STA_OUT)

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $top
read_sdc syn/constraint.sdc

# Before placement every reset net drives all flops of its domain without a
# buffer, so paths from the resets are timed only after placement.
set_false_path -from [get_ports {i_rst_n i_ref_rst_n i_osc_rst_n i_pll_obs_rst_n i_trst_n}]

# one path group per unit, by the unit of the endpoint
foreach unit $units {
  group_path -name $unit -to [get_cells u_$unit/*]
}

puts "worst setup path per unit, slow corner, before placement (ps)"
report_checks -path_delay max -group_path_count 1 -format end
puts "worst hold path per unit, ideal clocks (ps)"
report_checks -path_delay min -group_path_count 1 -format end
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1

report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1 \
  > $out/setup_paths.txt
report_checks -path_delay min -group_path_count 1 -digits 1 > $out/hold_paths.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end \
  > $out/setup_endpoints.txt
