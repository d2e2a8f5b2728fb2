dv/cover/mbst_top_cover.sv
dv/cover/mbst_bira_fuse_cover.sv
dv/cover/mbst_bira_engine_cover.sv
dv/cover/mbst_prpg_cover.sv
dv/cover/mbst_boot_cover.sv
dv/cover/mbst_jtag_cover.sv
dv/cover/mbst_regs_cover.sv
dv/cover/mbst_march_cover.sv
dv/cover/mbst_dump_cover.sv
dv/cover/mbst_top_bind.sv
dv/cover/mbst_bira_fuse_bind.sv
dv/cover/mbst_bira_engine_bind.sv
dv/cover/mbst_prpg_bind.sv
dv/cover/mbst_boot_bind.sv
dv/cover/mbst_jtag_bind.sv
dv/cover/mbst_regs_bind.sv
dv/cover/mbst_march_bind.sv
dv/cover/mbst_dump_bind.sv
