rtl/bira/mbst_bira_crc.sv
rtl/bira/mbst_bira_cam.sv
rtl/bira/mbst_bira_alloc.sv
rtl/bira/mbst_bira_engine.sv
rtl/bira/mbst_bira_chain.sv
rtl/bira/mbst_bira_fuse.sv
rtl/bira/mbst_bira.sv
