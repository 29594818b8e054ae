[gold]
read_slang --keep-hierarchy --top alp_thread \
  gold/rtl/pkg/alp_cfg_full_pkg.sv \
  gold/rtl/pkg/alp_pkg.sv \
  gold/rtl/thread/alp_thread_pkg.sv \
  gold/rtl/thread/alp_pmp.sv \
  gold/rtl/thread/alp_thread_mul.sv \
  gold/rtl/thread/alp_thread_hpm.sv \
  gold/rtl/thread/alp_thread_csr.sv \
  gold/rtl/thread/alp_thread_decode.sv \
  gold/rtl/thread/alp_thread_exec.sv \
  gold/rtl/thread/alp_thread_regfile.sv \
  gold/rtl/thread/alp_thread_scoreboard.sv \
  gold/rtl/thread/alp_thread_fetch.sv \
  gold/rtl/thread/alp_thread_late.sv \
  gold/rtl/thread/alp_thread_lsu.sv \
  gold/rtl/thread/alp_thread.sv
hierarchy -top alp_thread
# The submodules are the same text in both copies, so they are cut out as black boxes and
# their inputs are compared as outputs of alp_thread. A difference that reaches only a
# submodule input still fails the proof.
blackbox alp_pmp* alp_thread_*
prep -top alp_thread

[gate]
read_slang --keep-hierarchy --top alp_thread \
  gate/rtl/pkg/alp_cfg_full_pkg.sv \
  gate/rtl/pkg/alp_pkg.sv \
  gate/rtl/thread/alp_thread_pkg.sv \
  gate/rtl/thread/alp_pmp.sv \
  gate/rtl/thread/alp_thread_mul.sv \
  gate/rtl/thread/alp_thread_hpm.sv \
  gate/rtl/thread/alp_thread_csr.sv \
  gate/rtl/thread/alp_thread_decode.sv \
  gate/rtl/thread/alp_thread_exec.sv \
  gate/rtl/thread/alp_thread_regfile.sv \
  gate/rtl/thread/alp_thread_scoreboard.sv \
  gate/rtl/thread/alp_thread_fetch.sv \
  gate/rtl/thread/alp_thread_late.sv \
  gate/rtl/thread/alp_thread_lsu.sv \
  gate/rtl/thread/alp_thread.sv
hierarchy -top alp_thread
# The submodules are the same text in both copies, so they are cut out as black boxes and
# their inputs are compared as outputs of alp_thread. A difference that reaches only a
# submodule input still fails the proof.
blackbox alp_pmp* alp_thread_*
prep -top alp_thread

# one partition per net rather than per bit
[collect *]
join *

# The operand and register read muxes are too wide for the SAT strategy, so they go to the
# AIG engine, whose structural hashing merges the two identical copies at once.
[strategy strash]
use sby
pin alp_thread.ex_opnd
pin alp_thread.source_data
noapply *
depth 1
engine abc pdr

# every matched register is a cut, so one step decides every other partition
[strategy sat]
use sat
depth 1
timeout 900

[strategy sby]
use sby
depth 4
engine abc pdr
