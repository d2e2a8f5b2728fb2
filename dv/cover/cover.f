dv/cover/mbst_top_cover.sv
dv/cover/mbst_top_bind.sv
