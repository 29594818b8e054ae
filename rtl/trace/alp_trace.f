rtl/trace/alp_trace_former.sv
rtl/trace/alp_trace_queue.sv
rtl/trace/alp_trace_merge.sv
rtl/trace/alp_trace_buffer.sv
rtl/trace/alp_trace.sv
