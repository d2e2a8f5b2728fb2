rtl/sched/mbst_sched_window.sv
rtl/sched/mbst_sched_eval.sv
rtl/sched/mbst_sched_slots.sv
rtl/sched/mbst_sched_record.sv
rtl/sched/mbst_sched.sv
