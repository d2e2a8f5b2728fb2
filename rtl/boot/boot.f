rtl/boot/mbst_boot_crc.sv
rtl/boot/mbst_boot_check.sv
rtl/boot/mbst_boot_axi.sv
rtl/boot/mbst_boot_fallback.sv
rtl/boot/mbst_boot_writer.sv
rtl/boot/mbst_boot.sv
