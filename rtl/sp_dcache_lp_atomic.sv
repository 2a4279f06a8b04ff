// LR, SC and AMO in the line pipe, and the pins that keep their lines
//
// One atomic is in the pipe at a time, so its request is kept here from P0
// to P4 and does not travel with the stage registers. P2 decides the outcome
// from the line's state and the reservation and takes the old word from the
// bank read, P3 computes the new word, and P4 answers and, unless killed,
// writes the one bank word. Lines that the atomics unit still needs are kept
// from being chosen as install victims: the way of an Upgrade it was sent
// off for, and the line under the snoop hold.
module sp_dcache_lp_atomic
  import sp_lsu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // P0
    input atomic_req_t i_atomic,
    input logic        i_take,

    // P2 lookup
    input  logic                            i_p2_valid,
    input  logic                            i_p2_hit,
    input  mesi_e                           i_p2_state,
    input  logic   [WAY_BITS-1:0]           i_p2_way,
    input  xdata_t [   BANKS-1:0][WAYS-1:0] i_bank_rdata,
    input  logic                            i_resv,
    output logic                            o_p2_write,

    // P3 and P4
    input  logic                       i_p3_valid,
    input  logic                       i_p4_valid,
    input  logic                       i_p4_hit,
    input  logic        [SET_BITS-1:0] i_p4_set,
    input  logic        [WAY_BITS-1:0] i_p4_way,
    input  logic                       i_kill,
    output logic                       o_write,
    output logic        [   BANKS-1:0] o_write_banks,
    output xdata_t                     o_write_word,
    output atomic_rsp_t                o_rsp,
    input  logic                       i_own_ack,

    // Installs at P4, and the install at P0 that needs a victim
    input  logic                      i_install_done,
    input  line_addr_t                i_install_line,
    input  logic       [WAY_BITS-1:0] i_install_way,
    input  logic       [SET_BITS-1:0] i_victim_set,
    input  snp_hold_t                 i_hold,
    output logic       [    WAYS-1:0] o_pinned,

    // Upgrade pin and the answer of the op in P3 and P4, for the count of
    // ownership pins of a set
    output logic                o_upin_valid,
    output logic [SET_BITS-1:0] o_upin_set,
    output logic [WAY_BITS-1:0] o_upin_way,
    output logic                o_need_upgrade
);

  typedef struct packed {
    logic                valid;
    line_addr_t          line;
    logic [WAY_BITS-1:0] way;
  } line_way_t;

  mem_kind_e                     kind_r;
  mem_kind_e                     kind_nxt;
  amo_op_e                       amo_op_r;
  amo_op_e                       amo_op_nxt;
  mem_size_e                     size_r;
  mem_size_e                     size_nxt;
  word_addr_t                    word_addr_r;
  word_addr_t                    word_addr_nxt;
  byte_mask_t                    mask_r;
  byte_mask_t                    mask_nxt;
  xdata_t                        operand_r;
  xdata_t                        operand_nxt;
  atomic_result_e                p2_result;
  atomic_result_e                result_r;
  atomic_result_e                result_nxt;
  logic                          write_r;
  logic                          write_nxt;
  xdata_t                        old_r;
  xdata_t                        old_nxt;
  xdata_t                        new_r;
  xdata_t                        new_nxt;
  xdata_t                        new_word;
  logic           [  BANK_W-1:0] bank;
  logic                          owned;

  line_way_t                     recent_atomic_r;
  line_way_t                     recent_atomic_nxt;
  line_way_t                     recent_install_r;
  line_way_t                     recent_install_nxt;
  logic                          upin_valid_r;
  logic                          upin_valid_nxt;
  logic           [SET_BITS-1:0] upin_set_r;
  logic           [SET_BITS-1:0] upin_set_nxt;
  logic           [WAY_BITS-1:0] upin_way_r;
  logic           [WAY_BITS-1:0] upin_way_nxt;
  logic                          hold_set;
  logic                          hold_atomic;
  logic                          hold_install;
  logic           [    WAYS-1:0] hold_pins;
  logic           [    WAYS-1:0] upgrade_pins;

  assign bank  = word_addr_r[BANK_W-1:0];

  // P2 outcome
  assign owned = i_p2_hit && (i_p2_state == MESI_E || i_p2_state == MESI_M);

  always_comb begin
    p2_result = ATOMIC_DONE;
    if (kind_r == KIND_SC) begin
      if (!owned || !i_resv) begin
        p2_result = ATOMIC_SC_FAIL;
      end
    end else if (!i_p2_hit) begin
      p2_result = ATOMIC_NEED_GETM;
    end else if (!owned) begin
      p2_result = ATOMIC_NEED_UPGRADE;
    end
  end

  assign o_p2_write = p2_result == ATOMIC_DONE && kind_r != KIND_LR;

  // P3 new word
  sp_atomic_alu u_alu (
      .i_kind   (kind_r),
      .i_amo_op (amo_op_r),
      .i_size   (size_r),
      .i_mask   (mask_r),
      .i_old    (old_r),
      .i_operand(operand_r),
      .o_new    (new_word)
  );

  always_comb begin
    kind_nxt      = kind_r;
    amo_op_nxt    = amo_op_r;
    size_nxt      = size_r;
    word_addr_nxt = word_addr_r;
    mask_nxt      = mask_r;
    operand_nxt   = operand_r;
    old_nxt       = old_r;
    result_nxt    = result_r;
    write_nxt     = write_r;
    new_nxt       = new_r;
    if (i_take) begin
      kind_nxt      = i_atomic.kind;
      amo_op_nxt    = i_atomic.amo_op;
      size_nxt      = i_atomic.size;
      word_addr_nxt = i_atomic.word_addr;
      mask_nxt      = i_atomic.mask;
      operand_nxt   = i_atomic.data;
    end
    if (i_p2_valid) begin
      old_nxt    = i_bank_rdata[bank][i_p2_way];
      result_nxt = p2_result;
      write_nxt  = o_p2_write;
    end
    if (i_p3_valid) begin
      new_nxt = new_word;
    end
  end

  always_ff @(posedge i_clk) begin
    kind_r      <= kind_nxt;
    amo_op_r    <= amo_op_nxt;
    size_r      <= size_nxt;
    word_addr_r <= word_addr_nxt;
    mask_r      <= mask_nxt;
    operand_r   <= operand_nxt;
    old_r       <= old_nxt;
    result_r    <= result_nxt;
    write_r     <= write_nxt;
    new_r       <= new_nxt;
  end

  // P4 answer and write
  assign o_write = i_p4_valid && write_r && !i_kill;

  always_comb begin
    o_write_banks       = '0;
    o_write_banks[bank] = 1'b1;
  end

  assign o_write_word   = new_r;

  assign o_rsp.valid    = i_p4_valid;
  assign o_rsp.result   = result_r;
  assign o_rsp.killed   = i_kill;
  assign o_rsp.way      = way_t'(i_p4_way);
  assign o_rsp.old_data = old_r;

  // Upgrade pin. The miss unit pins the way only once it has taken the
  // request, a few cycles after the answer, so we pin it from the answer
  // until the Upgrade is installed or the op comes back. A request the miss
  // unit refuses sends no Upgrade and pins nothing, as for the drain.
  always_comb begin
    upin_valid_nxt = upin_valid_r;
    if (i_take) begin
      upin_valid_nxt = 1'b0;
    end
    if (i_install_done && i_install_line[SET_BITS-1:0] == upin_set_r
        && i_install_way == upin_way_r) begin
      upin_valid_nxt = 1'b0;
    end
    if (i_p4_valid && !i_kill && result_r == ATOMIC_NEED_UPGRADE && i_own_ack) begin
      upin_valid_nxt = 1'b1;
    end
  end

  // Where the held line is. The hold names the line of the op that has just
  // performed or of the install it has just waited for, so the last atomic
  // hit or the last install gives its way. When neither matches, the whole
  // set is closed to victims.
  always_comb begin
    recent_atomic_nxt  = recent_atomic_r;
    recent_install_nxt = recent_install_r;
    upin_set_nxt       = upin_set_r;
    upin_way_nxt       = upin_way_r;
    if (i_p4_valid) begin
      recent_atomic_nxt.valid = i_p4_hit;
      recent_atomic_nxt.line  = word_addr_r[WORD_ADDR_W-1:BANK_W];
      recent_atomic_nxt.way   = i_p4_way;
    end
    if (i_install_done) begin
      recent_install_nxt.valid = 1'b1;
      recent_install_nxt.line  = i_install_line;
      recent_install_nxt.way   = i_install_way;
    end
    if (i_p4_valid) begin
      upin_set_nxt = i_p4_set;
      upin_way_nxt = i_p4_way;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_atomic_r  <= '0;
      recent_install_r <= '0;
      upin_valid_r     <= 1'b0;
      upin_set_r       <= '0;
      upin_way_r       <= '0;
    end else begin
      recent_atomic_r  <= recent_atomic_nxt;
      recent_install_r <= recent_install_nxt;
      upin_valid_r     <= upin_valid_nxt;
      upin_set_r       <= upin_set_nxt;
      upin_way_r       <= upin_way_nxt;
    end
  end

  assign hold_set = i_hold.valid && i_hold.line[SET_BITS-1:0] == i_victim_set;
  assign hold_atomic = recent_atomic_r.valid && recent_atomic_r.line == i_hold.line;
  assign hold_install = recent_install_r.valid && recent_install_r.line == i_hold.line;

  always_comb begin
    hold_pins = '0;
    if (hold_set) begin
      if (!hold_atomic && !hold_install) begin
        hold_pins = '1;
      end
      if (hold_atomic) begin
        hold_pins[recent_atomic_r.way] = 1'b1;
      end
      if (hold_install) begin
        hold_pins[recent_install_r.way] = 1'b1;
      end
    end
  end

  always_comb begin
    upgrade_pins = '0;
    if (upin_valid_r && upin_set_r == i_victim_set) begin
      upgrade_pins[upin_way_r] = 1'b1;
    end
  end

  assign o_pinned       = hold_pins | upgrade_pins;

  assign o_upin_valid   = upin_valid_r;
  assign o_upin_set     = upin_set_r;
  assign o_upin_way     = upin_way_r;
  assign o_need_upgrade = result_r == ATOMIC_NEED_UPGRADE;

`ifndef SYNTHESIS
  // A valid word or doubleword LR, SC or AMO
  a_take_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> i_atomic.valid && i_atomic.size inside {SIZE_W, SIZE_D}
          && i_atomic.kind inside {KIND_LR, KIND_SC, KIND_AMO});

  // A write needs the line in E or M
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2_valid && o_p2_write |-> owned);
`endif

endmodule
