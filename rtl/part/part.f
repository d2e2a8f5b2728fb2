rtl/part/mbst_part_channel.sv
rtl/part/mbst_part.sv
