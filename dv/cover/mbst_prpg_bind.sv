bind mbst_prpg_channel mbst_prpg_cover u_cover (.*);
