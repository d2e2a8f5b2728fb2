rtl/osc/mbst_osc_counter.sv
rtl/osc/mbst_osc_window.sv
rtl/osc/mbst_osc_handshake.sv
rtl/osc/mbst_osc_trim.sv
rtl/osc/mbst_osc_trace.sv
rtl/osc/mbst_osc.sv
