rtl/regs/mbst_result_queue.sv
rtl/regs/mbst_regs.sv
