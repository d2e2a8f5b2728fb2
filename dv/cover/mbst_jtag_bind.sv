bind mbst_jtag mbst_jtag_cover u_cover (.*);
