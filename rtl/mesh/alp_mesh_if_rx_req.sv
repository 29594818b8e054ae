module alp_mesh_if_rx_req
  import alp_pkg::*;
#(
  parameter logic [CLUSTER_W-1:0] CLUSTER_ID = '0,
  localparam int unsigned REQ_VCS = 2,
  localparam int unsigned SLICE_SPAN = 1 << SLICE_W
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_cluster_rst_n,

  input mem_size_t i_mem_size,

  // heads of the request VC buffers, with the home slice of a request
  input  logic      [REQ_VCS-1:0] i_valid,
  input  flit_t     [REQ_VCS-1:0] i_flit,
  input  slice_id_t [REQ_VCS-1:0] i_slice,
  output logic      [REQ_VCS-1:0] o_pop,

  // remote request table
  input  logic  [SLICE_SPAN-1:0] i_room,
  output logic                   o_push,
  output creq_t                  o_push_req,
  output logic  [     RUN_W-1:0] o_push_run,
  output slice_id_t              o_push_slice,

  // answers given without an access
  output logic  o_ans_valid,
  output flit_t o_ans_flit,
  input  logic  i_ans_take,

  // line write buffer
  output logic  o_line_store,
  output logic  o_line_commit,
  output logic  o_line_abort,
  output flit_t o_line_flit,
  input  logic  i_line_free,

  input  logic i_drop_ok,
  output logic o_drop
);

  localparam int unsigned DATA_W = $clog2(LINE_DATA_FLITS);

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_LINE,
    RX_DROP
  } rx_state_e;

  // what a packet that is still arriving needs at its tail
  typedef struct packed {
    pkt_head_t head;
    logic answer;
    logic store;
    logic quiet;
  } saved_t;

  rx_state_e [REQ_VCS-1:0] state_r;
  saved_t [REQ_VCS-1:0] saved_r;
  logic [REQ_VCS-1:0][DATA_W-1:0] data_r;
  mem_size_t mem_size_r;

  logic in_reset;
  logic ans_room;

  logic [REQ_VCS-1:0] go;
  logic [REQ_VCS-1:0] act_ing;
  logic [REQ_VCS-1:0] act_ans;
  logic [REQ_VCS-1:0] act_drop;
  logic [REQ_VCS-1:0] act_store;
  logic [REQ_VCS-1:0] act_commit;
  logic [REQ_VCS-1:0] act_abort;
  logic [REQ_VCS-1:0] cut;
  flit_t [REQ_VCS-1:0] ans_flit;
  creq_t [REQ_VCS-1:0] ing_req;
  logic [REQ_VCS-1:0][RUN_W-1:0] ing_run;
  rx_state_e [REQ_VCS-1:0] state_nxt;
  saved_t [REQ_VCS-1:0] saved_nxt;

  // head checks, kept for the cover points
  logic [REQ_VCS-1:0] hdr_bad;
  logic [REQ_VCS-1:0] ret_bad;
  logic [REQ_VCS-1:0] dst_bad;
  logic [REQ_VCS-1:0] kind_bad;
  logic [REQ_VCS-1:0] undeliv;
  logic [REQ_VCS-1:0] err_tail;

  logic [REQ_VCS-1:0] gnt;
  logic [$clog2(REQ_VCS)-1:0] gnt_idx;
  logic gnt_valid;

  // An answer reads only the kind and the return fields of a head.
  // verilator lint_off UNUSEDSIGNAL
  function automatic flit_t answer_flit(pkt_head_t h, logic store);
    pkt_rsp_t r;
    logic line;
    line = (h.kind == PKT_LINE);
    r = '0;
    r.head.kind = line ? PKT_LINE_ACK : PKT_RSP;
    r.head.dst = h.src;
    r.head.src = h.src;
    r.head.id = h.id;
    r.head.slot = h.slot;
    r.head.gen = h.gen;
    r.head.epoch = h.epoch;
    r.head.run = h.run;
    r.ack = line || store;
    r.poison = !(line || store);
    r.err = 1'b1;
    r.head.ret_par = pkt_ret_parity(r.head);
    r.head.hdr_par = pkt_hdr_parity(r);
    return
    '{
        head: 1'b1,
        tail: 1'b1,
        vc: line ? VC_RSP0 : (VC_RSP0 | VC_W'(h.id[0])),
        poison: '0,
        data: r
    }
    ;
  endfunction

  function automatic creq_t ingress_req(pkt_req_t p);
    creq_t r;
    r.op = p.op;
    r.amo = p.amo;
    r.size = p.size;
    r.space = SPACE_MEM;
    r.addr = LOCAL_BASE | 32'(p.addr);
    r.wdata = p.wdata;
    r.wpoison = p.wpoison;
    r.src = '{mesh: 1'b1, cluster: p.head.src, id: p.head.id};
    r.slot = p.head.slot;
    r.gen = p.head.gen;
    r.epoch = p.head.epoch;
    return r;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign in_reset = !i_cluster_rst_n;

  // decision per VC
  for (genvar v = 0; v < REQ_VCS; v++) begin : g_vc
    // the VC is known from the buffer the flit came from
    // verilator lint_off UNUSEDSIGNAL
    flit_t flit;
    // verilator lint_on UNUSEDSIGNAL
    pkt_req_t req;
    pkt_head_t head;
    ptag_t tag;
    offset_t offset;
    logic head_ok;
    logic shape_ok;
    logic store_op;
    logic op_ok;
    logic place_ok;
    logic is_req;
    logic answer;
    logic last_data;
    logic counted;

    assign flit = i_flit[v];
    assign req = flit.data;
    assign head = req.head;
    assign tag = req.addr[OFFSET_W+:PTAG_W];
    assign offset = req.addr[OFFSET_W-1:0];

    assign hdr_bad[v] = (head.hdr_par != pkt_hdr_parity(flit.data));
    assign ret_bad[v] = (head.ret_par != pkt_ret_parity(head));
    assign dst_bad[v] = (head.dst != CLUSTER_ID);
    assign kind_bad[v] = !((head.kind == PKT_REQ) || ((head.kind == PKT_LINE) && (v == 0)));
    assign undeliv[v] = head.undeliv;
    assign err_tail[v] = flit.tail && (flit.poison == ERR_TAIL_POISON) &&
                         (flit.data == ERR_TAIL_DATA);

    assign head_ok = !hdr_bad[v] && !ret_bad[v] && !dst_bad[v] && !kind_bad[v] && !undeliv[v];
    assign is_req = (head.kind == PKT_REQ);
    assign shape_ok = is_req ? flit.tail : !flit.tail;
    assign store_op = (req.op == MOP_STORE) || (req.op == MOP_CBO_CLEAN) ||
                      (req.op == MOP_CBO_FLUSH) || (req.op == MOP_CBO_INVAL);
    assign op_ok = (req.op == MOP_LOAD) || (req.op == MOP_STORE) || (req.op == MOP_LR) ||
                   (req.op == MOP_SC) || ((req.op == MOP_AMO) && (req.amo <= AMO_MAXU));
    assign place_ok = (tag != PTAG_PRIVATE) && !ptag_reserved(tag) &&
                      ({1'b0, offset} < mem_size_r);
    assign answer = !ret_bad[v];
    assign last_data = (data_r[v] == DATA_W'(LINE_DATA_FLITS - 1));
    assign counted = !in_reset && ((state_r[v] == RX_IDLE) || !saved_r[v].quiet);

    // a line write still arriving when the cluster reset begins is ended at once
    assign cut[v] = in_reset && (state_r[v] == RX_LINE) && !gnt[v];

    assign ing_req[v] = ingress_req(req);
    assign ing_run[v] = head.run;

    always_comb begin
      go[v] = 1'b0;
      act_ing[v] = 1'b0;
      act_ans[v] = 1'b0;
      act_drop[v] = 1'b0;
      act_store[v] = 1'b0;
      act_commit[v] = 1'b0;
      act_abort[v] = 1'b0;
      ans_flit[v] = (state_r[v] == RX_IDLE) ? answer_flit(head, is_req && store_op) :
                                              answer_flit(saved_r[v].head, saved_r[v].store);
      state_nxt[v] = state_r[v];
      saved_nxt[v] = saved_r[v];

      unique case (state_r[v])
        RX_IDLE: begin
          saved_nxt[v] = '{
              head: head,
              answer: answer,
              store: is_req && store_op,
              quiet: in_reset
          };
          if (!flit.head) begin
            // a body flit outside a packet is dropped with its packet, without an answer
            saved_nxt[v].answer = 1'b0;
            go[v] = !flit.tail || !counted || i_drop_ok;
            act_drop[v] = flit.tail && counted;
            state_nxt[v] = flit.tail ? RX_IDLE : RX_DROP;
          end else if (in_reset) begin
            // the cluster is in reset: every packet gets an error answer at its tail
            if (flit.tail) begin
              go[v] = !answer || ans_room;
              act_ans[v] = answer;
            end else begin
              go[v] = 1'b1;
              state_nxt[v] = RX_DROP;
            end
          end else if (head_ok && shape_ok && is_req) begin
            if (op_ok && place_ok) begin
              go[v] = i_room[i_slice[v]];
              act_ing[v] = 1'b1;
            end else begin
              go[v] = ans_room;
              act_ans[v] = 1'b1;
            end
          end else if (head_ok && shape_ok) begin
            go[v] = i_line_free;
            act_store[v] = 1'b1;
            state_nxt[v] = RX_LINE;
          end else if (flit.tail) begin
            go[v] = i_drop_ok && (!answer || ans_room);
            act_drop[v] = 1'b1;
            act_ans[v] = answer;
          end else begin
            go[v] = 1'b1;
            state_nxt[v] = RX_DROP;
          end
        end

        RX_LINE: begin
          if (in_reset) begin
            go[v] = !flit.tail || !saved_r[v].answer || ans_room;
            act_abort[v] = 1'b1;
            act_ans[v] = flit.tail && saved_r[v].answer;
            saved_nxt[v].quiet = 1'b1;
            state_nxt[v] = flit.tail ? RX_IDLE : RX_DROP;
          end else if (flit.tail && last_data && !err_tail[v] && !flit.head) begin
            go[v] = 1'b1;
            act_store[v] = 1'b1;
            act_commit[v] = 1'b1;
            state_nxt[v] = RX_IDLE;
          end else if (flit.tail) begin
            go[v] = i_drop_ok && (!saved_r[v].answer || ans_room);
            act_abort[v] = 1'b1;
            act_drop[v] = 1'b1;
            act_ans[v] = saved_r[v].answer;
            state_nxt[v] = RX_IDLE;
          end else if (!last_data && !flit.head) begin
            go[v] = 1'b1;
            act_store[v] = 1'b1;
          end else begin
            go[v] = 1'b1;
            act_abort[v] = 1'b1;
            state_nxt[v] = RX_DROP;
          end
        end

        default: begin
          go[v] = !flit.tail || ((!counted || i_drop_ok) && (!saved_r[v].answer || ans_room));
          act_drop[v] = flit.tail && counted;
          act_ans[v] = flit.tail && saved_r[v].answer;
          state_nxt[v] = flit.tail ? RX_IDLE : RX_DROP;
        end
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[v] <= RX_IDLE;
        data_r[v] <= '0;
      end else if (cut[v]) begin
        state_r[v] <= RX_DROP;
      end else if (gnt[v]) begin
        state_r[v] <= state_nxt[v];
        if (state_r[v] != RX_LINE) begin
          data_r[v] <= '0;
        end else if (act_store[v]) begin
          data_r[v] <= data_r[v] + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (cut[v]) begin
        saved_r[v].quiet <= 1'b1;
      end else if (gnt[v]) begin
        saved_r[v] <= saved_nxt[v];
      end
    end
  end

  // one packet step a cycle, the VCs in turn
  alp_rr_arb #(
    .N(REQ_VCS)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(i_valid & go),
    .i_advance(1'b1),
    .o_gnt(gnt),
    .o_gnt_idx(gnt_idx),
    .o_valid(gnt_valid)
  );

  assign o_pop = gnt;
  assign o_push = |(gnt & act_ing);
  assign o_push_req = ing_req[gnt_idx];
  assign o_push_run = ing_run[gnt_idx];
  assign o_push_slice = i_slice[gnt_idx];
  assign o_drop = |(gnt & act_drop);
  assign o_line_store = |(gnt & act_store);
  assign o_line_commit = |(gnt & act_commit);
  assign o_line_abort = |(gnt & act_abort) || (cut != '0);
  assign o_line_flit = i_flit[gnt_idx];

  // A copy one cycle late is harmless, because MEM_SIZE changes only with a defect map that
  // moves every offset anyway.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_size_r <= '0;
    end else begin
      mem_size_r <= i_mem_size;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  alp_fifo #(
    .WIDTH($bits(flit_t)),
    .DEPTH(2)
  ) u_answer (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(|(gnt & act_ans)),
    .o_ready(ans_room),
    .i_data(ans_flit[gnt_idx]),
    .o_valid(o_ans_valid),
    .i_ready(i_ans_take),
    .o_data(o_ans_flit),
    .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> i_room[o_push_slice]);
  a_push_mesh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push |-> o_push_req.src.mesh && (o_push_req.space == SPACE_MEM));
  a_pop_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop & ~i_valid) == '0);
  a_ans_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ans_take |-> o_ans_valid);
  a_line_vc0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[1] != RX_LINE);
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_valid |-> $onehot(gnt));
  a_nothing_kept_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_reset |-> !o_push && !o_line_commit && !o_drop);

  // drop reasons, each on a head that starts a packet
  for (genvar v = 0; v < REQ_VCS; v++) begin : g_cover
    logic start;
    assign start = gnt[v] && (state_r[v] == RX_IDLE) && i_flit[v].head;

    c_hdr_par :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && hdr_bad[v]);
    c_ret_par :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && ret_bad[v] && !hdr_bad[v]);
    c_dst :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && dst_bad[v] && !hdr_bad[v]);
    c_kind :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && kind_bad[v] && !hdr_bad[v]);
    c_undeliv :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && undeliv[v]);
    c_err_tail :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      gnt[v] && (state_r[v] == RX_LINE) && err_tail[v]);
    c_stray :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      gnt[v] && (state_r[v] == RX_IDLE) && !i_flit[v].head);
    c_refused :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && act_ans[v] && !act_drop[v]);
    c_table_full :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[v] && (i_room == '0) && (state_r[v] == RX_IDLE));
    c_slice_full :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[v] && !i_room[i_slice[v]] && (i_room != '0) && (state_r[v] == RX_IDLE));
  end

endmodule
