bind alp_top2x2 alp_cov_dump u_cov_dump ();
