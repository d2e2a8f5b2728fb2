[tasks]
budget
partition
lbist_mbist
queue_full
reservation
cover

[options]
~cover: mode bmc
cover: mode cover
~cover: depth 15
cover: depth 16
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_sched mbst_pkg.sv mbst_ram_1p.sv mbst_ram_1r1w.sv mbst_sched_window.sv mbst_sched_eval.sv mbst_sched_slots.sv mbst_sched_record.sv mbst_sched.sv mbst_formal_sched.sv
prep -top mbst_formal_sched
budget: chformal -assert -remove c:one_test_per_partition c:lbist_apart_from_mbist c:push_not_full c:reservations_fit
partition: chformal -assert -remove c:weight_within_budget c:lbist_apart_from_mbist c:push_not_full c:reservations_fit
lbist_mbist: chformal -assert -remove c:weight_within_budget c:one_test_per_partition c:push_not_full c:reservations_fit
queue_full: chformal -assert -remove c:weight_within_budget c:one_test_per_partition c:lbist_apart_from_mbist c:reservations_fit
reservation: chformal -assert -remove c:weight_within_budget c:one_test_per_partition c:lbist_apart_from_mbist c:push_not_full

[files]
../rtl/common/mbst_pkg.sv
../rtl/common/mbst_ram_1p.sv
../rtl/common/mbst_ram_1r1w.sv
../rtl/sched/mbst_sched_window.sv
../rtl/sched/mbst_sched_eval.sv
../rtl/sched/mbst_sched_slots.sv
../rtl/sched/mbst_sched_record.sv
../rtl/sched/mbst_sched.sv
mbst_formal_sched.sv
