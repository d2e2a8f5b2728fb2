# m77 of the mutant table: the pattern count of an interval compared with
# less-or-equal, natural = (rest <= span) ? rest : span. The two versions
# differ only where rest equals span, and there both arms of the selection
# carry the same value, so the mutant is the same function.
# Run from the repository root: eqy -f -j 8 -d build/eqy/m77 formal/eqy/m77_dump.eqy

# The simulated reset cycle writes each version's reset state back as its
# initial state, so the proof covers every input sequence from reset on.
# Registers without a reset keep no initial value.
[gold]
read_slang -DSYNTHESIS --top mbst_dump rtl/common/mbst_pkg.sv rtl/common/mbst_ram_1r1w.sv rtl/dump/mbst_dump_fifo.sv rtl/dump/mbst_dump_axi.sv rtl/dump/mbst_dump.sv
prep -top mbst_dump
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_dump

[gate]
!python3 formal/eqy/mutant.py m77 build/eqy/gates/m77/mbst_dump.sv
read_slang -DSYNTHESIS --top mbst_dump rtl/common/mbst_pkg.sv rtl/common/mbst_ram_1r1w.sv rtl/dump/mbst_dump_fifo.sv rtl/dump/mbst_dump_axi.sv build/eqy/gates/m77/mbst_dump.sv
prep -top mbst_dump
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w mbst_dump

[strategy sat]
use sat
depth 1
