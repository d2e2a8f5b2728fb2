# m19 of the mutant table: the reset value of the quiesce debounce count,
# debounce_r <= '1. The count is reloaded from the configuration in every
# cycle outside PART_ON_QUIESCE and read only in that state, which is at
# least two cycles away from reset (PART_HELD, then PART_FUNCTIONAL on the
# release), so the reset value never reaches an output. The mutated line
# exists only with ONLINE_EN = 1, the build proved here.
# Run from the repository root: eqy -f -j 8 -d build/eqy/m19 formal/eqy/m19_part_channel.eqy

# The simulated reset cycle writes each version's reset state back as its
# initial state, so the proof covers every input sequence from reset on.
# Registers without a reset keep no initial value.
[gold]
read_slang -DSYNTHESIS --top mbst_part_channel rtl/common/mbst_pkg.sv rtl/part/mbst_part_channel.sv
prep -top mbst_part_channel
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_part_channel

[gate]
!python3 formal/eqy/mutant.py m19 build/eqy/gates/m19/mbst_part_channel.sv
read_slang -DSYNTHESIS --top mbst_part_channel rtl/common/mbst_pkg.sv build/eqy/gates/m19/mbst_part_channel.sv
prep -top mbst_part_channel
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_part_channel

# The count and the signals computed from it differ right after reset, so
# they stay inside the partitions of their readers, together with the state
# register that decides when they are read.
[match mbst_part_channel]
gold-nomatch g_quiesce.debounce_r
gate-nomatch g_quiesce.debounce_r
gold-nomatch g_quiesce.debounce_nxt
gate-nomatch g_quiesce.debounce_nxt
gold-nomatch quiesce_done
gate-nomatch quiesce_done
gold-nomatch state_r
gate-nomatch state_r
gold-nomatch state_nxt
gate-nomatch state_nxt

[strategy sat]
use sat
depth 1

# Every register of the channel has a reset, so the simulated reset gives
# them all a defined start, and the proof runs without x modelling, which
# would slow the property search down past any useful time.
[strategy pdr]
use sby
engine abc pdr
xprop off
