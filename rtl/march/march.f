rtl/march/mbst_march_fifo.sv
rtl/march/mbst_march_builtin.sv
rtl/march/mbst_march_issue.sv
rtl/march/mbst_march_compare.sv
rtl/march/mbst_march_engine.sv
rtl/march/mbst_march_xbar.sv
rtl/march/mbst_march.sv
