// Store queue totals for the barrier counters
module sp_store_queue_count
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 56
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events of this cycle
    input sq_alloc_t [DISP_SLOTS-1:0] i_alloc,
    input logic      [SQ_ENTRIES-1:0] i_kill,
    input logic      [SQ_ENTRIES-1:0] i_commit,
    input logic      [SQ_ENTRIES-1:0] i_drained,
    input logic      [SQ_ENTRIES-1:0] i_read_done,

    // LR and AMO entries whose read has not performed
    input logic [SQ_ENTRIES-1:0] i_read_open,

    // Entry state this cycle, for the assertions
    // verilator lint_off UNUSEDSIGNAL
    input logic [SQ_ENTRIES-1:0] i_is_uncommitted,
    input logic [SQ_ENTRIES-1:0] i_is_undrained,
    // verilator lint_on UNUSEDSIGNAL

    output logic [SQ_IDX_W:0] o_uncommitted,
    output logic [SQ_IDX_W:0] o_undrained,
    output logic [SQ_IDX_W:0] o_commit_cnt,
    output logic [SQ_IDX_W:0] o_drain_cnt,
    output logic [SQ_IDX_W:0] o_reads_open,
    output logic              o_read_done
);

  localparam int unsigned CNT_W = SQ_IDX_W + 1;

  logic [CNT_W-1:0] uncommitted_r;
  logic [CNT_W-1:0] uncommitted_nxt;
  logic [CNT_W-1:0] undrained_r;
  logic [CNT_W-1:0] undrained_nxt;
  logic [CNT_W-1:0] alloc_cnt;
  logic [CNT_W-1:0] kill_cnt;
  logic [CNT_W-1:0] commit_cnt;
  logic [CNT_W-1:0] drain_cnt;
  logic [CNT_W-1:0] reads_r;
  logic [CNT_W-1:0] reads_nxt;
  logic [CNT_W-1:0] read_alloc_cnt;
  logic [CNT_W-1:0] read_kill_cnt;

  always_comb begin
    alloc_cnt = '0;
    read_alloc_cnt = '0;
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      alloc_cnt = alloc_cnt + CNT_W'(i_alloc[k].valid);
      read_alloc_cnt = read_alloc_cnt +
          CNT_W'(i_alloc[k].valid && i_alloc[k].kind inside {KIND_LR, KIND_AMO});
    end
    kill_cnt      = '0;
    commit_cnt    = '0;
    drain_cnt     = '0;
    read_kill_cnt = '0;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      kill_cnt      = kill_cnt + CNT_W'(i_kill[i]);
      commit_cnt    = commit_cnt + CNT_W'(i_commit[i]);
      drain_cnt     = drain_cnt + CNT_W'(i_drained[i]);
      read_kill_cnt = read_kill_cnt + CNT_W'(i_kill[i] && i_read_open[i]);
    end
  end

  // A removed store was neither committed nor drained
  assign uncommitted_nxt = uncommitted_r + alloc_cnt - commit_cnt - kill_cnt;
  assign undrained_nxt   = undrained_r + alloc_cnt - drain_cnt - kill_cnt;

  // Only the atomic at the head performs, so at most one read ends a cycle
  assign o_read_done     = |i_read_done;
  assign reads_nxt       = reads_r + read_alloc_cnt - CNT_W'(o_read_done) - read_kill_cnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uncommitted_r <= '0;
      undrained_r   <= '0;
      reads_r       <= '0;
    end else begin
      uncommitted_r <= uncommitted_nxt;
      undrained_r   <= undrained_nxt;
      reads_r       <= reads_nxt;
    end
  end

  assign o_uncommitted = uncommitted_r;
  assign o_undrained   = undrained_r;
  assign o_commit_cnt  = commit_cnt;
  assign o_drain_cnt   = drain_cnt;
  assign o_reads_open  = reads_r;

`ifndef SYNTHESIS
  logic [CNT_W-1:0] uncommitted_seen;
  logic [CNT_W-1:0] undrained_seen;
  logic [CNT_W-1:0] reads_seen;

  always_comb begin
    uncommitted_seen = '0;
    undrained_seen   = '0;
    reads_seen       = '0;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      uncommitted_seen = uncommitted_seen + CNT_W'(i_is_uncommitted[i]);
      undrained_seen   = undrained_seen + CNT_W'(i_is_undrained[i]);
      reads_seen       = reads_seen + CNT_W'(i_read_open[i]);
    end
  end

  a_uncommitted_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) uncommitted_r == uncommitted_seen);

  a_undrained_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) undrained_r == undrained_seen);

  a_reads_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_r == reads_seen);

  a_one_read_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_read_done));

  a_read_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read_done & ~i_read_open) == '0 && (i_read_done & i_kill) == '0);

  a_events_of_own_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit & ~i_is_uncommitted) == '0 && (i_kill & ~i_is_uncommitted) == '0 &&
      (i_drained & ~i_is_undrained) == '0 && (i_commit & i_kill) == '0);
`endif

endmodule
