module alp_scoreboard_ram256 ();
  import "DPI-C" context function void alp_bd_attach(
    input string path,
    input int    words,
    input int    width
  );
  export "DPI-C" function alp_bd_peek;
  export "DPI-C" function alp_bd_poke;

  function automatic longint alp_bd_peek(input int index, input int chunk);
    logic [255:0] row;
    row = fakeram7_256x256.mem[index[7:0]];
    case (chunk)
      0: return row[63:0];
      1: return row[127:64];
      2: return row[191:128];
      default: return row[255:192];
    endcase
  endfunction

  function automatic void alp_bd_poke(input int index, input int chunk, input longint value);
    logic [255:0] row;
    row = fakeram7_256x256.mem[index[7:0]];
    case (chunk)
      0: row[63:0] = value;
      1: row[127:64] = value;
      2: row[191:128] = value;
      default: row[255:192] = value;
    endcase
    fakeram7_256x256.mem[index[7:0]] = row;
  endfunction

  initial begin
    alp_bd_attach($sformatf("%m"), 256, 256);
  end
endmodule

// bank macros of the reduced build, for error injection by a test
bind fakeram7_256x256 alp_scoreboard_ram256 u_backdoor ();
