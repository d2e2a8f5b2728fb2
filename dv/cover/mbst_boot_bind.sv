bind mbst_boot mbst_boot_cover u_cover (.*);
