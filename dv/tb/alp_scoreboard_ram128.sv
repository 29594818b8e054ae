module alp_scoreboard_ram128 ();
  import "DPI-C" context function void alp_bd_attach(
    input string path,
    input int    words,
    input int    width
  );
  export "DPI-C" function alp_bd_peek;
  export "DPI-C" function alp_bd_poke;

  function automatic longint alp_bd_peek(input int index, input int chunk);
    return chunk == 0 ? longint'(fakeram7_128x64.mem[index[6:0]]) : 64'd0;
  endfunction

  function automatic void alp_bd_poke(input int index, input int chunk, input longint value);
    if (chunk == 0) fakeram7_128x64.mem[index[6:0]] = value;
  endfunction

  initial begin
    alp_bd_attach($sformatf("%m"), 128, 64);
  end
endmodule

// instruction cache data, for parity errors placed by a test
bind fakeram7_128x64 alp_scoreboard_ram128 u_backdoor ();
