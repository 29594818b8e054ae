// Both tag copies of a slice, for tag parity errors placed by a test. An entry is 10 bits at
// (set * 8 + way) * 10, as the slice testbench flips them.
module alp_scoreboard_tags (
    input logic i_clk
);
  import "DPI-C" context function void alp_tag_attach(input string path);
  export "DPI-C" function alp_tag_peek;
  export "DPI-C" function alp_tag_flip;
  export "DPI-C" function alp_tag_state;

  localparam int ENTRIES = 512;
  localparam int ENTRY_W = 10;
  localparam int TAG_BITS = ENTRIES * ENTRY_W;

  logic [TAG_BITS-1:0] flip_a;
  logic [TAG_BITS-1:0] flip_b;

  function automatic int alp_tag_peek(input int entry, input int copy);
    logic [TAG_BITS-1:0] flat;
    flat = copy == 0 ? alp_slice.u_tags.tag_a_r : alp_slice.u_tags.tag_b_r;
    return int'(flat[entry[8:0]*ENTRY_W+:ENTRY_W]);
  endfunction

  // the slice writes its tags with nonblocking assignments, so a flip waits for the next edge
  function automatic void alp_tag_flip(input int entry, input int copy, input int bit_index);
    if (copy == 0) flip_a[entry[8:0]*ENTRY_W+bit_index[3:0]] = 1'b1;
    else flip_b[entry[8:0]*ENTRY_W+bit_index[3:0]] = 1'b1;
  endfunction

  // bit 0 valid, bit 1 dirty, bit 2 a flip waits
  function automatic int alp_tag_state(input int entry);
    logic [ENTRIES-1:0] valid;
    logic [ENTRIES-1:0] dirty;
    valid = alp_slice.u_tags.valid_r;
    dirty = alp_slice.u_tags.dirty_r;
    return {29'd0, |{flip_a, flip_b}, dirty[entry[8:0]], valid[entry[8:0]]};
  endfunction

  initial begin
    flip_a = '0;
    flip_b = '0;
    alp_tag_attach($sformatf("%m"));
  end

  always @(posedge i_clk) begin
    if (|flip_a) alp_slice.u_tags.tag_a_r <= alp_slice.u_tags.tag_a_r ^ flip_a;
    if (|flip_b) alp_slice.u_tags.tag_b_r <= alp_slice.u_tags.tag_b_r ^ flip_b;
    flip_a = '0;
    flip_b = '0;
  end
endmodule

bind alp_slice alp_scoreboard_tags u_tag_backdoor (.i_clk(i_clk));
