// Synchronous first-word fall-through FIFO in flops
//
// The head entry is on o_rdata whenever o_empty is low. A push and a pop may
// share a cycle, also when the FIFO is full, but a pop never bypasses a push
// into an empty FIFO.
module sp_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic               o_empty,
    output logic [  WIDTH-1:0] o_rdata,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] mem_nxt[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  assign push = i_push && (!o_full || i_pop);
  assign pop  = i_pop && !o_empty;

  // Pointers and count
  always_comb begin
    head_nxt  = head_r;
    tail_nxt  = tail_r;
    count_nxt = count_r;

    if (push) begin
      tail_nxt = (tail_r == LAST) ? '0 : tail_r + 1'b1;
    end

    if (pop) begin
      head_nxt = (head_r == LAST) ? '0 : head_r + 1'b1;
    end

    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // Storage
  always_comb begin
    mem_nxt = mem_r;

    if (push) begin
      mem_nxt[tail_r] = i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    mem_r <= mem_nxt;
  end

  assign o_rdata = mem_r[head_r];
  assign o_full  = count_r == COUNT_W'(DEPTH);
  assign o_empty = count_r == '0;
  assign o_count = count_r;

`ifndef SYNTHESIS
  if (DEPTH < 1) begin : g_bad_depth
    $error("sp_fifo: DEPTH %0d must be at least 1", DEPTH);
  end

  // Handshakes
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_pop}));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && o_full |-> i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  // Invariants
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == '0 || count_r == COUNT_W'(DEPTH)) == (head_r == tail_r));
`endif

endmodule
