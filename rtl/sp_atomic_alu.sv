// New value of the 8-byte word under an LR, SC or AMO
module sp_atomic_alu
  import sp_lsu_pkg::*;
(
    input  mem_kind_e  i_kind,
    input  amo_op_e    i_amo_op,
    input  mem_size_e  i_size,
    // A word op's half is told by the upper bytes of its mask
    /* verilator lint_off UNUSEDSIGNAL */
    input  byte_mask_t i_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    input  xdata_t     i_old,
    input  xdata_t     i_operand,
    output xdata_t     o_new
);

  localparam int unsigned HALF_W = XLEN / 2;

  // Operands
  // A word op works on the half that its mask names. Both halves are sign- or
  // zero-extended to 64 bits so that one 65-bit subtract serves every compare.
  logic                word_op;
  logic                high_half;
  logic                signed_cmp;
  logic   [HALF_W-1:0] old_half;
  logic   [HALF_W-1:0] operand_half;
  xdata_t              a;
  xdata_t              b;

  assign word_op      = i_size == SIZE_W;
  assign high_half    = word_op && i_mask[WORD_BYTES/2];
  assign signed_cmp   = i_amo_op == AMO_MIN || i_amo_op == AMO_MAX;
  assign old_half     = high_half ? i_old[XLEN-1:HALF_W] : i_old[HALF_W-1:0];
  assign operand_half = high_half ? i_operand[XLEN-1:HALF_W] : i_operand[HALF_W-1:0];

  always_comb begin
    a = i_old;
    b = i_operand;
    if (word_op) begin
      a = {{HALF_W{signed_cmp && old_half[HALF_W-1]}}, old_half};
      b = {{HALF_W{signed_cmp && operand_half[HALF_W-1]}}, operand_half};
    end
  end

  // Compare
  logic [XLEN:0] diff;
  logic          a_less;

  assign diff   = {signed_cmp && a[XLEN-1], a} - {signed_cmp && b[XLEN-1], b};
  assign a_less = diff[XLEN];

  // Operation
  xdata_t result;

  always_comb begin
    case (i_amo_op)
      AMO_ADD:           result = a + b;
      AMO_XOR:           result = a ^ b;
      AMO_AND:           result = a & b;
      AMO_OR:            result = a | b;
      AMO_MIN, AMO_MINU: result = a_less ? a : b;
      AMO_MAX, AMO_MAXU: result = a_less ? b : a;
      default:           result = b;
    endcase
    if (i_kind == KIND_SC) begin
      result = b;
    end
  end

  // Place the result
  always_comb begin
    o_new = i_old;
    if (i_kind == KIND_SC || i_kind == KIND_AMO) begin
      if (!word_op) begin
        o_new = result;
      end else if (high_half) begin
        o_new[XLEN-1:HALF_W] = result[HALF_W-1:0];
      end else begin
        o_new[HALF_W-1:0] = result[HALF_W-1:0];
      end
    end
  end

endmodule
