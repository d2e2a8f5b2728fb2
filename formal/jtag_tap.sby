[tasks]
control pdr control_checks
tdo pdr tdo_check
value pdr value_check
bridge pdr bridge_rule
cover reach

[options]
pdr: mode prove
reach: mode cover
reach: depth 40
multiclock on
timeout 300

[engines]
pdr: abc dc2; scorr; pdr
reach: smtbmc boolector

[script]
read_verilog -formal -sv mbst_formal_jtag_tap_clock.sv
read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_jtag_tap mbst_pkg.sv mbst_sync.sv mbst_reset_sync.sv mbst_jtag_tap.sv mbst_jtag_dr.sv mbst_jtag_bridge_tck.sv mbst_formal_jtag_tap.sv
prep -top mbst_formal_jtag_tap
control_checks: chformal -assert -remove c:bridge_status_rule c:tdo_match c:value_match
tdo_check: chformal -assert -remove c:idcode_default c:state_match c:instruction_match c:tdo_en_match c:capture_match c:update_match c:value_match c:busy_clear_match c:reset_in_trst c:reset_after_five c:tdo_off_in_trst c:bridge_status_rule
value_check: chformal -assert -remove c:idcode_default c:state_match c:instruction_match c:tdo_match c:tdo_en_match c:capture_match c:update_match c:busy_clear_match c:reset_in_trst c:reset_after_five c:tdo_off_in_trst c:bridge_status_rule
bridge_rule: chformal -assert -remove c:idcode_default c:state_match c:instruction_match c:tdo_match c:tdo_en_match c:capture_match c:update_match c:value_match c:busy_clear_match c:reset_in_trst c:reset_after_five c:tdo_off_in_trst

[files]
../rtl/common/mbst_pkg.sv
../rtl/jtag/mbst_jtag_tap.sv
../rtl/jtag/mbst_jtag_dr.sv
../rtl/jtag/mbst_jtag_bridge_tck.sv
../rtl/common/mbst_sync.sv
../rtl/common/mbst_reset_sync.sv
mbst_formal_jtag_tap_clock.sv
mbst_formal_jtag_tap.sv
