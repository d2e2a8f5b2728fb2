bind mbst_march_engine mbst_march_cover u_cover (.*);
