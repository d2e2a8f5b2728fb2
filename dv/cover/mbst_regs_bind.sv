bind mbst_regs mbst_regs_cover u_cover (.*);
