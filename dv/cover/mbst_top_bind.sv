bind mbst_top mbst_top_cover u_cover (.*);
