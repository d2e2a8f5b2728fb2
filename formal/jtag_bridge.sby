[tasks]
protocol scaled bmc protocol_checks
held scaled bmc held_check
trst trst_build bmc trst_check
cover scaled reach

[options]
bmc: mode bmc
reach: mode cover
protocol: depth 64
held: depth 64
trst: depth 12
cover: depth 64
multiclock on
timeout 300

[engines]
bmc: abc bmc3
reach: smtbmc boolector

[script]
read_verilog -formal -sv mbst_formal_jtag_bridge_clocks.sv
scaled: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_jtag_bridge -G RATIO=2 -G HOLDOFF_CYCLES=6 -G CHECK_TRST=0 mbst_pkg.sv mbst_sync.sv mbst_reset_sync.sv mbst_jtag_bridge_tck.sv mbst_jtag_bridge_core.sv mbst_formal_jtag_bridge.sv
trst_build: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_jtag_bridge -G RATIO=2 -G HOLDOFF_CYCLES=6 mbst_pkg.sv mbst_sync.sv mbst_reset_sync.sv mbst_jtag_bridge_tck.sv mbst_jtag_bridge_core.sv mbst_formal_jtag_bridge.sv
prep -top mbst_formal_jtag_bridge
protocol_checks: chformal -assert -remove c:answer_held
held_check: chformal -assert -remove c:answer_once c:answer_own_ack c:answer_value c:answer_in_bound c:request_payload_loaded c:request_payload_kept c:access_after_request c:access_once c:access_payload c:payload_held
trst_check: chformal -assert -remove c:answer_once c:answer_own_ack c:answer_value c:answer_in_bound c:request_payload_loaded c:request_payload_kept c:access_after_request c:access_once c:access_payload c:payload_held c:answer_held

[files]
../rtl/common/mbst_pkg.sv
../rtl/common/mbst_sync.sv
../rtl/common/mbst_reset_sync.sv
../rtl/jtag/mbst_jtag_bridge_tck.sv
../rtl/jtag/mbst_jtag_bridge_core.sv
mbst_formal_jtag_bridge_clocks.sv
mbst_formal_jtag_bridge.sv
