rtl/dump/mbst_dump_fifo.sv
rtl/dump/mbst_dump_axi.sv
rtl/dump/mbst_dump.sv
