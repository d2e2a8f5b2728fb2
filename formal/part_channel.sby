[tasks]
online online_build
offline offline_build
cover online_build

[options]
online: mode prove
offline: mode prove
cover: mode cover
online: depth 12
offline: depth 12
cover: depth 24
timeout 300

[engines]
smtbmc yices

[script]
online_build: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_part_channel mbst_pkg.sv mbst_part_channel.sv mbst_formal_part_channel.sv
offline_build: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_part_channel -G ONLINE_EN=0 mbst_pkg.sv mbst_part_channel.sv mbst_formal_part_channel.sv
prep -top mbst_formal_part_channel

[files]
../rtl/common/mbst_pkg.sv
../rtl/part/mbst_part_channel.sv
mbst_formal_part_channel.sv
