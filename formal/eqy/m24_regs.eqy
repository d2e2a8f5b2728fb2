# m24 of the mutant table: the reset value of the registered parity
# mismatch, mismatch_r <= 1'b1. The only reader is the parity event, the rise
# of the mismatch. In the first cycle after reset the configuration and its
# parity bit hold their reset values, which agree, so the mismatch is low
# there whatever the reset value of mismatch_r, and from the next cycle on
# mismatch_r is the same in both.
# Run from the repository root: eqy -f -j 8 -d build/eqy/m24 formal/eqy/m24_regs.eqy

# The simulated reset cycle writes each version's reset state back as its
# initial state, so the proof covers every input sequence from reset on.
# Registers without a reset keep no initial value.
[gold]
read_slang -DSYNTHESIS --top mbst_regs rtl/common/mbst_pkg.sv rtl/common/mbst_ram_1r1w.sv rtl/regs/mbst_result_queue.sv rtl/regs/mbst_regs.sv
prep -top mbst_regs
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_regs

[gate]
!python3 formal/eqy/mutant.py m24 build/eqy/gates/m24/mbst_regs.sv
read_slang -DSYNTHESIS --top mbst_regs rtl/common/mbst_pkg.sv rtl/common/mbst_ram_1r1w.sv rtl/regs/mbst_result_queue.sv build/eqy/gates/m24/mbst_regs.sv
prep -top mbst_regs
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_regs

# The registered mismatch differs in the reset state, so it and the
# mismatch stay inside the partition of the parity event, which also takes
# in the logic of the configuration, the dump registers and the parity bit
# that it reads. Their register views are kept in the partition too,
# because the partitioner otherwise leaves part of the configuration
# outside as a free input.
[match mbst_regs]
gold-nomatch mismatch_r
gate-nomatch mismatch_r
gold-nomatch mismatch
gate-nomatch mismatch

[partition mbst_regs]
sticky config_r
sticky config_view
sticky o_config
sticky dump_r
sticky dump_view
sticky o_dump_config
sticky parity_r

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
