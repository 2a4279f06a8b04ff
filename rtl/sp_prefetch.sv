// Stride prefetcher
//
// Loads leaving load stage 3 train a table of strides by PC hash, and each
// confident entry keeps a frontier up to PF_DEPTH steps ahead of its demand
// stream. The table hands one frontier line a cycle to a small queue, which
// offers the lines to load stage 0 as probes until each probe ends. An epoch
// moves on every mode change and whenever the prefetcher is disabled, so that
// the pipes drop probes in flight and their results are ignored here.
module sp_prefetch
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LD_PIPES   = 2,
    parameter int unsigned PF_ENTRIES = 16,
    parameter int unsigned PF_DEPTH   = 8,
    parameter int unsigned PF_QUEUE   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_pf_enable,
    // Only the translation enable matters here
    // verilator lint_off UNUSEDSIGNAL
    input xlate_ctrl_t i_xlate,
    // verilator lint_on UNUSEDSIGNAL
    input logic        i_mode_change,

    input age_t i_retire_age,
    input logic i_flush_valid,
    input age_t i_flush_age,

    input pf_train_t [LD_PIPES-1:0] i_train,

    output pf_probe_t [LD_PIPES-1:0] o_probe,
    input  logic      [LD_PIPES-1:0] i_probe_take,
    output pf_epoch_t                o_epoch,
    input  pf_done_t  [LD_PIPES-1:0] i_probe_done,

    input logic      [PTW_SLOTS-1:0] i_walk_busy,
    input walk_end_t                 i_walk_end
);

  localparam int unsigned ENTRY_W = $clog2(PF_ENTRIES);

  // Epoch
  pf_epoch_t epoch_r;
  pf_epoch_t epoch_nxt;
  logic enable_r;
  logic disabled_now;

  assign disabled_now = enable_r && !i_pf_enable;
  assign epoch_nxt = (i_mode_change || disabled_now) ? epoch_r + 1'b1 : epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r  <= '0;
      enable_r <= 1'b0;
    end else begin
      epoch_r  <= epoch_nxt;
      enable_r <= i_pf_enable;
    end
  end

  assign o_epoch = epoch_r;

  // Table and queue. An advance in the cycle of a mode change is lost with
  // the table and the queue, so the change need not stop it.
  logic advance_valid;
  va_line_t advance_line;
  logic [ENTRY_W-1:0] advance_src;
  logic queue_room;
  logic [PF_ENTRIES-1:0] hold;
  logic [PF_ENTRIES-1:0] stop;
  logic [VPN_W-1:0] stop_vpn;

  sp_prefetch_table #(
      .LD_PIPES  (LD_PIPES),
      .PF_ENTRIES(PF_ENTRIES),
      .PF_DEPTH  (PF_DEPTH)
  ) u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_mode_change),
      .i_advance_enable(i_pf_enable),
      .i_xlate_en      (i_xlate.en),
      .i_retire_age    (i_retire_age),
      .i_flush_valid   (i_flush_valid),
      .i_flush_age     (i_flush_age),
      .i_train         (i_train),
      .i_queue_room    (queue_room),
      .o_advance_valid (advance_valid),
      .o_advance_line  (advance_line),
      .o_advance_src   (advance_src),
      .i_hold          (hold),
      .i_stop          (stop),
      .i_stop_vpn      (stop_vpn)
  );

  sp_prefetch_queue #(
      .LD_PIPES  (LD_PIPES),
      .PF_ENTRIES(PF_ENTRIES),
      .PF_QUEUE  (PF_QUEUE)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_empty       (i_mode_change || !i_pf_enable),
      .i_offer_enable(i_pf_enable && !i_mode_change),
      .i_epoch       (epoch_r),
      .i_insert_valid(advance_valid),
      .i_insert_line (advance_line),
      .i_insert_src  (advance_src),
      .o_room        (queue_room),
      .o_probe       (o_probe),
      .i_probe_take  (i_probe_take),
      .i_probe_done  (i_probe_done),
      .i_walk_busy   (i_walk_busy),
      .i_walk_end    (i_walk_end),
      .o_hold        (hold),
      .o_stop        (stop),
      .o_stop_vpn    (stop_vpn)
  );

`ifndef SYNTHESIS
  if (LD_PIPES < 1 || LD_PIPES > LD_PIPES_MAX) begin : g_bad_pipes
    $error("sp_prefetch: LD_PIPES %0d is outside 1 to %0d", LD_PIPES, LD_PIPES_MAX);
  end

  logic [LD_PIPES-1:0] offer_valid;
  logic [LD_PIPES-1:0] done_valid;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      offer_valid[p] = o_probe[p].valid;
      done_valid[p]  = i_probe_done[p].valid;
    end
  end

  // Nothing is offered while disabled, on a mode change or in the cycle after
  // reset, and every offer carries the current epoch
  a_no_offer_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_pf_enable || i_mode_change |-> offer_valid == '0);

  a_no_offer_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> offer_valid == '0);

  a_epoch_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mode_change |=> o_epoch != $past(o_epoch));

  a_take_only_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_probe_take & ~offer_valid) == '0);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_pf_enable, i_mode_change, i_flush_valid, i_probe_take, done_valid, i_walk_busy}
  ));
`endif

endmodule
