[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 1027
cover: skip 1020
timeout 300

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_slot_watchdog mbst_pkg.sv mbst_slot_watchdog.sv mbst_formal_slot_watchdog.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DCOVER_NO_PAUSE --top mbst_formal_slot_watchdog mbst_pkg.sv mbst_slot_watchdog.sv mbst_formal_slot_watchdog.sv
prep -top mbst_formal_slot_watchdog

[files]
../rtl/common/mbst_pkg.sv
../rtl/fault/mbst_slot_watchdog.sv
mbst_formal_slot_watchdog.sv
