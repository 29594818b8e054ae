rtl/barrier/alp_barrier.sv
rtl/barrier/alp_barrier_tree.sv
