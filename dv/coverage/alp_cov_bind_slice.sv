bind alp_slice alp_cov_dump u_cov_dump ();
