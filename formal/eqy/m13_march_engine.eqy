# m13 of the mutant table: the detail of the first failing read is cleared in
# every idle cycle and on any start, state_r == ENGINE_IDLE || i_start_valid.
# The detail is read only when a completion is built at the end of a run, and
# a run starts in the idle state, where both versions clear it, so the
# difference stays in the idle state. The engine is proved behind the slot
# rule of the interface (a start only while the slot is idle), which the
# harness mbst_eqy_march_slot applies to the slot ports of both versions.
# Without that rule the mutant is visible, because a start in mid-run clears
# the detail of the running test. The engine's other inputs are left free,
# which covers whatever the rest of the unit drives on them.
# Run from the repository root: eqy -f -j 8 -d build/eqy/m13 formal/eqy/m13_march_engine.eqy

# The simulated reset cycle writes each version's reset state back as its
# initial state, so the proof covers every input sequence from reset on.
# Registers without a reset keep no initial value.
[gold]
read_slang -DSYNTHESIS --top mbst_eqy_march_slot rtl/common/mbst_pkg.sv rtl/march/mbst_march_builtin.sv rtl/march/mbst_march_issue.sv rtl/march/mbst_march_engine.sv formal/eqy/mbst_eqy_march_slot.sv
prep -top mbst_eqy_march_slot
flatten
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_eqy_march_slot

[gate]
!python3 formal/eqy/mutant.py m13 build/eqy/gates/m13/mbst_march_engine.sv
read_slang -DSYNTHESIS --top mbst_eqy_march_slot rtl/common/mbst_pkg.sv rtl/march/mbst_march_builtin.sv rtl/march/mbst_march_issue.sv build/eqy/gates/m13/mbst_march_engine.sv formal/eqy/mbst_eqy_march_slot.sv
prep -top mbst_eqy_march_slot
flatten
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_eqy_march_slot

# The detail registers differ in the idle state, so they stay inside the
# partition of the completion, together with the state register, the slot
# flag of the harness and the completion valid that clears it.
[match mbst_eqy_march_slot]
gold-nomatch u_engine.detail*
gate-nomatch u_engine.detail*
gold-nomatch u_engine.done_nxt
gate-nomatch u_engine.done_nxt
gold-nomatch u_engine.state_r
gate-nomatch u_engine.state_r
gold-nomatch u_engine.state_nxt
gate-nomatch u_engine.state_nxt
gold-nomatch busy_r
gate-nomatch busy_r
gold-nomatch start_valid
gate-nomatch start_valid
gold-nomatch u_engine.i_start_valid
gate-nomatch u_engine.i_start_valid

[partition mbst_eqy_march_slot]
sticky o_done_valid
sticky u_engine.done_valid_r
sticky u_engine.o_done_valid

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
