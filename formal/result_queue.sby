[tasks]
contract contract_env
free free_env
cover free_env

[options]
contract: mode prove
free: mode prove
cover: mode cover
contract: depth 4
free: depth 4
cover: depth 70
timeout 300

[engines]
smtbmc yices

[script]
contract_env: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_result_queue mbst_pkg.sv mbst_ram_1r1w.sv mbst_result_queue.sv mbst_formal_queue_token.sv mbst_formal_result_queue.sv
free_env: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_result_queue -G CONTRACT_ENV=0 mbst_pkg.sv mbst_ram_1r1w.sv mbst_result_queue.sv mbst_formal_queue_token.sv mbst_formal_result_queue.sv
prep -top mbst_formal_result_queue

[files]
../rtl/common/mbst_pkg.sv
../rtl/common/mbst_ram_1r1w.sv
../rtl/regs/mbst_result_queue.sv
mbst_formal_queue_token.sv
mbst_formal_result_queue.sv
