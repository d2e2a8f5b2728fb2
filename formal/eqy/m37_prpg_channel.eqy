# m37 of the mutant table: the reset value of the one-flop chain flag,
# single_r <= 1'b1. The flag is loaded from the chain length at every start,
# where the start's own value is used in the same cycle, and it is read
# otherwise only when a capture is acknowledged, which happens only after a
# start, so its reset value never reaches an output.
# Run from the repository root: eqy -f -j 8 -d build/eqy/m37 formal/eqy/m37_prpg_channel.eqy

# The simulated reset cycle writes each version's reset state back as its
# initial state, so the proof covers every input sequence from reset on.
# Registers without a reset keep no initial value.
[gold]
read_slang -DSYNTHESIS --top mbst_prpg_channel rtl/common/mbst_pkg.sv rtl/prpg/mbst_phase_pkg.sv rtl/prpg/mbst_prpg_channel.sv
prep -top mbst_prpg_channel
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_prpg_channel

[gate]
!python3 formal/eqy/mutant.py m37 build/eqy/gates/m37/mbst_prpg_channel.sv
read_slang -DSYNTHESIS --top mbst_prpg_channel rtl/common/mbst_pkg.sv rtl/prpg/mbst_phase_pkg.sv build/eqy/gates/m37/mbst_prpg_channel.sv
prep -top mbst_prpg_channel
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_prpg_channel

# The register and its next value differ until the first start, so they stay
# inside the partitions of their readers, together with the state register
# that decides when they are read and the step decisions that move it, so
# that the state leaves idle only on a start.
[match mbst_prpg_channel]
gold-nomatch single_r
gate-nomatch single_r
gold-nomatch single_nxt
gate-nomatch single_nxt

gold-nomatch state_r
gate-nomatch state_r
gold-nomatch state_nxt
gate-nomatch state_nxt
gold-nomatch pattern_begin
gate-nomatch pattern_begin
gold-nomatch finish
gate-nomatch finish
gold-nomatch strobe
gate-nomatch strobe
gold-nomatch launch
gate-nomatch launch

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
xprop off
