[tasks]
online online_build
offline offline_build
cover online_build

[options]
online: mode prove
offline: mode prove
cover: mode cover
online: depth 4
offline: depth 4
cover: depth 24
timeout 300

[engines]
smtbmc yices

[script]
online_build: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_part mbst_pkg.sv mbst_sync.sv mbst_part_channel.sv mbst_part.sv mbst_formal_part.sv
offline_build: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_part -G ONLINE_EN=0 mbst_pkg.sv mbst_sync.sv mbst_part_channel.sv mbst_part.sv mbst_formal_part.sv
prep -top mbst_formal_part

[files]
../rtl/common/mbst_pkg.sv
../rtl/common/mbst_sync.sv
../rtl/part/mbst_part_channel.sv
../rtl/part/mbst_part.sv
mbst_formal_part.sv
