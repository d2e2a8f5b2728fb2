set unit $::env(STA_UNIT)
set out $::env(STA_OUT)
set count $::env(STA_PATHS)

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design "mbst_${unit}\$mbst_top.u_${unit}"
read_sdc syn/constraint.sdc

set_false_path -from [get_ports -quiet {i_rst_n i_ref_rst_n i_osc_rst_n i_pll_obs_rst_n}]

# register paths apart from the paths through ports
group_path -name internal -from [all_registers -clock_pins] -to [all_registers -data_pins]
group_path -name inputs -from [all_inputs]
group_path -name outputs -to [all_outputs]

puts "worst setup paths of mbst_$unit, slow corner, before placement (ps)"
report_checks -path_delay max -group_path_count $count -endpoint_path_count 1 -format end
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1

report_checks -path_delay max -group_path_count $count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/${unit}_setup_paths.txt
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 -format end \
  > $out/${unit}_setup_endpoints.txt
