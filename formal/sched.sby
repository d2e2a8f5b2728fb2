[tasks]
retry reduced_size bounded
invariants full_size bounded
records full_size bounded
cover full_size reach
retry_cover reduced_size reach

[options]
bounded: mode bmc
reach: mode cover
retry: depth 22
invariants: depth 15
records: depth 14
cover: depth 16
retry_cover: depth 22
timeout 600

[engines]
smtbmc yices

[script]
full_size: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_sched mbst_pkg.sv mbst_ram_1p.sv mbst_ram_1r1w.sv mbst_sched_window.sv mbst_sched_eval.sv mbst_sched_slots.sv mbst_sched_record.sv mbst_sched.sv mbst_formal_sched.sv
reduced_size: read_slang -DFORMAL -DSYNTHESIS --top mbst_formal_sched -G RETRY_ENV=1 mbst_pkg.sv mbst_ram_1p.sv mbst_ram_1r1w.sv mbst_sched_window.sv mbst_sched_eval.sv mbst_sched_slots.sv mbst_sched_record.sv mbst_sched.sv mbst_formal_sched.sv
prep -top mbst_formal_sched
invariants: chformal -assert -remove c:dispatch_once c:record_of_started c:record_of_skipped c:record_fields c:records_before_end c:retry_after_first_run c:record_counts_runs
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
