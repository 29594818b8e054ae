[gold]
read_slang --top alp_trace_former \
  gold/rtl/pkg/alp_cfg_full_pkg.sv \
  gold/rtl/pkg/alp_pkg.sv \
  gold/rtl/trace/alp_trace_former.sv
prep -top alp_trace_former

[gate]
read_slang --top alp_trace_former \
  gate/rtl/pkg/alp_cfg_full_pkg.sv \
  gate/rtl/pkg/alp_pkg.sv \
  gate/rtl/trace/alp_trace_former.sv
prep -top alp_trace_former

# one partition per net rather than per bit
[collect *]
join *

# every matched register is a cut, so one step decides every partition
[strategy sat]
use sat
depth 1
timeout 900
