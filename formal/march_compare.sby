[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 12
timeout 300

[engines]
smtbmc boolector

[script]
read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_march_compare mbst_pkg.sv mbst_march_compare.sv mbst_formal_march_compare.sv
prep -top mbst_formal_march_compare

[files]
../rtl/common/mbst_pkg.sv
../rtl/march/mbst_march_compare.sv
mbst_formal_march_compare.sv
