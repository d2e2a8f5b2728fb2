bind mbst_bira_fuse mbst_bira_fuse_cover u_cover (.*);
