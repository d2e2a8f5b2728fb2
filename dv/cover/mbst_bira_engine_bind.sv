bind mbst_bira_engine mbst_bira_engine_cover u_cover (.*);
