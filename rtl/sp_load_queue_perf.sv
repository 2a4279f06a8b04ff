// Load perform events and the count of loads not yet performed
//
// A load performs when it is on its pipe's writeback port, with data or a
// fault. The count goes up by the loads allocated and down by the loads that
// perform, and a flush takes off the unperformed loads it removes, counted
// in the flush cycle.
module sp_load_queue_perf
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 72,
    parameter int unsigned LD_PIPES   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input lq_alloc_t [DISP_SLOTS-1:0] i_alloc,
    input logic                       i_flush_valid,
    input age_t                       i_flush_age,
    input logic      [LQ_ENTRIES-1:0] i_kill,
    input logic      [LQ_ENTRIES-1:0] i_free,
    input logic      [LQ_ENTRIES-1:0] i_wrap,
    // The line and class matter only to the violation searches
    // verilator lint_off UNUSEDSIGNAL
    input lq_wb_t    [  LD_PIPES-1:0] i_wb,
    // verilator lint_on UNUSEDSIGNAL

    output ld_perf_t [LD_PIPES-1:0] o_ld_perf,
    output logic     [  LQ_IDX_W:0] o_unperf_cnt
);

  localparam int unsigned N = LQ_ENTRIES;
  localparam int unsigned CNT_W = LQ_IDX_W + 1;

  logic     [       N-1:0] unperf_r;
  logic     [       N-1:0] unperf_nxt;
  logic     [       N-1:0] alloc_hit;
  logic     [       N-1:0] perf_hit;
  ld_perf_t [LD_PIPES-1:0] perf;
  logic     [   CNT_W-1:0] count_r;
  logic     [   CNT_W-1:0] count_nxt;
  logic     [   CNT_W-1:0] alloc_count;
  logic     [   CNT_W-1:0] perf_count;
  logic     [   CNT_W-1:0] kill_count;

  // Perform events. A load removed by this cycle's flush does not perform.
  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      perf[p].valid = i_wb[p].valid && !(i_flush_valid && !age_older(i_wb[p].age, i_flush_age));
      perf[p].pos.idx = i_wb[p].lq_idx;
      perf[p].pos.wrap = 1'b0;
      for (int unsigned i = 0; i < N; i++) begin
        perf[p].pos.wrap |= 32'(i_wb[p].lq_idx) == i && i_wrap[i];
      end
    end
  end

  assign o_ld_perf = perf;

  // Unperformed entries
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      alloc_hit[i] = 1'b0;
      perf_hit[i]  = 1'b0;
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        alloc_hit[i] |= i_alloc[k].valid && 32'(i_alloc[k].pos.idx) == i;
      end
      for (int unsigned p = 0; p < LD_PIPES; p++) begin
        perf_hit[i] |= perf[p].valid && 32'(perf[p].pos.idx) == i;
      end
      unperf_nxt[i] = (unperf_r[i] && !perf_hit[i] && !i_kill[i]) || alloc_hit[i];
    end
  end

  // Count
  always_comb begin
    alloc_count = '0;
    perf_count  = '0;
    kill_count  = '0;
    for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
      alloc_count += CNT_W'(i_alloc[k].valid);
    end
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      perf_count += CNT_W'(perf[p].valid);
    end
    for (int unsigned i = 0; i < N; i++) begin
      kill_count += CNT_W'(i_kill[i] && unperf_r[i]);
    end
    count_nxt = count_r + alloc_count - perf_count - kill_count;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unperf_r <= '0;
      count_r  <= '0;
    end else begin
      unperf_r <= unperf_nxt;
      count_r  <= count_nxt;
    end
  end

  assign o_unperf_cnt = count_r;

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [CNT_W-1:0] unperf_total;

  always_comb begin
    unperf_total = '0;
    for (int unsigned i = 0; i < N; i++) begin
      unperf_total += CNT_W'(unperf_r[i]);
    end
  end

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == unperf_total);

  // A load performs once, and leaves at retire only after it has performed
  a_perf_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (perf_hit & ~unperf_r) == '0);

  a_free_performed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~i_kill & unperf_r) == '0);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= N);
`endif

endmodule
