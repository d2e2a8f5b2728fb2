bind mbst_top mbst_top_cover #(.MACRO_CLASS(MACRO_CLASS)) u_cover (.*);
