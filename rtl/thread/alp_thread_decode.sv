module alp_thread_decode
  import alp_pkg::*;
  import alp_thread_pkg::*;
(
  input  logic [31:0] i_insn,
  output dec_t        o_dec
);

  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [4:0] rs2;
  logic [4:0] rd;
  logic [4:0] rs1;
  logic [XLEN-1:0] imm_i;
  logic [XLEN-1:0] imm_s;
  logic [XLEN-1:0] imm_b;
  logic [XLEN-1:0] imm_u;
  logic [XLEN-1:0] imm_j;
  logic fmt_ok;
  logic rm_ok;

  assign opcode = i_insn[6:0];
  assign funct3 = i_insn[14:12];
  assign funct7 = i_insn[31:25];
  assign funct5 = i_insn[31:27];
  assign rs2 = i_insn[24:20];
  assign rs1 = i_insn[19:15];
  assign rd = i_insn[11:7];

  assign imm_i = {{52{i_insn[31]}}, i_insn[31:20]};
  assign imm_s = {{52{i_insn[31]}}, i_insn[31:25], i_insn[11:7]};
  assign imm_b = {{51{i_insn[31]}}, i_insn[31], i_insn[7], i_insn[30:25], i_insn[11:8], 1'b0};
  assign imm_u = {{32{i_insn[31]}}, i_insn[31:12], 12'b0};
  assign imm_j = {{43{i_insn[31]}}, i_insn[31], i_insn[19:12], i_insn[20], i_insn[30:21], 1'b0};

  // single and double formats only; rm 5 and 6 are reserved
  assign fmt_ok = (i_insn[26] == 1'b0);
  assign rm_ok = (funct3 != 3'd5) && (funct3 != 3'd6);

  always_comb begin
    o_dec = '0;
    o_dec.unit = UNIT_ALU;
    o_dec.alu = ALU_ADD;
    o_dec.funct3 = funct3;
    o_dec.mop = MOP_LOAD;
    o_dec.amo = AMO_SWAP;
    o_dec.size = size_e'(funct3[1:0]);
    o_dec.fop = FOP_ADD;
    o_dec.ifmt = IFMT_L;
    o_dec.fmisc = FMISC_SGNJ;
    o_dec.dbl = i_insn[25];
    o_dec.illegal = 1'b0;

    unique case (opcode)
      OPC_LUI: begin
        o_dec.alu   = ALU_PASS_B;
        o_dec.b_imm = 1'b1;
        o_dec.imm   = imm_u;
        o_dec.rd_wr = 1'b1;
      end

      OPC_AUIPC: begin
        o_dec.a_pc  = 1'b1;
        o_dec.b_imm = 1'b1;
        o_dec.imm   = imm_u;
        o_dec.rd_wr = 1'b1;
      end

      OPC_JAL: begin
        o_dec.unit  = UNIT_JAL;
        o_dec.imm   = imm_j;
        o_dec.rd_wr = 1'b1;
      end

      OPC_JALR: begin
        o_dec.unit = UNIT_JALR;
        o_dec.imm = imm_i;
        o_dec.rs1_used = 1'b1;
        o_dec.rd_wr = 1'b1;
        o_dec.illegal = (funct3 != 3'd0);
      end

      OPC_BRANCH: begin
        o_dec.unit = UNIT_BRANCH;
        o_dec.imm = imm_b;
        o_dec.rs1_used = 1'b1;
        o_dec.rs2_used = 1'b1;
        o_dec.illegal = (funct3 == 3'd2) || (funct3 == 3'd3);
      end

      OPC_LOAD, OPC_LOAD_FP: begin
        o_dec.unit = UNIT_MEM;
        o_dec.mop = MOP_LOAD;
        o_dec.imm = imm_i;
        o_dec.rs1_used = 1'b1;
        o_dec.rd_wr = 1'b1;
        o_dec.load_signed = ~funct3[2];
        if (opcode == OPC_LOAD_FP) begin
          o_dec.fp = 1'b1;
          o_dec.rd_fp = 1'b1;
          o_dec.illegal = (funct3 != 3'd2) && (funct3 != 3'd3);
        end else begin
          o_dec.illegal = (funct3 == 3'd7);
        end
      end

      OPC_STORE, OPC_STORE_FP: begin
        o_dec.unit = UNIT_MEM;
        o_dec.mop = MOP_STORE;
        o_dec.imm = imm_s;
        o_dec.rs1_used = 1'b1;
        o_dec.rs2_used = 1'b1;
        if (opcode == OPC_STORE_FP) begin
          o_dec.fp = 1'b1;
          o_dec.rs2_fp = 1'b1;
          o_dec.illegal = (funct3 != 3'd2) && (funct3 != 3'd3);
        end else begin
          o_dec.illegal = funct3[2];
        end
      end

      OPC_AMO: begin
        o_dec.unit = UNIT_MEM;
        o_dec.rs1_used = 1'b1;
        o_dec.rd_wr = 1'b1;
        o_dec.load_signed = 1'b1;
        o_dec.aq = i_insn[26];
        o_dec.rl = i_insn[25];
        o_dec.illegal = (funct3 != 3'd2) && (funct3 != 3'd3);
        o_dec.rs2_used = 1'b1;
        o_dec.mop = MOP_AMO;
        unique case (funct5)
          5'b00010: begin
            o_dec.mop = MOP_LR;
            o_dec.rs2_used = 1'b0;
            o_dec.illegal = o_dec.illegal || (rs2 != 5'd0);
          end
          5'b00011: o_dec.mop = MOP_SC;
          5'b00001: o_dec.amo = AMO_SWAP;
          5'b00000: o_dec.amo = AMO_ADD;
          5'b00100: o_dec.amo = AMO_XOR;
          5'b01100: o_dec.amo = AMO_AND;
          5'b01000: o_dec.amo = AMO_OR;
          5'b10000: o_dec.amo = AMO_MIN;
          5'b10100: o_dec.amo = AMO_MAX;
          5'b11000: o_dec.amo = AMO_MINU;
          5'b11100: o_dec.amo = AMO_MAXU;
          default:  o_dec.illegal = 1'b1;
        endcase
      end

      OPC_OP_IMM, OPC_OP_IMM_32: begin
        o_dec.b_imm = 1'b1;
        o_dec.imm = imm_i;
        o_dec.rs1_used = 1'b1;
        o_dec.rd_wr = 1'b1;
        o_dec.word = (opcode == OPC_OP_IMM_32);
        unique case (funct3)
          3'd0: o_dec.alu = ALU_ADD;
          3'd1: begin
            o_dec.alu = ALU_SLL;
            o_dec.illegal = o_dec.word ? (funct7 != 7'd0) : (i_insn[31:26] != 6'd0);
          end
          3'd2: begin
            o_dec.alu = ALU_SLT;
            o_dec.illegal = o_dec.word;
          end
          3'd3: begin
            o_dec.alu = ALU_SLTU;
            o_dec.illegal = o_dec.word;
          end
          3'd4: begin
            o_dec.alu = ALU_XOR;
            o_dec.illegal = o_dec.word;
          end
          3'd5: begin
            o_dec.alu = i_insn[30] ? ALU_SRA : ALU_SRL;
            o_dec.illegal = o_dec.word ? ({funct7[6], funct7[4:0]} != 6'd0)
                                       : ({i_insn[31], i_insn[29:26]} != 5'd0);
          end
          3'd6: begin
            o_dec.alu = ALU_OR;
            o_dec.illegal = o_dec.word;
          end
          default: begin
            o_dec.alu = ALU_AND;
            o_dec.illegal = o_dec.word;
          end
        endcase
      end

      OPC_OP, OPC_OP_32: begin
        o_dec.rs1_used = 1'b1;
        o_dec.rs2_used = 1'b1;
        o_dec.rd_wr = 1'b1;
        o_dec.word = (opcode == OPC_OP_32);
        if (funct7 == 7'b0000001) begin
          // M extension: multiplies stay in the thread, divides go to the quad FPU
          if (!funct3[2]) begin
            o_dec.unit = UNIT_MUL;
            o_dec.illegal = o_dec.word && (funct3 != 3'd0);
          end else begin
            o_dec.unit = UNIT_FPU;
            o_dec.ifmt = o_dec.word ? IFMT_W : IFMT_L;
            unique case (funct3[1:0])
              2'd0: o_dec.fop = FOP_IDIV;
              2'd1: o_dec.fop = FOP_IDIVU;
              2'd2: o_dec.fop = FOP_IREM;
              default: o_dec.fop = FOP_IREMU;
            endcase
          end
        end else begin
          unique case (funct3)
            3'd0: o_dec.alu = i_insn[30] ? ALU_SUB : ALU_ADD;
            3'd1: o_dec.alu = ALU_SLL;
            3'd2: o_dec.alu = ALU_SLT;
            3'd3: o_dec.alu = ALU_SLTU;
            3'd4: o_dec.alu = ALU_XOR;
            3'd5: o_dec.alu = i_insn[30] ? ALU_SRA : ALU_SRL;
            3'd6: o_dec.alu = ALU_OR;
            default: o_dec.alu = ALU_AND;
          endcase
          o_dec.illegal = ({funct7[6], funct7[4:0]} != 6'd0)
                       || (funct7[5] && (funct3 != 3'd0) && (funct3 != 3'd5))
                       || (o_dec.word && (funct3 != 3'd0) && (funct3 != 3'd1) && (funct3 != 3'd5));
        end
      end

      OPC_MISC_MEM: begin
        unique case (funct3)
          3'd0: o_dec.unit = UNIT_FENCE;
          3'd1: o_dec.unit = UNIT_FENCE_I;
          3'd2: begin
            o_dec.unit = UNIT_MEM;
            o_dec.rs1_used = 1'b1;
            o_dec.size = SIZE_D;
            unique case (i_insn[31:20])
              12'd0:   o_dec.mop = MOP_CBO_INVAL;
              12'd1:   o_dec.mop = MOP_CBO_CLEAN;
              12'd2:   o_dec.mop = MOP_CBO_FLUSH;
              default: o_dec.illegal = 1'b1;
            endcase
            o_dec.illegal = o_dec.illegal || (rd != 5'd0);
          end
          default: o_dec.illegal = 1'b1;
        endcase
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'd0) begin
          o_dec.illegal = (rd != 5'd0) || (rs1 != 5'd0);
          unique case (i_insn[31:20])
            12'h000: o_dec.unit = UNIT_ECALL;
            12'h001: o_dec.unit = UNIT_EBREAK;
            12'h302: o_dec.unit = UNIT_MRET;
            12'h105: o_dec.unit = UNIT_WFI;
            default: o_dec.illegal = 1'b1;
          endcase
        end else begin
          o_dec.unit = UNIT_CSR;
          o_dec.rd_wr = 1'b1;
          o_dec.rs1_used = ~funct3[2];
          o_dec.imm = {59'd0, rs1};
          o_dec.csr_write = (funct3[1:0] == 2'd1) || (rs1 != 5'd0);
          o_dec.illegal = (funct3 == 3'd4);
        end
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        o_dec.unit = UNIT_FPU;
        o_dec.fp = 1'b1;
        o_dec.has_rm = 1'b1;
        o_dec.rs1_used = 1'b1;
        o_dec.rs1_fp = 1'b1;
        o_dec.rs2_used = 1'b1;
        o_dec.rs2_fp = 1'b1;
        o_dec.rs3_used = 1'b1;
        o_dec.rd_wr = 1'b1;
        o_dec.rd_fp = 1'b1;
        unique case (opcode)
          OPC_MADD:  o_dec.fop = FOP_MADD;
          OPC_MSUB:  o_dec.fop = FOP_MSUB;
          OPC_NMSUB: o_dec.fop = FOP_NMSUB;
          default:   o_dec.fop = FOP_NMADD;
        endcase
        o_dec.illegal = !fmt_ok || !rm_ok;
      end

      OPC_OP_FP: begin
        o_dec.fp = 1'b1;
        o_dec.unit = UNIT_FPU;
        o_dec.rs1_used = 1'b1;
        o_dec.rs1_fp = 1'b1;
        o_dec.rs2_used = 1'b1;
        o_dec.rs2_fp = 1'b1;
        o_dec.rd_wr = 1'b1;
        o_dec.rd_fp = 1'b1;
        o_dec.has_rm = 1'b1;
        o_dec.illegal = !fmt_ok;
        unique case (funct7[6:2])
          5'b00000: o_dec.fop = FOP_ADD;
          5'b00001: o_dec.fop = FOP_SUB;
          5'b00010: o_dec.fop = FOP_MUL;
          5'b00011: o_dec.fop = FOP_DIV;
          5'b01011: begin
            o_dec.fop = FOP_SQRT;
            o_dec.rs2_used = 1'b0;
            o_dec.illegal = o_dec.illegal || (rs2 != 5'd0);
          end
          5'b00100: begin
            o_dec.unit   = UNIT_FMISC;
            o_dec.has_rm = 1'b0;
            unique case (funct3)
              3'd0: o_dec.fmisc = FMISC_SGNJ;
              3'd1: o_dec.fmisc = FMISC_SGNJN;
              3'd2: o_dec.fmisc = FMISC_SGNJX;
              default: o_dec.illegal = 1'b1;
            endcase
          end
          5'b00101: begin
            o_dec.has_rm = 1'b0;
            o_dec.fop = funct3[0] ? FOP_MAX : FOP_MIN;
            o_dec.illegal = o_dec.illegal || (funct3[2:1] != 2'd0);
          end
          5'b01000: begin
            // fcvt.s.d and fcvt.d.s
            o_dec.fop = FOP_F2F;
            o_dec.rs2_used = 1'b0;
            o_dec.illegal = o_dec.illegal || (rs2 != {4'd0, ~i_insn[25]});
          end
          5'b10100: begin
            o_dec.has_rm = 1'b0;
            o_dec.rd_fp  = 1'b0;
            unique case (funct3)
              3'd0: o_dec.fop = FOP_LE;
              3'd1: o_dec.fop = FOP_LT;
              3'd2: o_dec.fop = FOP_EQ;
              default: o_dec.illegal = 1'b1;
            endcase
          end
          5'b11000: begin
            o_dec.fop = FOP_F2I;
            o_dec.rs2_used = 1'b0;
            o_dec.rd_fp = 1'b0;
            o_dec.ifmt = ifmt_e'(rs2[1:0]);
            o_dec.illegal = o_dec.illegal || (rs2[4:2] != 3'd0);
          end
          5'b11010: begin
            o_dec.fop = FOP_I2F;
            o_dec.rs1_fp = 1'b0;
            o_dec.rs2_used = 1'b0;
            o_dec.ifmt = ifmt_e'(rs2[1:0]);
            o_dec.illegal = o_dec.illegal || (rs2[4:2] != 3'd0);
          end
          5'b11100: begin
            o_dec.unit = UNIT_FMISC;
            o_dec.has_rm = 1'b0;
            o_dec.rs2_used = 1'b0;
            o_dec.rd_fp = 1'b0;
            o_dec.fmisc = funct3[0] ? FMISC_CLASS : FMISC_MV_X;
            o_dec.illegal = o_dec.illegal || (rs2 != 5'd0) || (funct3[2:1] != 2'd0);
          end
          5'b11110: begin
            o_dec.unit = UNIT_FMISC;
            o_dec.has_rm = 1'b0;
            o_dec.rs1_fp = 1'b0;
            o_dec.rs2_used = 1'b0;
            o_dec.fmisc = FMISC_MV_F;
            o_dec.illegal = o_dec.illegal || (rs2 != 5'd0) || (funct3 != 3'd0);
          end
          default:  o_dec.illegal = 1'b1;
        endcase
        o_dec.illegal = o_dec.illegal || (o_dec.has_rm && !rm_ok);
      end

      default: o_dec.illegal = 1'b1;
    endcase

    // nothing but the trap may follow an illegal encoding
    if (o_dec.illegal) begin
      o_dec.unit = UNIT_ALU;
      o_dec.rd_wr = 1'b0;
      o_dec.rs1_used = 1'b0;
      o_dec.rs2_used = 1'b0;
      o_dec.rs3_used = 1'b0;
      o_dec.fp = 1'b0;
      o_dec.csr_write = 1'b0;
      o_dec.aq = 1'b0;
      o_dec.rl = 1'b0;
    end

    // x0 is never a destination of the integer file
    if (!o_dec.rd_fp && (rd == 5'd0)) begin
      o_dec.rd_wr = 1'b0;
    end
  end

endmodule
