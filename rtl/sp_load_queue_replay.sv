// Load queue replay candidates, one registered pick per load pipe
//
// Pipe p replays the entries whose index is p modulo the pipe count, so each
// pick covers only its own share of the queue. The pick is oldest first from
// the head, and the candidate is registered together with the load's address
// and static fields, so the pipe starts the replay from flops.
module sp_load_queue_replay
  import sp_lsu_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 72,
    parameter int unsigned LD_PIPES   = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_flush_valid,

    // Entries that may replay, and what a replay reads
    input logic       [LQ_ENTRIES-1:0] i_ready,
    input logic       [LQ_ENTRIES-1:0] i_from_head,
    input ld_addr_t   [LQ_ENTRIES-1:0] i_va,
    input lq_static_t [LQ_ENTRIES-1:0] i_info,

    output lq_replay_t [LD_PIPES-1:0] o_replay,
    output logic       [LD_PIPES-1:0] o_replay_nxt_valid
);

  localparam int unsigned N = LQ_ENTRIES;
  localparam int unsigned IDX_W = $clog2(N);

  logic       [LD_PIPES-1:0][    N-1:0] replay_req;
  logic       [LD_PIPES-1:0][    N-1:0] replay_grant;
  logic       [LD_PIPES-1:0]            replay_valid;
  logic       [LD_PIPES-1:0][IDX_W-1:0] replay_idx;
  lq_replay_t [LD_PIPES-1:0]            cand_r;
  lq_replay_t [LD_PIPES-1:0]            cand_nxt;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      for (int unsigned i = 0; i < N; i++) begin
        replay_req[p][i] = i % LD_PIPES == p && i_ready[i];
      end
    end
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pick
    sp_load_queue_pick #(
        .N(N)
    ) u_pick (
        .i_req      (replay_req[p]),
        .i_from_head(i_from_head),
        .o_grant    (replay_grant[p]),
        .o_valid    (replay_valid[p])
    );

    sp_onehot_enc #(
        .N(N)
    ) u_enc (
        .i_onehot(replay_grant[p]),
        .o_index (replay_idx[p])
    );
  end

  // A flush drops next cycle's candidates, picked before the flush was seen
  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      cand_nxt[p].valid             = replay_valid[p] && !i_flush_valid;
      cand_nxt[p].lq_idx            = '0;
      cand_nxt[p].lq_idx[IDX_W-1:0] = replay_idx[p];
      cand_nxt[p].va                = '0;
      cand_nxt[p].info              = '0;
      for (int unsigned i = 0; i < N; i++) begin
        cand_nxt[p].va |= replay_grant[p][i] ? i_va[i] : '0;
        cand_nxt[p].info |= replay_grant[p][i] ? i_info[i] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      cand_r[p] <= cand_nxt[p];
      if (!i_rst_n) begin
        cand_r[p].valid <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) begin
      o_replay[p] = cand_r[p];
      o_replay_nxt_valid[p] = i_rst_n && cand_nxt[p].valid;
    end
  end

`ifndef SYNTHESIS
  logic [LD_PIPES-1:0] cand_valid;

  always_comb begin
    for (int unsigned p = 0; p < LD_PIPES; p++) cand_valid[p] = cand_r[p].valid;
  end

  a_no_cand_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |=> cand_valid == '0);

  a_cand_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      LD_PIPES < 2 || !(cand_r[0].valid && cand_r[LD_PIPES-1].valid &&
                        cand_r[0].lq_idx == cand_r[LD_PIPES-1].lq_idx));
`endif

endmodule
