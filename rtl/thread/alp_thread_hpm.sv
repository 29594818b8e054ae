module alp_thread_hpm
  import alp_pkg::*;
  import alp_thread_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start,

  // bit e is set when event e occurs in this cycle
  input logic [HPM_EVENTS-1:0] i_events,

  // CSR access, the write value already combined with the old value
  input  logic [    11:0] i_csr_addr,
  input  logic            i_csr_write,
  input  logic [XLEN-1:0] i_csr_wdata,
  output logic            o_known,
  output logic [XLEN-1:0] o_rdata,

  // mcountinhibit bits of mcycle and minstret
  output logic o_inhibit_cycle,
  output logic o_inhibit_instret
);

  localparam int unsigned HALF_W = XLEN / 2;
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned FIRST = 3;
  localparam int unsigned LAST = FIRST + HPM_COUNTERS - 1;
  localparam int unsigned INHIBIT_W = LAST + 1;
  localparam int unsigned INHIBIT_CY = 0;
  localparam int unsigned INHIBIT_IR = 2;
  // bit 1 would be the time counter, which has no register of its own
  localparam logic [INHIBIT_W-1:0] INHIBIT_MASK = 7'b111_1101;

  // address groups: address bits 11:5, the counter number in bits 4:0
  localparam logic [6:0] GROUP_EVENT = 7'b0011_001;
  localparam logic [6:0] GROUP_COUNTER = 7'b1011_000;
  localparam logic [6:0] GROUP_USER = 7'b1100_000;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;

  logic [INHIBIT_W-1:0] inhibit_r;
  logic [HPM_COUNTERS-1:0][HPM_EVENT_W-1:0] event_r;
  logic [HPM_COUNTERS-1:0][HALF_W-1:0] low_r;
  logic [HPM_COUNTERS-1:0][HALF_W-1:0] high_r;
  logic [HPM_COUNTERS-1:0] wrap_r;

  logic [INHIBIT_W-1:0] inhibit_nxt;
  logic [HPM_COUNTERS-1:0][HPM_EVENT_W-1:0] event_nxt;
  logic [HPM_COUNTERS-1:0][HALF_W-1:0] low_nxt;
  logic [HPM_COUNTERS-1:0][HALF_W-1:0] high_nxt;
  logic [HPM_COUNTERS-1:0] wrap_nxt;

  // address decode
  logic [INDEX_W-1:0] index;
  logic numbered;
  logic implemented;
  logic [HPM_COUNTERS-1:0] selected;

  assign index = i_csr_addr[INDEX_W-1:0];
  assign numbered = (index >= INDEX_W'(FIRST));
  assign implemented = numbered && (index <= INDEX_W'(LAST));

  always_comb begin
    for (int c = 0; c < HPM_COUNTERS; c++) begin
      selected[c] = (index == INDEX_W'(FIRST + c));
    end
  end

  // read
  always_comb begin
    o_known = 1'b0;
    o_rdata = '0;
    if (i_csr_addr == CSR_MCOUNTINHIBIT) begin
      o_known = 1'b1;
      o_rdata[INHIBIT_W-1:0] = inhibit_r;
    end else if (i_csr_addr[11:INDEX_W] == GROUP_EVENT) begin
      o_known = numbered;
      for (int c = 0; c < HPM_COUNTERS; c++) begin
        if (selected[c]) begin
          o_rdata[HPM_EVENT_W-1:0] = event_r[c];
        end
      end
    end else if ((i_csr_addr[11:INDEX_W] == GROUP_COUNTER)
                 || (i_csr_addr[11:INDEX_W] == GROUP_USER)) begin
      o_known = numbered;
      for (int c = 0; c < HPM_COUNTERS; c++) begin
        if (selected[c]) begin
          o_rdata = {high_r[c], low_r[c]};
        end
      end
    end
  end

  // selectors and inhibit; numbers 7 to 31 keep nothing
  always_comb begin
    inhibit_nxt = inhibit_r;
    event_nxt = event_r;
    if (i_csr_write && (i_csr_addr == CSR_MCOUNTINHIBIT)) begin
      inhibit_nxt = i_csr_wdata[INHIBIT_W-1:0] & INHIBIT_MASK;
    end
    for (int c = 0; c < HPM_COUNTERS; c++) begin
      if (i_csr_write && (i_csr_addr[11:INDEX_W] == GROUP_EVENT) && selected[c]) begin
        event_nxt[c] = i_csr_wdata[HPM_EVENT_W-1:0];
      end
    end
  end

  // Counters are built like mcycle. The flag is set while the low word is all ones, so the
  // high word takes the carry from a register in the cycle the low word wraps, and a write
  // sets the flag from the written low word.
  logic [HPM_COUNTERS-1:0] count;
  logic [HPM_COUNTERS-1:0] written;

  always_comb begin
    for (int c = 0; c < HPM_COUNTERS; c++) begin
      count[c] = !inhibit_r[FIRST+c] && !event_r[c][HPM_EVENT_W-1]
              && i_events[event_r[c][HPM_EVENT_W-2:0]] && (event_r[c] != HPM_NONE);
      written[c] = i_csr_write && (i_csr_addr[11:INDEX_W] == GROUP_COUNTER) && selected[c];

      low_nxt[c]  = low_r[c];
      high_nxt[c] = high_r[c];
      wrap_nxt[c] = wrap_r[c];
      if (written[c]) begin
        low_nxt[c]  = i_csr_wdata[HALF_W-1:0];
        high_nxt[c] = i_csr_wdata[XLEN-1:HALF_W];
        wrap_nxt[c] = &i_csr_wdata[HALF_W-1:0];
      end else if (count[c]) begin
        low_nxt[c]  = low_r[c] + HALF_W'(1);
        high_nxt[c] = wrap_r[c] ? high_r[c] + HALF_W'(1) : high_r[c];
        wrap_nxt[c] = (low_r[c] == {{(HALF_W - 1) {1'b1}}, 1'b0});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      inhibit_r <= '0;
      event_r <= '0;
      low_r <= '0;
      high_r <= '0;
      wrap_r <= '0;
    end else begin
      inhibit_r <= inhibit_nxt;
      event_r <= event_nxt;
      low_r <= low_nxt;
      high_r <= high_nxt;
      wrap_r <= wrap_nxt;
    end
  end

  assign o_inhibit_cycle = inhibit_r[INHIBIT_CY];
  assign o_inhibit_instret = inhibit_r[INHIBIT_IR];

  a_inhibit_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inhibit_r[1]);
  // the address is unknown until the first instruction reaches MEM
  a_implemented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_csr_addr
  ) |-> (implemented == (selected != '0)));

  for (genvar c = 0; c < HPM_COUNTERS; c++) begin : g_counter_check
    a_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wrap_r[c] == (&low_r[c]));
  end

endmodule
