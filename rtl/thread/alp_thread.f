rtl/thread/alp_thread_pkg.sv
rtl/thread/alp_pmp.sv
rtl/thread/alp_thread_mul.sv
rtl/thread/alp_thread_hpm.sv
rtl/thread/alp_thread_csr.sv
rtl/thread/alp_thread_decode.sv
rtl/thread/alp_thread_exec.sv
rtl/thread/alp_thread_regfile.sv
rtl/thread/alp_thread_scoreboard.sv
rtl/thread/alp_thread_fetch.sv
rtl/thread/alp_thread_late.sv
rtl/thread/alp_thread_lsu.sv
rtl/thread/alp_thread.sv
rtl/thread/alp_quad.sv
