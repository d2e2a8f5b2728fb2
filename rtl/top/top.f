rtl/top/mbst_top.sv
