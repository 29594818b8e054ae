module alp_thread_exec
  import alp_pkg::*;
  import alp_thread_pkg::*;
(
  // the memory, FPU and CSR fields of the decode are not used here
  // verilator lint_off UNUSEDSIGNAL
  input dec_t            i_dec,
  // verilator lint_on UNUSEDSIGNAL
  input logic [XLEN-1:0] i_pc,
  input logic [XLEN-1:0] i_pc_target,
  input logic [XLEN-1:0] i_rs1,
  input logic [XLEN-1:0] i_rs2,

  output logic [   XLEN-1:0] o_result,
  output logic [   XLEN-1:0] o_addr,
  output logic [SLICE_W-1:0] o_hash,
  output logic               o_taken,
  output logic [   XLEN-1:0] o_target
);

  localparam logic [31:0] CANONICAL_NAN_S = 32'h7FC0_0000;

  logic [XLEN-1:0] op_a;
  logic [XLEN-1:0] op_b;
  logic [5:0] shamt;
  logic [XLEN-1:0] sum;
  logic [XLEN-1:0] alu;
  logic [31:0] alu_word;
  logic less;
  logic less_unsigned;
  logic equal;
  logic cond;
  logic [XLEN-1:0] pc_target;
  logic [XLEN-1:0] link;
  logic [XLEN-1:0] fmisc;

  assign op_a = i_dec.a_pc ? i_pc : i_rs1;
  assign op_b = i_dec.b_imm ? i_dec.imm : i_rs2;
  assign shamt = i_dec.word ? {1'b0, op_b[4:0]} : op_b[5:0];
  assign sum = (i_dec.alu == ALU_SUB) ? (op_a - op_b) : (op_a + op_b);
  assign less = $signed(op_a) < $signed(op_b);
  assign less_unsigned = op_a < op_b;
  assign equal = (i_rs1 == i_rs2);

  // integer ALU
  always_comb begin
    alu_word = '0;
    unique case (i_dec.alu)
      ALU_ADD, ALU_SUB: alu = sum;
      ALU_SLL: alu = op_a << shamt;
      ALU_SLT: alu = {63'd0, less};
      ALU_SLTU: alu = {63'd0, less_unsigned};
      ALU_XOR: alu = op_a ^ op_b;
      ALU_SRL: alu = op_a >> shamt;
      ALU_SRA: alu = $signed(op_a) >>> shamt;
      ALU_OR: alu = op_a | op_b;
      ALU_AND: alu = op_a & op_b;
      default: alu = op_b;
    endcase
    if (i_dec.word) begin
      unique case (i_dec.alu)
        ALU_SLL: alu_word = op_a[31:0] << shamt[4:0];
        ALU_SRL: alu_word = op_a[31:0] >> shamt[4:0];
        ALU_SRA: alu_word = $signed(op_a[31:0]) >>> shamt[4:0];
        default: alu_word = sum[31:0];
      endcase
      alu = {{32{alu_word[31]}}, alu_word};
    end
  end

  // branches and jumps
  always_comb begin
    unique case (i_dec.funct3)
      3'd0: cond = equal;
      3'd1: cond = !equal;
      3'd4: cond = $signed(i_rs1) < $signed(i_rs2);
      3'd5: cond = !($signed(i_rs1) < $signed(i_rs2));
      3'd6: cond = i_rs1 < i_rs2;
      default: cond = !(i_rs1 < i_rs2);
    endcase
  end

  assign pc_target = i_pc_target;
  assign o_addr = i_rs1 + i_dec.imm;
  assign link = i_pc + 64'd4;
  assign o_hash = line_hash(o_addr[OFFSET_W-1:6]);

  always_comb begin
    o_taken  = 1'b0;
    o_target = pc_target;
    unique case (i_dec.unit)
      UNIT_BRANCH: o_taken = cond;
      UNIT_JAL: o_taken = 1'b1;
      UNIT_JALR: begin
        o_taken  = 1'b1;
        o_target = {o_addr[XLEN-1:1], 1'b0};
      end
      default: o_taken = 1'b0;
    endcase
  end

  // FP moves, sign injection and classification
  always_comb begin
    logic [31:0] a_single;
    logic sign_b;
    logic sign;
    logic exp_zero;
    logic exp_ones;
    logic frac_zero;
    logic quiet;
    logic neg;

    a_single = (i_rs1[63:32] == 32'hFFFF_FFFF) ? i_rs1[31:0] : CANONICAL_NAN_S;
    // an unboxed single source is the canonical NaN, whose sign is 0
    sign_b = i_dec.dbl ? i_rs2[63] : ((i_rs2[63:32] == 32'hFFFF_FFFF) && i_rs2[31]);
    neg = i_dec.dbl ? i_rs1[63] : a_single[31];
    unique case (i_dec.fmisc)
      FMISC_SGNJN: sign = !sign_b;
      FMISC_SGNJX: sign = sign_b ^ neg;
      default: sign = sign_b;
    endcase

    if (i_dec.dbl) begin
      exp_zero = (i_rs1[62:52] == 11'd0);
      exp_ones = (i_rs1[62:52] == 11'h7FF);
      frac_zero = (i_rs1[51:0] == 52'd0);
      quiet = i_rs1[51];
    end else begin
      exp_zero = (a_single[30:23] == 8'd0);
      exp_ones = (a_single[30:23] == 8'hFF);
      frac_zero = (a_single[22:0] == 23'd0);
      quiet = a_single[22];
    end

    unique case (i_dec.fmisc)
      FMISC_MV_X: fmisc = i_dec.dbl ? i_rs1 : {{32{i_rs1[31]}}, i_rs1[31:0]};
      FMISC_MV_F: fmisc = i_dec.dbl ? i_rs1 : {32'hFFFF_FFFF, i_rs1[31:0]};
      FMISC_CLASS: begin
        fmisc = '0;
        fmisc[0] = neg && exp_ones && frac_zero;
        fmisc[1] = neg && !exp_zero && !exp_ones;
        fmisc[2] = neg && exp_zero && !frac_zero;
        fmisc[3] = neg && exp_zero && frac_zero;
        fmisc[4] = !neg && exp_zero && frac_zero;
        fmisc[5] = !neg && exp_zero && !frac_zero;
        fmisc[6] = !neg && !exp_zero && !exp_ones;
        fmisc[7] = !neg && exp_ones && frac_zero;
        fmisc[8] = exp_ones && !frac_zero && !quiet;
        fmisc[9] = exp_ones && !frac_zero && quiet;
      end
      default: begin
        if (i_dec.dbl) begin
          fmisc = {sign, i_rs1[62:0]};
        end else begin
          fmisc = {32'hFFFF_FFFF, sign, a_single[30:0]};
        end
      end
    endcase
  end

  always_comb begin
    unique case (i_dec.unit)
      UNIT_JAL, UNIT_JALR: o_result = link;
      UNIT_FMISC: o_result = fmisc;
      default: o_result = alu;
    endcase
  end

endmodule
