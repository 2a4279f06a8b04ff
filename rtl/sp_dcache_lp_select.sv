// P0 selection of the line pipe
//
// P0 takes at most one op a cycle. A held op that is ready goes first, then
// an install, then a snoop, then an atomic, then a drain. An install is
// refused while anything of its set is in P1 to P4 or in a bank queue, and
// every other op while its line is. An install and an unheld snoop of one set
// take turns, so that neither can keep the other out. A refused op pushes the
// bank queues that hold its line, or that lack room for it.
module sp_dcache_lp_select
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned TAG_BITS = LINE_ADDR_W - SET_BITS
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
  logic                      atomic_can;
  logic                      take_atomic;

  logic                      atomic_base;
  logic                      atomic_first;
  logic                      drain_base;
  logic                      drain_first;
  logic                      held_first;
  logic       [SET_BITS-1:0] held_set;

  logic                      snoop_waits;
  logic                      install_meets_snoop;
  logic                      install_defers;
  logic                      snoop_defers;
  logic                      snoop_turn_r;
  logic                      snoop_turn_nxt;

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
  // goes ahead of snoops and of installs to other sets, because the snoop to
  // its line waits for it anyway.
  assign atomic_line = i_atomic.word_addr[WORD_ADDR_W-1:BANK_W];
  assign atomic_set = atomic_line[SET_BITS-1:0];
  assign atomic_tag = atomic_line[LINE_ADDR_W-1:SET_BITS];
  assign atomic_base = i_rst_n && !i_bubble && !atomic_line_busy && !i_atomic_in_pipe;
  assign atomic_first = i_atomic.valid && atomic_base && i_snp_hold.valid
      && i_snp_hold.line == atomic_line;

  assign drain_set = i_drain.line[SET_BITS-1:0];
  assign drain_tag = i_drain.line[LINE_ADDR_W-1:SET_BITS];

  for (genvar b = 0; b < BANKS; b++) begin : g_drain_banks
    assign drain_banks[b] = i_drain.mask[b*WORD_BYTES+:WORD_BYTES] != '0;
  end

  assign drain_room = (drain_banks & ~i_bq_free) == '0;

  // A drain stays out of the set of an install that waits on that set, so
  // that a stream of drains cannot keep the install out. An install that
  // waits on pins does not hold drains back, because a drain retry can be
  // what releases the pin.
  assign drain_behind_install = i_install.valid && install_set == drain_set && install_set_busy;
  assign drain_base = i_rst_n && !i_bubble && !drain_line_busy && drain_room && !drain_behind_install;
  assign drain_first = i_drain.valid && drain_base && i_drain_held && !atomic_first;

  assign held_first = atomic_first || drain_first;
  assign held_set = atomic_first ? atomic_set : drain_set;

  // Turns of one set. Once an install has passed an unheld snoop of its set,
  // the next of the two to enter is the snoop, and after the snoop the install.
  // Priority alone would let fills that arrive every five cycles keep the
  // snoop out, and snoops to other lines of the set the install. A snoop
  // defers only to an install with an open way, because pins can outlast it.
  assign snoop_waits = i_snoop.valid && !snoop_held;
  assign install_meets_snoop = i_install.valid && snoop_waits && install_set == snoop_set;
  assign install_defers = install_meets_snoop && snoop_turn_r;
  assign snoop_defers = install_meets_snoop && !snoop_turn_r
      && (i_install.upgrade || i_victim_found);

  always_comb begin
    snoop_turn_nxt = snoop_turn_r;
    if (take_install && install_meets_snoop) begin
      snoop_turn_nxt = 1'b1;
    end else if (take_snoop && install_meets_snoop) begin
      snoop_turn_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_turn_r <= 1'b0;
    end else begin
      snoop_turn_r <= snoop_turn_nxt;
    end
  end

  assign install_can = i_rst_n && !i_bubble && i_slot_free && !install_set_busy
      && (i_install.upgrade || i_victim_found) && !(held_first && held_set != install_set)
      && !install_defers;
  assign take_install = i_install.valid && install_can;
  assign o_install_ready = install_can;

  // P0 snoop. A snoop to a held line is not taken and blocks nothing, so the
  // op that holds the line can still pass.
  assign snoop_set = i_snoop.line[SET_BITS-1:0];
  assign snoop_tag = i_snoop.line[LINE_ADDR_W-1:SET_BITS];
  assign snoop_held = (i_snp_hold.valid && i_snp_hold.line == i_snoop.line) || i_snoop_drain_held;

  assign snoop_can = i_rst_n && !i_bubble && !snoop_line_busy && !snoop_held && !take_install
      && !held_first && !snoop_defers;
  assign take_snoop = i_snoop.valid && snoop_can;
  assign o_snoop_ready = snoop_can;

  // P0 atomic. One atomic is in the pipe at a time, because its request is
  // kept in one register until P4.
  assign atomic_can = atomic_base && !take_install && !take_snoop && !drain_first;
  assign take_atomic = i_atomic.valid && atomic_can;
  assign o_atomic_ready = take_atomic;

  // Likewise a drain keeps out of the line of a snoop that waits on it,
  // unless a hold keeps the snoop out
  assign drain_behind_snoop = i_snoop.valid && !snoop_held && i_snoop.line == i_drain.line;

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

  a_install_past_held_same_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_install && held_first |-> held_set == install_set);

  // Passes of one waiting snoop, and of one waiting install with an open way
  logic       snoop_passed_r;
  logic       snoop_passed_nxt;
  line_addr_t snoop_passed_line_r;
  line_addr_t snoop_passed_line_nxt;
  logic       install_passed_r;
  logic       install_passed_nxt;
  fb_id_t     install_passed_fb_r;
  fb_id_t     install_passed_fb_nxt;
  logic       install_open;

  assign install_open = i_install.valid && (i_install.upgrade || i_victim_found);

  always_comb begin
    snoop_passed_nxt = snoop_passed_r && snoop_waits && !take_snoop
        && i_snoop.line == snoop_passed_line_r;
    snoop_passed_line_nxt = snoop_passed_line_r;
    if (take_install && install_meets_snoop) begin
      snoop_passed_nxt      = 1'b1;
      snoop_passed_line_nxt = i_snoop.line;
    end

    install_passed_nxt = install_passed_r && install_open && !take_install
        && i_install.fb_id == install_passed_fb_r;
    install_passed_fb_nxt = install_passed_fb_r;
    if (take_snoop && install_meets_snoop && install_open) begin
      install_passed_nxt    = 1'b1;
      install_passed_fb_nxt = i_install.fb_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_passed_r      <= 1'b0;
      snoop_passed_line_r <= '0;
      install_passed_r    <= 1'b0;
      install_passed_fb_r <= '0;
    end else begin
      snoop_passed_r      <= snoop_passed_nxt;
      snoop_passed_line_r <= snoop_passed_line_nxt;
      install_passed_r    <= install_passed_nxt;
      install_passed_fb_r <= install_passed_fb_nxt;
    end
  end

  // An unheld snoop is passed by at most one install of its set while it
  // waits, and an install with an open way by at most one snoop of its set
  a_snoop_passed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      snoop_passed_r && install_meets_snoop && i_snoop.line == snoop_passed_line_r
      |-> !take_install);

  a_install_passed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      install_passed_r && install_meets_snoop && install_open
      && i_install.fb_id == install_passed_fb_r |-> !take_snoop);

  // The turn goes to the other side after every pass
  a_turn_after_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_install && install_meets_snoop |=> snoop_turn_r);

  a_turn_after_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_snoop && install_meets_snoop |=> !snoop_turn_r);
`endif

endmodule
