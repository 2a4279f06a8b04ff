// P0 selection of the line pipe
//
// P0 takes at most one op a cycle. A held op that is ready goes first, then
// an install or a snoop, then an atomic, then a drain. An install is refused
// while anything of its set is in P1 to P4 or in a bank queue, and every other
// op while its line is. Installs go ahead of waiting snoops, and of drains and
// atomics of their set, until F installs have passed them. Then a group of at
// most Q snoops, one drain and one atomic goes ahead of installs. A refused op
// pushes the bank queues that hold its line, or that lack room for it.
module sp_dcache_lp_select
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned FILL_BUFFERS = 16,
    parameter int unsigned SNOOP_ENTRIES = 4,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned TAG_BITS = LINE_ADDR_W - SET_BITS,
    localparam int unsigned RUN_W = $clog2(FILL_BUFFERS + 1),
    localparam int unsigned PHASE_W = $clog2(SNOOP_ENTRIES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests, of which P0 reads the lines, masks and valids only
    /* verilator lint_off UNUSEDSIGNAL */
    input install_req_t i_install,
    input drain_req_t   i_drain,
    input snoop_req_t   i_snoop,
    input atomic_req_t  i_atomic,
    /* verilator lint_on UNUSEDSIGNAL */

    // Holds
    input snp_hold_t i_snp_hold,
    input logic      i_snoop_drain_held,
    input logic      i_drain_held,

    // Ops in P1 to P4, and what else keeps P0 from taking one
    input logic [3:0]               i_stage_valid,
    input logic [3:0]               i_stage_install,
    input logic [3:0][SET_BITS-1:0] i_stage_set,
    input logic [3:0][TAG_BITS-1:0] i_stage_tag,
    input logic                     i_bubble,
    input logic                     i_slot_free,
    input logic                     i_victim_found,
    input logic                     i_install_reads,
    input logic                     i_p1_writes,
    input logic                     i_p2_writes,
    input logic                     i_p2_snoop,
    input logic                     i_head_split_wait,
    input logic                     i_atomic_in_pipe,

    // Bank queues
    input logic [BANKS-1:0] i_bq_install_match,
    input logic [BANKS-1:0] i_bq_drain_match,
    input logic [BANKS-1:0] i_bq_snoop_match,
    input logic [BANKS-1:0] i_bq_atomic_match,
    input logic [BANKS-1:0] i_bq_free,

    // Choice
    output logic             o_install_ready,
    output logic             o_snoop_ready,
    output logic             o_atomic_ready,
    output logic             o_drain_ready,
    output logic             o_take_install,
    output logic             o_take_snoop,
    output logic             o_take_atomic,
    output logic             o_take_drain,
    output logic [BANKS-1:0] o_drain_banks,
    output logic [BANKS-1:0] o_urgent
);

  logic       [SET_BITS-1:0] install_set;
  logic                      install_set_busy;
  logic                      install_can;
  logic                      take_install;

  logic       [SET_BITS-1:0] drain_set;
  logic       [TAG_BITS-1:0] drain_tag;
  logic       [   BANKS-1:0] drain_banks;
  logic                      drain_line_busy;
  logic                      drain_room;
  logic                      drain_behind_install;
  logic                      drain_kept;
  logic                      drain_owed_r;
  logic                      drain_owed_nxt;
  logic                      drain_turn;
  logic                      drain_behind_snoop;
  logic                      drain_can;
  logic                      take_drain;

  logic       [SET_BITS-1:0] snoop_set;
  logic       [TAG_BITS-1:0] snoop_tag;
  logic                      snoop_line_busy;
  logic                      snoop_held;
  logic                      snoop_can;
  logic                      take_snoop;

  line_addr_t                atomic_line;
  logic       [SET_BITS-1:0] atomic_set;
  logic       [TAG_BITS-1:0] atomic_tag;
  logic                      atomic_line_busy;
  logic                      atomic_behind_install;
  logic                      atomic_kept;
  logic                      atomic_held;
  logic                      atomic_owed_r;
  logic                      atomic_owed_nxt;
  logic                      atomic_turn;
  logic                      atomic_can;
  logic                      take_atomic;

  logic                      atomic_base;
  logic                      atomic_first;
  logic                      drain_base;
  logic                      drain_first;
  logic                      held_first;

  logic                      install_open;
  logic                      install_read_waits;
  logic                      write_spaced;
  logic                      install_defers;
  logic                      snoop_queued;
  logic                      snoop_offered;
  logic                      snoop_base;
  logic                      snoop_turn;
  logic                      snoops_done;
  logic                      group_waits;
  logic                      run_counts;
  logic       [   RUN_W-1:0] run_r;
  logic       [   RUN_W-1:0] run_nxt;
  logic                      phase_r;
  logic                      phase_nxt;
  logic       [ PHASE_W-1:0] phase_count_r;
  logic       [ PHASE_W-1:0] phase_count_nxt;
  logic                      phase_end;

  assign install_set = i_install.line[SET_BITS-1:0];

  // Conflicts. An install conflicts with anything in its set, because its victim can
  // be any line there. Drains of different lines in one set do not meet.
  always_comb begin
    install_set_busy = i_bq_install_match != '0;
    drain_line_busy  = i_bq_drain_match != '0;
    snoop_line_busy  = i_bq_snoop_match != '0;
    atomic_line_busy = i_bq_atomic_match != '0;
    for (int s = 0; s < 4; s++) begin
      if (i_stage_valid[s] && i_stage_set[s] == install_set) begin
        install_set_busy = 1'b1;
      end
      if (i_stage_valid[s] && i_stage_set[s] == drain_set
          && (i_stage_install[s] || i_stage_tag[s] == drain_tag)) begin
        drain_line_busy = 1'b1;
      end
      if (i_stage_valid[s] && i_stage_set[s] == snoop_set
          && (i_stage_install[s] || i_stage_tag[s] == snoop_tag)) begin
        snoop_line_busy = 1'b1;
      end
      if (i_stage_valid[s] && i_stage_set[s] == atomic_set
          && (i_stage_install[s] || i_stage_tag[s] == atomic_tag)) begin
        atomic_line_busy = 1'b1;
      end
    end
  end

  // Held ops first. While a hold waits on an op that is ready at P0, the op
  // goes ahead of snoops and of installs, those of its own set included,
  // because the snoop to its line waits for it anyway. A hold lets one op
  // pass, so a held op is never a stream. Behind installs of its set it
  // could wait out its counter and lose the line.
  assign atomic_line = i_atomic.word_addr[WORD_ADDR_W-1:BANK_W];
  assign atomic_set = atomic_line[SET_BITS-1:0];
  assign atomic_tag = atomic_line[LINE_ADDR_W-1:SET_BITS];
  assign atomic_held = i_snp_hold.valid && i_snp_hold.line == atomic_line;
  assign atomic_kept = i_atomic.valid && install_open && install_set == atomic_set && !atomic_held;
  assign atomic_behind_install = atomic_kept && !atomic_turn;
  assign atomic_base = i_rst_n && !i_bubble && !atomic_line_busy && !i_atomic_in_pipe
      && !i_p2_snoop && !write_spaced && !atomic_behind_install;
  assign atomic_first = i_atomic.valid && atomic_base && atomic_held;

  assign drain_set = i_drain.line[SET_BITS-1:0];
  assign drain_tag = i_drain.line[LINE_ADDR_W-1:SET_BITS];

  for (genvar b = 0; b < BANKS; b++) begin : g_drain_banks
    assign drain_banks[b] = i_drain.mask[b*WORD_BYTES+:WORD_BYTES] != '0;
  end

  assign drain_room = (drain_banks & ~i_bq_free) == '0;

  // A drain, and likewise an atomic, stays out of the set of an install
  // with an open way, so that a stream of them cannot keep the install out,
  // and the snoops that wait for it with it. An install that waits on pins
  // does not hold drains back, because a drain retry can be what releases
  // the pin. Once kept out, the op is owed a place in the next group.
  assign drain_kept = i_drain.valid && install_open && install_set == drain_set && !i_drain_held;
  assign drain_behind_install = drain_kept && !drain_turn;
  assign drain_base = i_rst_n && !i_bubble && !drain_line_busy && drain_room && !drain_behind_install;
  assign drain_first = i_drain.valid && drain_base && i_drain_held && !atomic_first;

  assign held_first = atomic_first || drain_first;

  // Snoop waiting. Queued counts a snoop that still lacks an answer slot,
  // offered one that has it.
  assign snoop_set = i_snoop.line[SET_BITS-1:0];
  assign snoop_tag = i_snoop.line[LINE_ADDR_W-1:SET_BITS];
  assign snoop_held = (i_snp_hold.valid && i_snp_hold.line == i_snoop.line) || i_snoop_drain_held;
  assign snoop_queued = i_snoop.queued && !snoop_held;
  assign snoop_offered = i_snoop.valid && !snoop_held;

  // Group phase. Installs go ahead of a waiting snoop, drain or atomic F
  // times, which is what D_snoop allows, and then the ops that wait go ahead
  // of installs as one group: at most Q snoops, and the drain and the atomic
  // that were kept out before the group began. An install therefore waits
  // for at most one group. Taking turns per install instead made every
  // install of a busy set wait for a snoop as well.
  assign drain_turn = phase_r && drain_owed_r;
  assign atomic_turn = phase_r && atomic_owed_r;
  assign snoop_turn = phase_r && phase_count_r != PHASE_W'(SNOOP_ENTRIES);
  assign run_counts = snoop_queued || drain_kept || atomic_kept || drain_owed_r || atomic_owed_r;

  // An op kept out during a group waits for the next one, so that a stream
  // of drains cannot hold the group open.
  assign drain_owed_nxt = i_drain.valid && !take_drain && (drain_owed_r || (!phase_r && drain_kept));
  assign atomic_owed_nxt = i_atomic.valid && !take_atomic
      && (atomic_owed_r || (!phase_r && atomic_kept));

  always_comb begin
    snoops_done = !snoop_queued || !snoop_turn
        || (take_snoop && phase_count_r == PHASE_W'(SNOOP_ENTRIES - 1));
    phase_end = phase_r && snoops_done && !drain_owed_nxt && !atomic_owed_nxt;
    run_nxt = run_r;
    phase_count_nxt = phase_count_r;
    if (phase_end) begin
      run_nxt = '0;
      phase_count_nxt = '0;
    end else begin
      if (take_install && run_counts && run_r != RUN_W'(FILL_BUFFERS)) begin
        run_nxt = run_r + 1'b1;
      end
      if (snoop_turn && take_snoop) begin
        phase_count_nxt = phase_count_r + 1'b1;
      end
    end
    phase_nxt = phase_r ? !phase_end : run_nxt == RUN_W'(FILL_BUFFERS);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r         <= '0;
      phase_r       <= 1'b0;
      phase_count_r <= '0;
      drain_owed_r  <= 1'b0;
      atomic_owed_r <= 1'b0;
    end else begin
      run_r         <= run_nxt;
      phase_r       <= phase_nxt;
      phase_count_r <= phase_count_nxt;
      drain_owed_r  <= drain_owed_nxt;
      atomic_owed_r <= atomic_owed_nxt;
    end
  end

  // P0 install. A snoop in P2 reads its line in P3 if it hits a dirty one,
  // so an install that reads a dirty victim in P1 waits a cycle for it.
  assign install_open = i_install.valid && (i_install.upgrade || i_victim_found);
  assign install_read_waits = i_install_reads && i_p2_snoop;
  assign group_waits = (snoop_turn && snoop_offered) || (drain_turn && i_drain.valid)
      || (atomic_turn && i_atomic.valid);
  assign install_defers = group_waits;

  // While the head load waits for two cycles in a row without a whole-line
  // write, for the two halves of a split access, writes in P4 are kept three
  // cycles apart. Installs every second cycle would otherwise leave it no
  // such pair for as long as they come.
  assign write_spaced = i_head_split_wait && (i_p1_writes || i_p2_writes);

  assign install_can = i_rst_n && !i_bubble && i_slot_free && !install_set_busy
      && (i_install.upgrade || i_victim_found) && !held_first
      && !install_read_waits && !install_defers && !write_spaced;
  assign take_install = i_install.valid && install_can;
  assign o_install_ready = install_can;

  // P0 snoop. A snoop to a held line is not taken and blocks nothing, so the
  // op that holds the line can still pass. Outside its group a snoop also
  // waits for an install with an open way, even one that must itself wait
  // for its set, or snoops could slip in ahead of it again and again. A snoop
  // never follows an op that writes the arrays in P4, where its own read in
  // P3 would fall.
  assign snoop_base = i_rst_n && !i_bubble && !snoop_line_busy && !snoop_held && !held_first
      && !i_p1_writes;
  assign snoop_can = snoop_base && !take_install && (snoop_turn || !install_open);
  assign take_snoop = i_snoop.valid && snoop_can;
  assign o_snoop_ready = snoop_can;

  // P0 atomic. One atomic is in the pipe at a time, because its request is
  // kept in one register until P4.
  assign atomic_can = atomic_base && !take_install && !take_snoop && !drain_first;
  assign take_atomic = i_atomic.valid && atomic_can;
  assign o_atomic_ready = take_atomic;

  // Likewise a drain keeps out of the line of a snoop that waits on it,
  // unless a hold keeps the snoop out. In its group the drain goes first,
  // because a snoop that came after the group's Q snoops waits for the next
  // group and installs wait for the drain.
  assign drain_behind_snoop = i_snoop.valid && !snoop_held && i_snoop.line == i_drain.line
      && !drain_turn;

  assign drain_can = drain_base && !drain_behind_snoop && !take_install && !take_snoop
      && !take_atomic;
  assign take_drain = i_drain.valid && drain_can;
  assign o_drain_ready = drain_can;

  // A refused op pushes the queues that hold its set, or that lack room
  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      o_urgent[b] = (i_install.valid && !take_install && i_bq_install_match[b])
          || (i_snoop.valid && !take_snoop && !snoop_held && i_bq_snoop_match[b])
          || (i_atomic.valid && !take_atomic && i_bq_atomic_match[b])
          || (i_drain.valid && !take_drain
              && (i_bq_drain_match[b] || (drain_banks[b] && !i_bq_free[b])));
    end
  end

  assign o_take_install = take_install;
  assign o_take_snoop   = take_snoop;
  assign o_take_atomic  = take_atomic;
  assign o_take_drain   = take_drain;
  assign o_drain_banks  = drain_banks;

`ifndef SYNTHESIS
  // A held snoop never enters the pipe
  a_held_snoop_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_snoop |-> !snoop_held);

  // Held ops go first, and a snoop never passes one
  a_held_atomic_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      atomic_first && !take_install |-> take_atomic);

  a_held_drain_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_first && !take_install |-> take_drain);

  a_snoop_not_past_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_snoop |-> !held_first);

  a_install_not_past_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_install |-> !held_first);

  // Outside its group no snoop passes an install with an open way, and in a
  // group no install passes a snoop that has its answer slot, or an owed
  // drain or atomic
  a_snoop_behind_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_snoop && install_open |-> phase_r);

  a_install_behind_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r && snoop_offered && phase_count_r != PHASE_W'(SNOOP_ENTRIES) |-> !take_install);

  a_install_behind_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (drain_turn && i_drain.valid) || (atomic_turn && i_atomic.valid) |-> !take_install);

  a_run_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r <= RUN_W'(FILL_BUFFERS));

  a_phase_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_count_r <= PHASE_W'(SNOOP_ENTRIES) && (phase_count_r == '0 || phase_r));

  a_phase_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(phase_r) |-> $past(run_nxt) == RUN_W'(FILL_BUFFERS));

  // The arrays' one port: a snoop's P3 read never meets a P4 write or a P1
  // read
  a_snoop_not_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_snoop |-> !i_p1_writes);

  a_writes_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_split_wait && (i_p1_writes || i_p2_writes) |-> !take_install && !take_atomic);

  a_read_not_behind_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_install && i_install_reads) || take_atomic |-> !i_p2_snoop);
`endif

endmodule
