[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_march_engine mbst_pkg.sv mbst_march_builtin.sv mbst_march_issue.sv mbst_march_engine.sv mbst_formal_march_engine.sv
prep -top mbst_formal_march_engine

[files]
../rtl/common/mbst_pkg.sv
../rtl/march/mbst_march_builtin.sv
../rtl/march/mbst_march_issue.sv
../rtl/march/mbst_march_engine.sv
mbst_formal_march_engine.sv
