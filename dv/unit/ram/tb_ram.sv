// Random read and write test of sp_ram_1rw against a plain array
module tb_ram #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned OPS   = 20000
) (
    input bit i_run
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit EXPECT_FLOPS = DEPTH * WIDTH <= 4096;

  logic clk;
  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  int unsigned checks;
  int unsigned hold_checks;
  bit holding;
  logic [WIDTH-1:0] held;
  int unsigned errors;
  int unsigned reads_per_quarter[4];

  initial begin
    clk = 1'b0;
    wait (i_run);
    forever #5 clk = ~clk;
  end

  sp_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Addresses near tile edges and the ends come up often
  function automatic logic [ADDR_W-1:0] random_addr();
    int unsigned pick = $urandom_range(0, 9);
    int unsigned edge_step = (DEPTH >= 8) ? DEPTH / 4 : 1;
    if (pick == 0) begin
      return ADDR_W'(($urandom_range(0, 3) * edge_step + DEPTH - 1 + $urandom_range(0, 1)) % DEPTH);
    end
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  // One access, with its read data checked just after the edge that took it
  task automatic access (input bit enable, input bit write, input logic [ADDR_W-1:0] where,
                         input logic [WIDTH-1:0] data);
    en    <= enable;
    we    <= write;
    addr  <= where;
    wdata <= data;
    @(posedge clk);
    #1;
    if (enable && !write && written[where]) begin
      checks++;
      reads_per_quarter[where[ADDR_W-1-:2]]++;
      if (rdata !== model[where]) begin
        errors++;
        $error("read of %0d returned %h, expected %h", where, rdata, model[where]);
      end
    end

    // Read data holds through idle cycles
    if (!enable && holding) begin
      hold_checks++;
      if (rdata !== held) begin
        errors++;
        $error("read data changed from %h to %h in an idle cycle", held, rdata);
      end
    end
    if (enable) begin
      holding = !write && written[where];
      held = model[where];
    end

    if (enable && write) begin
      model[where]   = data;
      written[where] = 1'b1;
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned pick;
    logic [ADDR_W-1:0] where;
    string kind;

    wait (i_run);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    if (dut.USE_FLOPS != EXPECT_FLOPS) begin
      $fatal(1, "%0dx%0d is not built from %s", DEPTH, WIDTH, EXPECT_FLOPS ? "flops" : "macros");
    end
    kind = EXPECT_FLOPS ? "flops" : "macros";

    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    repeat (3) @(posedge clk);

    // Fill every word, reading some back at once
    for (int unsigned i = 0; i < DEPTH; i++) begin
      where = ADDR_W'(i);
      access (1'b1, 1'b1, where, random_word());
      if ($urandom_range(0, 3) == 0) access (1'b1, 1'b0, where, random_word());
    end

    // Random mix, with random address and data also in idle cycles
    for (int unsigned i = 0; i < OPS; i++) begin
      pick = $urandom_range(0, 9);
      case (pick)
        0, 1: access (1'b0, $urandom_range(0, 1) == 1, random_addr(), random_word());
        2, 3, 4: access (1'b1, 1'b1, random_addr(), random_word());
        default: access (1'b1, 1'b0, random_addr(), random_word());
      endcase
    end

    // Write then read the same word back to back
    for (int unsigned i = 0; i < 200; i++) begin
      where = random_addr();
      access (1'b1, 1'b1, where, random_word());
      access (1'b1, 1'b0, where, random_word());
    end
    access (1'b0, 1'b0, '0, '0);

    for (int q = 0; q < 4; q++) begin
      if (reads_per_quarter[q] == 0) begin
        errors++;
        $error("no reads in quarter %0d of the address space", q);
      end
    end
    if (checks < OPS / 3 || hold_checks < OPS / 20) begin
      errors++;
      $error("only %0d reads and %0d idle cycles checked", checks, hold_checks);
    end

    if (errors != 0) begin
      $fatal(1, "FAIL %0dx%0d: %0d errors in %0d checked reads", DEPTH, WIDTH, errors, checks);
    end
    $display("PASS %0dx%0d (%s): %0d reads and %0d idle cycles checked", DEPTH, WIDTH, kind,
             checks, hold_checks);
    $finish;
  end

endmodule
