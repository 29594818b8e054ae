module alp_slice_resv
  import alp_pkg::*;
#(
  parameter int unsigned KEY_W = 16,
  parameter int unsigned MESH_ENTRIES = 4,
  parameter int unsigned LIFE = 1024
) (
  input logic i_clk,
  input logic i_rst_n,

  input src_t             i_src,
  input logic [KEY_W-1:0] i_key,

  input  logic i_set,
  input  logic i_sc,
  output logic o_sc_ok,
  input  logic i_clear
);

  localparam int unsigned LIFE_W = $clog2(LIFE + 1);

  logic [MAX_THREADS-1:0] thread_valid_r;
  logic [MAX_THREADS-1:0][KEY_W-1:0] thread_key_r;
  logic [MESH_ENTRIES-1:0] mesh_valid_r;
  // a mesh requester is known by its cluster and thread
  logic [MESH_ENTRIES-1:0][CLUSTER_W+TID_W-1:0] mesh_id_r;
  logic [MESH_ENTRIES-1:0][KEY_W-1:0] mesh_key_r;
  logic [MESH_ENTRIES-1:0][LIFE_W-1:0] mesh_life_r;
  logic [MESH_ENTRIES-1:0] mesh_own;
  logic [MESH_ENTRIES-1:0] mesh_free;
  logic [MESH_ENTRIES-1:0] mesh_pick;
  logic thread_hit;
  logic mesh_hit;

  always_comb begin
    for (int e = 0; e < MESH_ENTRIES; e++) begin
      mesh_own[e]  = mesh_valid_r[e] && (mesh_id_r[e] == {i_src.cluster, i_src.id});
      mesh_free[e] = !mesh_valid_r[e];
    end
    mesh_pick = '0;
    for (int e = MESH_ENTRIES - 1; e >= 0; e--) begin
      if (mesh_free[e]) begin
        mesh_pick = '0;
        mesh_pick[e] = 1'b1;
      end
    end
  end

  assign thread_hit = thread_valid_r[i_src.id] && (thread_key_r[i_src.id] == i_key);
  always_comb begin
    mesh_hit = 1'b0;
    for (int e = 0; e < MESH_ENTRIES; e++) begin
      if (mesh_own[e] && (mesh_key_r[e] == i_key)) begin
        mesh_hit = 1'b1;
      end
    end
  end
  assign o_sc_ok = i_src.mesh ? mesh_hit : thread_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thread_valid_r <= '0;
      mesh_valid_r   <= '0;
    end else begin
      // expiry
      for (int e = 0; e < MESH_ENTRIES; e++) begin
        if (mesh_valid_r[e]) begin
          if (mesh_life_r[e] == '0) begin
            mesh_valid_r[e] <= 1'b0;
          end else begin
            mesh_life_r[e] <= mesh_life_r[e] - 1'b1;
          end
        end
      end

      // a store, AMO or successful SC clears every match
      if (i_clear) begin
        for (int t = 0; t < MAX_THREADS; t++) begin
          if (thread_key_r[t] == i_key) begin
            thread_valid_r[t] <= 1'b0;
          end
        end
        for (int e = 0; e < MESH_ENTRIES; e++) begin
          if (mesh_key_r[e] == i_key) begin
            mesh_valid_r[e] <= 1'b0;
          end
        end
      end

      // every SC ends the reservation of its source
      if (i_sc) begin
        if (i_src.mesh) begin
          for (int e = 0; e < MESH_ENTRIES; e++) begin
            if (mesh_own[e]) begin
              mesh_valid_r[e] <= 1'b0;
            end
          end
        end else begin
          thread_valid_r[i_src.id] <= 1'b0;
        end
      end

      // a mesh LR reuses its own entry, else takes a free one, else gets none
      if (i_set) begin
        if (!i_src.mesh) begin
          thread_valid_r[i_src.id] <= 1'b1;
          thread_key_r[i_src.id]   <= i_key;
        end else if (mesh_own != '0) begin
          for (int e = 0; e < MESH_ENTRIES; e++) begin
            // an entry that would expire in this cycle is renewed
            if (mesh_own[e]) begin
              mesh_valid_r[e] <= 1'b1;
              mesh_key_r[e]   <= i_key;
              mesh_life_r[e]  <= LIFE_W'(LIFE);
            end
          end
        end else begin
          for (int e = 0; e < MESH_ENTRIES; e++) begin
            if (mesh_pick[e]) begin
              mesh_valid_r[e] <= 1'b1;
              mesh_id_r[e] <= {i_src.cluster, i_src.id};
              mesh_key_r[e] <= i_key;
              mesh_life_r[e] <= LIFE_W'(LIFE);
            end
          end
        end
      end
    end
  end

  a_one_mesh_entry_per_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set && i_src.mesh |-> $countones(
      mesh_own
  ) <= 1);
  a_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_set && i_sc));

endmodule
