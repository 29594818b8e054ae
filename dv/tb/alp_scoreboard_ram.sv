module alp_scoreboard_ram ();
  import "DPI-C" context function void alp_bd_attach(
    input string path,
    input int    words,
    input int    width
  );
  export "DPI-C" function alp_bd_peek;
  export "DPI-C" function alp_bd_poke;

  function automatic longint alp_bd_peek(input int index, input int chunk);
    return chunk == 0 ? longint'(fakeram7_2048x39.mem[index[10:0]]) : 64'd0;
  endfunction

  function automatic void alp_bd_poke(input int index, input int chunk, input longint value);
    if (chunk == 0) fakeram7_2048x39.mem[index[10:0]] = value[38:0];
  endfunction

  initial begin
    alp_bd_attach($sformatf("%m"), 2048, 39);
  end
endmodule

// bank macros of the full build, for error injection by a test
bind fakeram7_2048x39 alp_scoreboard_ram u_backdoor ();
