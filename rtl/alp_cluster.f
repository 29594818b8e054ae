rtl/pkg/alp_cfg_full_pkg.sv
rtl/pkg/alp_pkg.sv
-f rtl/common/alp_common.f
-f rtl/thread/alp_thread.f
-f rtl/fpu/alp_fpu.f
-f rtl/icache/alp_icache.f
-f rtl/switch/alp_switch.f
-f rtl/slice/alp_slice.f
-f rtl/mem/alp_mem.f
-f rtl/barrier/alp_barrier.f
-f rtl/ctrl/alp_ctrl.f
-f rtl/mesh/alp_mesh.f
-f rtl/block/alp_block.f
-f rtl/trace/alp_trace.f
rtl/top/alp_cluster.sv
