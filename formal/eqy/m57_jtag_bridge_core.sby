# m57 of the mutant table: the data of the disabled answer in the core half
# of the JTAG bridge, data: '1. The answer reaches the ports of mbst_jtag only
# through the tck half, which loads status_r and data_r together when it
# takes the answer and shows data_r (the capture data of DBG_ACCESS, shifted
# out on TDO) only while status_r is done, so the data of any other answer is
# never seen, and the next take replaces it.
# eqy cannot match the answer register, whose data differs at the ports of
# the core half. This miter runs both versions of the core half on the same
# inputs and proves, for every input sequence from reset on, that the
# acknowledge, the register block port and the answer status (the reset
# flag standing for the reset status) are equal and
# that the answer data is equal whenever the status is done.
# Run from the repository root:
# python3 formal/eqy/mutant.py m57 build/eqy/gates/m57/mbst_jtag_bridge_core.sv && sby -f --prefix build/eqy/m57 formal/eqy/m57_jtag_bridge_core.sby

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

# The files are named from the repository root. Each version is flattened
# and renamed before the next is read, because both define
# mbst_jtag_bridge_core and its synchronizers.
[script]
read_slang -DSYNTHESIS --top mbst_jtag_bridge_core mbst_pkg.sv mbst_sync.sv gold/mbst_jtag_bridge_core.sv
hierarchy -top mbst_jtag_bridge_core
flatten
design -stash gold
read_slang -DSYNTHESIS --top mbst_jtag_bridge_core mbst_pkg.sv mbst_sync.sv gate/mbst_jtag_bridge_core.sv
hierarchy -top mbst_jtag_bridge_core
flatten
design -stash gate
design -copy-from gold -as mbst_jtag_bridge_core_gold mbst_jtag_bridge_core
design -copy-from gate -as mbst_jtag_bridge_core_gate mbst_jtag_bridge_core
read_verilog -sv -formal mbst_eqy_jtag_bridge_miter.sv
prep -top mbst_eqy_jtag_bridge_miter

[files]
rtl/common/mbst_pkg.sv
rtl/common/mbst_sync.sv
gold/mbst_jtag_bridge_core.sv rtl/jtag/mbst_jtag_bridge_core.sv
gate/mbst_jtag_bridge_core.sv build/eqy/gates/m57/mbst_jtag_bridge_core.sv
formal/eqy/mbst_eqy_jtag_bridge_miter.sv
