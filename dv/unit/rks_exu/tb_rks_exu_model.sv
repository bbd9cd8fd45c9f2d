// Reference functions for the integer execution unit testbench

package tb_rks_exu_model;
  import rks_pkg::*;

  function automatic xlen_t sext32(int value);
    longint wide;
    wide = value;
    return xlen_t'(wide);
  endfunction

  function automatic xlen_t ref_alu(alu_op_e op, bit word, xlen_t a, xlen_t b, xlen_t imm,
                                    xlen_t pc);
    longint      sa;
    longint      sb;
    int          wa;
    int          wb;
    int unsigned ua;
    sa = a;
    sb = b;
    wa = a[31:0];
    wb = b[31:0];
    ua = a[31:0];
    if (word) begin
      case (op)
        ALU_ADD: return sext32(wa + wb);
        ALU_SUB: return sext32(wa - wb);
        ALU_SLL: return sext32(wa << b[4:0]);
        ALU_SRL: return sext32(int'(ua >> b[4:0]));
        ALU_SRA: return sext32(wa >>> b[4:0]);
        default: return 'x;
      endcase
    end
    case (op)
      ALU_ADD:   return a + b;
      ALU_SUB:   return a - b;
      ALU_SLL:   return a << b[5:0];
      ALU_SLT:   return (sa < sb) ? 64'd1 : 64'd0;
      ALU_SLTU:  return (a < b) ? 64'd1 : 64'd0;
      ALU_XOR:   return a ^ b;
      ALU_SRL:   return a >> b[5:0];
      ALU_SRA:   return xlen_t'(sa >>> b[5:0]);
      ALU_OR:    return a | b;
      ALU_AND:   return a & b;
      ALU_LUI:   return imm;
      ALU_AUIPC: return pc + imm;
      default:   return 'x;
    endcase
  endfunction

  function automatic xlen_t ref_mul(mul_op_e op, bit word, xlen_t a, xlen_t b);
    logic signed [127:0] sa;
    logic signed [127:0] sb;
    logic signed [127:0] product;
    sa = (op == MUL_MULH || op == MUL_MULHSU) ? {{64{a[63]}}, a} : {64'd0, a};
    sb = (op == MUL_MULH) ? {{64{b[63]}}, b} : {64'd0, b};
    product = sa * sb;
    if (op == MUL_MUL) begin
      return word ? sext32(product[31:0]) : product[63:0];
    end
    return product[127:64];
  endfunction

  // RISC-V results for divide by zero and signed overflow
  function automatic xlen_t ref_div(div_op_e op, bit word, xlen_t a, xlen_t b);
    bit rem;
    bit is_signed;
    rem       = (op == DIV_REM) || (op == DIV_REMU);
    is_signed = (op == DIV_DIV) || (op == DIV_REM);
    if (word) begin
      int          sa;
      int          sb;
      int unsigned ua;
      int unsigned ub;
      sa = a[31:0];
      sb = b[31:0];
      ua = a[31:0];
      ub = b[31:0];
      if (ub == 0) begin
        return rem ? sext32(sa) : '1;
      end
      if (is_signed) begin
        if (sa == 32'sh8000_0000 && sb == -1) begin
          return rem ? '0 : sext32(sa);
        end
        return rem ? sext32(sa % sb) : sext32(sa / sb);
      end
      return rem ? sext32(int'(ua % ub)) : sext32(int'(ua / ub));
    end else begin
      longint sa;
      longint sb;
      sa = a;
      sb = b;
      if (b == 0) begin
        return rem ? a : '1;
      end
      if (is_signed) begin
        if (sa == 64'sh8000_0000_0000_0000 && sb == -1) begin
          return rem ? '0 : a;
        end
        return rem ? xlen_t'(sa % sb) : xlen_t'(sa / sb);
      end
      return rem ? a % b : a / b;
    end
  endfunction

  function automatic xlen_t ref_npc(uop_class_e uclass, br_op_e op, xlen_t a, xlen_t b, xlen_t imm,
                                    xlen_t pc, bit rvc);
    longint sa;
    longint sb;
    bit     taken;
    sa = a;
    sb = b;
    if (uclass == UC_JAL) begin
      return pc + imm;
    end
    if (uclass == UC_JALR) begin
      return (a + imm) & ~64'd1;
    end
    case (op)
      BR_EQ:   taken = a == b;
      BR_NE:   taken = a != b;
      BR_LT:   taken = sa < sb;
      BR_GE:   taken = sa >= sb;
      BR_LTU:  taken = a < b;
      default: taken = a >= b;
    endcase
    return taken ? pc + imm : pc + (rvc ? 64'd2 : 64'd4);
  endfunction

  // Testbench CSR file: addresses ending in hex E are illegal
  function automatic csr_rsp_t csr_model(tid_t tid, logic [11:0] addr);
    csr_rsp_t rsp;
    rsp.illegal = addr[3:0] == 4'he;
    rsp.rdata   = {addr, 20'ha5c3e, 28'h1234567, 4'(tid)};
    return rsp;
  endfunction

  // Squash rule of the specification: same thread, and all or not older
  // than first counted from the head
  // The whole thread, or ROB ids from first up to stop, circularly within a
  // partition of part_size entries based at zero
  function automatic bit squash_kills(squash_t sq, tid_t tid, robid_t robid, int part_size);
    int unsigned offset;
    int unsigned length;
    if (!sq.valid || sq.tid != tid) begin
      return 1'b0;
    end
    if (sq.all) begin
      return 1'b1;
    end
    offset = (int'(robid) - int'(sq.first) + part_size) % part_size;
    length = (int'(sq.stop) - int'(sq.first) + part_size) % part_size;
    return offset < length;
  endfunction

endpackage
