rtl/common/mbst_pkg.sv
rtl/common/mbst_sync.sv
rtl/common/mbst_reset_sync.sv
rtl/common/mbst_ram_1p.sv
rtl/common/mbst_ram_1r1w.sv
