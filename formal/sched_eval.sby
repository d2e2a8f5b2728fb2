[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_sched_eval mbst_pkg.sv mbst_sched_eval.sv mbst_formal_sched_eval.sv
prep -top mbst_formal_sched_eval

[files]
../rtl/common/mbst_pkg.sv
../rtl/sched/mbst_sched_eval.sv
mbst_formal_sched_eval.sv
