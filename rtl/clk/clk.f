rtl/clk/mbst_clk_capture.sv
rtl/clk/mbst_clk.sv
