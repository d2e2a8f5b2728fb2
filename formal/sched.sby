[tasks]
budget full_size bounded
partition full_size bounded
lbist_mbist full_size bounded
queue_full full_size bounded
reservation full_size bounded
records full_size bounded
cover full_size reach
retry reduced_size bounded
retry_cover reduced_size reach

[options]
bounded: mode bmc
reach: mode cover
budget: depth 15
partition: depth 15
lbist_mbist: depth 15
queue_full: depth 15
reservation: depth 15
records: depth 14
cover: depth 16
retry: depth 22
retry_cover: depth 22
timeout 600

[engines]
smtbmc yices

[script]
full_size: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_sched mbst_pkg.sv mbst_ram_1p.sv mbst_ram_1r1w.sv mbst_sched_window.sv mbst_sched_eval.sv mbst_sched_slots.sv mbst_sched_record.sv mbst_sched.sv mbst_formal_sched.sv
reduced_size: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_sched -G RETRY_ENV=1 mbst_pkg.sv mbst_ram_1p.sv mbst_ram_1r1w.sv mbst_sched_window.sv mbst_sched_eval.sv mbst_sched_slots.sv mbst_sched_record.sv mbst_sched.sv mbst_formal_sched.sv
prep -top mbst_formal_sched
budget: chformal -assert -remove c:* c:weight_within_budget %d
partition: chformal -assert -remove c:* c:one_test_per_partition %d
lbist_mbist: chformal -assert -remove c:* c:lbist_apart_from_mbist %d
queue_full: chformal -assert -remove c:* c:push_not_full %d
reservation: chformal -assert -remove c:* c:reservations_fit %d
records: chformal -assert -remove c:weight_within_budget c:one_test_per_partition c:lbist_apart_from_mbist c:push_not_full c:reservations_fit

[files]
full_size: ../rtl/common/mbst_pkg.sv
reduced_size: ../build/formal/reduced/mbst_pkg.sv
../rtl/common/mbst_ram_1p.sv
../rtl/common/mbst_ram_1r1w.sv
../rtl/sched/mbst_sched_window.sv
../rtl/sched/mbst_sched_eval.sv
../rtl/sched/mbst_sched_slots.sv
../rtl/sched/mbst_sched_record.sv
../rtl/sched/mbst_sched.sv
mbst_formal_sched.sv
