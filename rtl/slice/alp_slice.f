rtl/slice/alp_slice_pkg.sv
rtl/slice/alp_slice_tags.sv
rtl/slice/alp_slice_data.sv
rtl/slice/alp_slice_word.sv
rtl/slice/alp_slice_fill.sv
rtl/slice/alp_slice_decide.sv
rtl/slice/alp_slice_rq.sv
rtl/slice/alp_slice_rsp.sv
rtl/slice/alp_slice_amo.sv
rtl/slice/alp_slice_resv.sv
rtl/slice/alp_slice_mshr.sv
rtl/slice/alp_slice_victim.sv
rtl/slice/alp_slice_walker.sv
rtl/slice/alp_slice.sv
