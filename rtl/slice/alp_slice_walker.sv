module alp_slice_walker
  import alp_pkg::*;
#(
  parameter int unsigned VB_ENTRIES = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic        i_cmd,
  input  logic        i_cmd_flush,
  input  logic  [2:0] i_cmd_k,
  input  crsp_t       i_cmd_rsp,
  output logic        o_busy,
  output logic  [2:0] o_alloc_k,
  output logic  [2:0] o_scratch_k,

  // state of the set being walked
  output logic [     SET_W-1:0] o_set,
  input  logic [SLICE_WAYS-1:0] i_valid,
  input  logic [SLICE_WAYS-1:0] i_dirty,
  input  logic [SLICE_WAYS-1:0] i_ways_busy,

  output logic             o_evict,
  output logic [WAY_W-1:0] o_evict_way,
  input  logic             i_evict_grant,
  input  logic             i_evict_done,

  // one pipeline operation per set and row half
  output logic                  o_op,
  output logic                  o_op_half,
  output logic                  o_op_zero,
  output logic [SLICE_WAYS-1:0] o_op_ways,
  input  logic                  i_op_grant,
  input  logic                  i_op_done,
  input  logic                  i_op_last,
  input  logic                  i_op_abort,
  output logic                  o_aborted,

  input logic [VB_ENTRIES-1:0] i_vb_busy,
  input logic [VB_ENTRIES-1:0] i_vb_freed,

  output logic  o_rsp_valid,
  output crsp_t o_rsp,
  input  logic  i_rsp_taken
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_DRAIN,
    W_SCAN,
    W_EVICT,
    W_OP,
    W_WAIT,
    W_FINISH,
    W_RESP
  } walk_state_e;

  walk_state_e state_r;
  logic flush_r;
  logic [2:0] alloc_k_r;
  logic [2:0] scratch_k_r;
  logic [SET_W-1:0] set_r;
  logic half_r;
  logic aborted_r;
  logic [VB_ENTRIES-1:0] wait_vb_r;
  crsp_t rsp_r;

  logic [SLICE_WAYS-1:0] cache_ways;
  logic [SLICE_WAYS-1:0] new_ways;
  logic [SLICE_WAYS-1:0] targets;
  logic [SLICE_WAYS-1:0] dirty_targets;
  logic [WAY_W-1:0] first_dirty;
  logic last_op;

  // ways below 8 - k are cache ways
  always_comb begin
    for (int w = 0; w < SLICE_WAYS; w++) begin
      cache_ways[w] = (w < (SLICE_WAYS - int'(alloc_k_r)));
      new_ways[w] = (w >= (SLICE_WAYS - int'(alloc_k_r))) && (w < (SLICE_WAYS - int'(scratch_k_r)));
    end
  end

  assign targets = flush_r ? cache_ways : new_ways;
  assign dirty_targets = i_valid & i_dirty & targets;

  always_comb begin
    first_dirty = '0;
    for (int w = SLICE_WAYS - 1; w >= 0; w--) begin
      if (dirty_targets[w]) begin
        first_dirty = WAY_W'(w);
      end
    end
  end

  assign o_busy = (state_r != W_IDLE);
  assign o_alloc_k = alloc_k_r;
  assign o_scratch_k = scratch_k_r;
  assign o_set = set_r;
  assign o_evict = (state_r == W_SCAN) && (dirty_targets != '0);
  assign o_evict_way = first_dirty;
  assign o_op = (state_r == W_OP);
  assign o_op_half = half_r;
  assign o_op_zero = !flush_r;
  assign o_op_ways = targets;
  assign o_aborted = aborted_r;
  assign o_rsp_valid = (state_r == W_RESP);
  assign o_rsp = rsp_r;
  assign last_op = flush_r || half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= W_IDLE;
      flush_r <= 1'b0;
      alloc_k_r <= '0;
      scratch_k_r <= '0;
      set_r <= '0;
      half_r <= 1'b0;
      aborted_r <= 1'b0;
      wait_vb_r <= '0;
    end else begin
      case (state_r)
        W_IDLE: begin
          if (i_cmd) begin
            flush_r <= i_cmd_flush;
            rsp_r <= i_cmd_rsp;
            set_r <= '0;
            half_r <= 1'b0;
            aborted_r <= 1'b0;
            if (i_cmd_flush) begin
              state_r <= W_SCAN;
            end else if (i_cmd_k > scratch_k_r) begin
              // allocation into the taken ways stops at once
              alloc_k_r <= i_cmd_k;
              state_r   <= W_DRAIN;
            end else begin
              // returned ways are already invalid
              alloc_k_r <= i_cmd_k;
              scratch_k_r <= i_cmd_k;
              state_r <= W_RESP;
            end
          end
        end

        W_DRAIN: begin
          if ((i_ways_busy & new_ways) == '0) begin
            state_r <= W_SCAN;
          end
        end

        W_SCAN: begin
          if (dirty_targets != '0) begin
            if (i_evict_grant) begin
              state_r <= W_EVICT;
            end
          end else begin
            half_r <= 1'b0;
            aborted_r <= 1'b0;
            state_r <= W_OP;
          end
        end

        W_EVICT: begin
          if (i_evict_done) begin
            state_r <= W_SCAN;
          end
        end

        W_OP: begin
          if (i_op_grant) begin
            if (last_op) begin
              state_r <= W_WAIT;
            end else begin
              half_r <= 1'b1;
            end
          end
        end

        W_WAIT: begin
          if (i_op_done && i_op_last) begin
            if (i_op_abort || aborted_r) begin
              state_r <= W_SCAN;
            end else if (set_r == SET_W'(SLICE_SETS - 1)) begin
              wait_vb_r <= i_vb_busy & ~i_vb_freed;
              state_r   <= W_FINISH;
            end else begin
              set_r   <= set_r + 1'b1;
              state_r <= W_SCAN;
            end
          end
        end

        W_FINISH: begin
          // every write-back the walk caused has been acknowledged by the bank
          wait_vb_r <= wait_vb_r & ~i_vb_freed & i_vb_busy;
          if ((wait_vb_r & ~i_vb_freed & i_vb_busy) == '0) begin
            scratch_k_r <= alloc_k_r;
            state_r <= W_RESP;
          end
        end

        W_RESP: begin
          if (i_rsp_taken) begin
            state_r <= W_IDLE;
          end
        end

        default: state_r <= W_IDLE;
      endcase

      if (i_op_done && i_op_abort) begin
        aborted_r <= 1'b1;
      end
    end
  end

  a_cmd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd |-> state_r == W_IDLE);
  a_scratch_le_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == W_IDLE) |-> alloc_k_r == scratch_k_r);
  a_done_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_done |-> state_r == W_WAIT || state_r == W_OP);

endmodule
