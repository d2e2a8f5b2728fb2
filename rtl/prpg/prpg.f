rtl/prpg/mbst_phase_pkg.sv
rtl/prpg/mbst_prpg_channel.sv
rtl/prpg/mbst_prpg.sv
