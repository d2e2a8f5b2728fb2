[tasks]
prove tied
cover tied
debug_prove debug
debug_cover debug

[options]
prove: mode prove
debug_prove: mode prove
prove: depth 4
debug_prove: depth 4
cover: mode cover
debug_cover: mode cover
cover: depth 24
debug_cover: depth 24
timeout 300

[engines]
smtbmc yices

[script]
tied: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_regs mbst_pkg.sv mbst_ram_1r1w.sv mbst_result_queue.sv mbst_regs.sv mbst_formal_queue_token.sv mbst_formal_regs.sv
debug: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_regs -G DEBUG_PORT=1 mbst_pkg.sv mbst_ram_1r1w.sv mbst_result_queue.sv mbst_regs.sv mbst_formal_queue_token.sv mbst_formal_regs.sv
prep -top mbst_formal_regs

[files]
../rtl/common/mbst_pkg.sv
../rtl/common/mbst_ram_1r1w.sv
../rtl/regs/mbst_result_queue.sv
../rtl/regs/mbst_regs.sv
mbst_formal_queue_token.sv
mbst_formal_regs.sv
