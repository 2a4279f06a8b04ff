// Atomic ALU testbench against the RISC-V AMO definitions

module tb_atomic_alu;
  import sp_lsu_pkg::*;

  parameter int unsigned RANDOM_CASES = 200000;

  mem_kind_e  kind;
  amo_op_e    amo_op;
  mem_size_e  size;
  byte_mask_t mask;
  xdata_t     old_word;
  xdata_t     operand;
  xdata_t     new_word;

  sp_atomic_alu u_dut (
      .i_kind   (kind),
      .i_amo_op (amo_op),
      .i_size   (size),
      .i_mask   (mask),
      .i_old    (old_word),
      .i_operand(operand),
      .o_new    (new_word)
  );

  `include "amo_ref.svh"

  longint unsigned edges64[$] = '{
      64'h0,
      64'h1,
      64'h2,
      64'hffff_ffff_ffff_ffff,
      64'hffff_ffff_ffff_fffe,
      64'h8000_0000_0000_0000,
      64'h8000_0000_0000_0001,
      64'h7fff_ffff_ffff_ffff,
      64'h7fff_ffff_ffff_fffe,
      64'h0000_0000_8000_0000,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_ffff_ffff,
      64'h0000_0001_0000_0000,
      64'hffff_ffff_0000_0000,
      64'h8000_0000_7fff_ffff,
      64'h7fff_ffff_8000_0000,
      64'h0000_0000_0000_0080
  };

  int errors = 0;
  int checks = 0;
  int op_seen[amo_op_e];

  task automatic check_one(mem_kind_e k, amo_op_e op, mem_size_e s, bit high, longint unsigned m,
                           longint unsigned r);
    longint unsigned exp_word;
    kind     = k;
    amo_op   = op;
    size     = s;
    mask     = (s == SIZE_D) ? 8'hff : (high ? 8'hf0 : 8'h0f);
    old_word = m;
    operand  = r;
    #1;
    exp_word = expect_word(k, op, s, high, m, r);
    checks++;
    if (k == KIND_AMO) op_seen[op]++;
    if (new_word !== exp_word) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR: kind %s op %s size %s high %0d old %h operand %h: got %h expected %h",
                 k.name(), op.name(), s.name(), high, m, r, new_word, exp_word);
      end
    end
  endtask

  function automatic longint unsigned rand64();
    longint unsigned v;
    v = {$urandom(), $urandom()};
    // Bias towards the sign and carry edges of both halves
    case ($urandom_range(
        0, 7
    ))
      0: v[63:32] = v[31] ? 32'hffff_ffff : 32'h0;
      1: v[31:0] = {v[31], 31'h0};
      2: v[62:0] = '1;
      3: v[30:0] = '1;
      default: ;
    endcase
    return v;
  endfunction

  amo_op_e ops[$] = '{
      AMO_SWAP,
      AMO_ADD,
      AMO_XOR,
      AMO_AND,
      AMO_OR,
      AMO_MIN,
      AMO_MAX,
      AMO_MINU,
      AMO_MAXU
  };

  initial begin
    int unsigned seed;
    longint unsigned m;
    longint unsigned r;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Every pair of edge values on every op, size and half
    foreach (ops[o]) begin
      foreach (edges64[i]) begin
        foreach (edges64[j]) begin
          check_one(KIND_AMO, ops[o], SIZE_D, 1'b0, edges64[i], edges64[j]);
          for (int h = 0; h < 2; h++) begin
            // The edge values go in the half under the op, and the other
            // half of each word holds something else
            m = h[0] ? {edges64[i][31:0], edges64[j][63:32]} : {edges64[j][63:32], edges64[i][31:0]};
            r = h[0] ? {edges64[j][31:0], edges64[i][63:32]} : {edges64[i][63:32], edges64[j][31:0]};
            check_one(KIND_AMO, ops[o], SIZE_W, h[0], m, r);
          end
        end
      end
    end

    // LR leaves the word, SC writes its value
    foreach (edges64[i]) begin
      foreach (edges64[j]) begin
        for (int h = 0; h < 2; h++) begin
          check_one(KIND_LR, AMO_ADD, SIZE_W, h[0], edges64[i], edges64[j]);
          check_one(KIND_SC, AMO_MAX, SIZE_W, h[0], edges64[i], edges64[j]);
        end
        check_one(KIND_LR, AMO_SWAP, SIZE_D, 1'b0, edges64[i], edges64[j]);
        check_one(KIND_SC, AMO_AND, SIZE_D, 1'b0, edges64[i], edges64[j]);
      end
    end

    // Random
    for (int n = 0; n < RANDOM_CASES; n++) begin
      mem_kind_e k;
      case ($urandom_range(
          0, 9
      ))
        0: k = KIND_LR;
        1: k = KIND_SC;
        default: k = KIND_AMO;
      endcase
      check_one(k, ops[$urandom_range(0, ops.size()-1)], ($urandom_range(0, 1
                ) != 0) ? SIZE_D : SIZE_W, 1'($urandom_range(0, 1)), rand64(), rand64());
    end

    foreach (ops[o]) begin
      if (!op_seen.exists(ops[o])) begin
        errors++;
        $display("ERROR: op %s never checked", ops[o].name());
      end
    end

    if (errors == 0) $display("PASS: %0d ALU checks", checks);
    else $display("FAIL: %0d of %0d ALU checks wrong", errors, checks);
    if (errors != 0) $fatal(1, "atomic ALU test failed");
    $finish;
  end

endmodule
