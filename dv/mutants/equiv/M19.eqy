[gold]
read_slang --top alp_thread \
  gold/rtl/pkg/alp_cfg_full_pkg.sv \
  gold/rtl/pkg/alp_pkg.sv \
  gold/rtl/thread/alp_thread_pkg.sv \
  gold/rtl/thread/alp_pmp.sv \
  gold/rtl/thread/alp_thread_mul.sv \
  gold/rtl/thread/alp_thread_csr.sv \
  gold/rtl/thread/alp_thread_decode.sv \
  gold/rtl/thread/alp_thread_exec.sv \
  gold/rtl/thread/alp_thread_regfile.sv \
  gold/rtl/thread/alp_thread_scoreboard.sv \
  gold/rtl/thread/alp_thread_fetch.sv \
  gold/rtl/thread/alp_thread_late.sv \
  gold/rtl/thread/alp_thread_lsu.sv \
  gold/rtl/thread/alp_thread.sv
prep -top alp_thread

[gate]
read_slang --top alp_thread \
  gate/rtl/pkg/alp_cfg_full_pkg.sv \
  gate/rtl/pkg/alp_pkg.sv \
  gate/rtl/thread/alp_thread_pkg.sv \
  gate/rtl/thread/alp_pmp.sv \
  gate/rtl/thread/alp_thread_mul.sv \
  gate/rtl/thread/alp_thread_csr.sv \
  gate/rtl/thread/alp_thread_decode.sv \
  gate/rtl/thread/alp_thread_exec.sv \
  gate/rtl/thread/alp_thread_regfile.sv \
  gate/rtl/thread/alp_thread_scoreboard.sv \
  gate/rtl/thread/alp_thread_fetch.sv \
  gate/rtl/thread/alp_thread_late.sv \
  gate/rtl/thread/alp_thread_lsu.sv \
  gate/rtl/thread/alp_thread.sv
prep -top alp_thread

# one partition per net rather than per bit
[collect *]
join *

# every matched register is a cut, so one step decides every partition; the register
# files take a few minutes
[strategy sat]
use sat
depth 1
timeout 900

[strategy sby]
use sby
depth 4
engine abc pdr
