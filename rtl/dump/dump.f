rtl/dump/mbst_dump.sv
