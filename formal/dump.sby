[tasks]
prove
order
cover

[options]
prove: mode prove
prove: depth 3
order: mode prove
order: depth 2
cover: mode cover
cover: depth 40
timeout 900

[engines]
~order: smtbmc boolector
order: smtbmc yices

[script]
prove: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_dump -G ORDER_CHECKS=0 mbst_pkg.sv mbst_ram_1r1w.sv mbst_dump_fifo.sv mbst_dump_axi.sv mbst_dump.sv mbst_formal_dump.sv
order: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_dump mbst_pkg.sv mbst_ram_1r1w.sv mbst_dump_fifo.sv mbst_dump_axi.sv mbst_dump.sv mbst_formal_dump.sv
cover: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_dump -G NARROW_ENV=1 -G ORDER_CHECKS=0 mbst_pkg.sv mbst_ram_1r1w.sv mbst_dump_fifo.sv mbst_dump_axi.sv mbst_dump.sv mbst_formal_dump.sv
cover: chformal -assert -remove
prep -top mbst_formal_dump

[files]
../rtl/common/mbst_pkg.sv
../rtl/common/mbst_ram_1r1w.sv
../rtl/dump/mbst_dump_fifo.sv
../rtl/dump/mbst_dump_axi.sv
../rtl/dump/mbst_dump.sv
mbst_formal_dump.sv
