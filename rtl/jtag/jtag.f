rtl/jtag/mbst_jtag_tap.sv
rtl/jtag/mbst_jtag_dr.sv
rtl/jtag/mbst_jtag_bridge_tck.sv
rtl/jtag/mbst_jtag_bridge_core.sv
rtl/jtag/mbst_jtag.sv
