// Single-node tests of the acknowledge channel's turns

// Acknowledge term of D_fill: a CompAck waits behind at most F - 1 other
// CompAcks and one snoop answer of two beats before each CompAck
function automatic int ack_term(int l_a);
  return 3 * int'(FILL_BUFFERS) * (1 + l_a);
endfunction

// CompAck waits on an acknowledge channel that takes each beat a fixed number
// of cycles after its valid, while the L2 takes back owned lines with
// snoops. Each CompAck's wait from its install is compared with the
// acknowledge term of D_fill, 3F(1 + L_A), where L_A is the longest wait of
// any beat in the run.
task automatic test_compack_wait();
  localparam longint unsigned OWNED = COH_BASE + 64'h6_0000;
  localparam longint unsigned FILLED = COH_BASE + 64'h7_0000;
  int pace = 10;
  int rounds = 6;
  int l_a = 0;
  int worst = 0;
  int beat_cycles = 0;
  logic [15:0] beat_key = '0;
  longint unsigned ack_since[int];
  atomic_core();
  coh_steady_l2();
  u_l2.share_percent = 100;
  for (int r = 0; r < rounds; r++) begin
    longint unsigned start = now;
    // Lines in M for the L2 to snoop, then one miss per fill buffer
    for (int i = 0; i < 12; i++)
      void'(u_core.push_store(SIZE_D, OWNED + 64'h1000 * longint'(r) + 64 * longint'(i), 64'h5));
    run_program();
    drain();
    for (int k = 0; k < int'(FILL_BUFFERS); k++)
      void'(u_core.push_load(SIZE_D, 0, FILLED + 64'h1000 * longint'(r) + 64 * longint'(k)));
    u_l2.collecting = 1;
    run_program_start();
    while (!u_core.idle() || !u_l2.idle() || u_lsu.u_miss_unit.fb_installed != '0 ||
           u_l2.owned_anywhere()) begin
      logic [15:0] key;
      cycles(1);
      if (errors != 0) finish(0);
      if (now > start + longint'(drain_limit)) begin
        tb_error("compack_wait: round did not finish");
        finish(0);
      end
      // One beat at a time on the channel: taken after pace cycles
      key = {u_lsu.u_miss_unit.u_ack.ack_valid_r, u_lsu.u_miss_unit.u_ack.ack_snoop_r,
             u_lsu.u_miss_unit.u_ack.ack_high_r, 13'(u_lsu.u_miss_unit.u_ack.ack_fb_r)};
      if (key != beat_key || !u_lsu.u_miss_unit.u_ack.ack_valid_r) begin
        if (beat_cycles - 1 > l_a) l_a = beat_cycles - 1;
        beat_cycles = 0;
      end
      beat_key = key;
      if (u_lsu.u_miss_unit.u_ack.ack_valid_r) beat_cycles++;
      u_l2.hold_ack[0] = beat_cycles < pace;
      for (int f = 0; f < int'(FILL_BUFFERS); f++) begin
        if (u_lsu.u_miss_unit.fb_installed[f] && !ack_since.exists(f)) ack_since[f] = now;
        if (!u_lsu.u_miss_unit.fb_installed[f] && ack_since.exists(f)) begin
          if (int'(now - ack_since[f]) > worst) worst = int'(now - ack_since[f]);
          ack_since.delete(f);
        end
      end
    end
    u_l2.collecting = 0;
    u_l2.hold_ack[0] = 0;
    drain();
  end
  u_l2.share_percent = 20;
  $display("compack_wait: longest beat wait L_A %0d, longest CompAck wait from its install %0d, acknowledge term %0d",
           l_a, worst, ack_term(l_a));
  if (l_a < pace - 1) tb_error($sformatf("compack_wait: the longest beat wait was only %0d", l_a));
  if (worst > ack_term(l_a))
    tb_error($sformatf("a CompAck waited %0d cycles, above the acknowledge term %0d", worst,
                       ack_term(l_a)));
endtask

// An AMO or LR whose Upgrade finds the load's fill of its line installed,
// with that fill's CompAck held back on the acknowledge channel. The op must
// be refused, go down the line pipe again, and have its request taken within
// the bound of the interface document (Forward progress) once the CompAck
// has gone.
task automatic test_atomic_refused();
  int refused = 0;
  int worst_resend = 0;
  atomic_core();
  coh_steady_l2();
  u_l2.share_percent = 100;
  for (int trial = 0; trial < 24; trial++) begin
    longint unsigned x = COH_BASE + 64'h5_0000 + 64'h40 * longint'(trial);
    int hold = 3 * trial;
    int op;
    int fb = -1;
    longint unsigned start = now;
    longint unsigned refused_at = 0;
    longint unsigned ack_valid_at = 0;
    longint unsigned compack_at = 0;
    longint unsigned taken_at = 0;
    int p0_wait = 0;
    int ack_wait;
    int bound;
    u_l2.hold_ack[0] = 1;
    void'(u_core.push_load(SIZE_D, 0, x));
    op = (trial % 3 == 2) ? u_core.push_lr(SIZE_D, x) : u_core.push_amo(AMO_ADD, SIZE_D, x, 64'h1);
    run_program_start();
    while (taken_at == 0) begin
      cycles(1);
      if (errors != 0) finish(0);
      if (now > start + longint'(drain_limit)) begin
        tb_error($sformatf("trial %0d: the op's ownership request was never taken", trial));
        finish(0);
      end
      if (fb < 0 && u_lsu.u_atomic.o_own_req.valid && !u_lsu.u_atomic.i_own_ack) begin
        fb = int'(u_lsu.u_atomic.i_own_fb_id);
        refused_at = now;
        if (!u_lsu.u_miss_unit.fb_installed[fb])
          tb_error($sformatf("trial %0d: refused without an installed buffer", trial));
      end
      if (fb >= 0 && ack_valid_at == 0 && u_lsu.u_miss_unit.u_ack.ack_valid_r &&
          !u_lsu.u_miss_unit.u_ack.ack_snoop_r && int'(u_lsu.u_miss_unit.u_ack.ack_fb_r) == fb)
        ack_valid_at = now;
      if (fb >= 0 && compack_at == 0 && now >= refused_at + longint'(hold)) u_l2.hold_ack[0] = 0;
      if (fb >= 0 && compack_at == 0 && !u_lsu.u_miss_unit.fb_installed[fb]) compack_at = now - 1;
      if (compack_at != 0 && u_lsu.u_atomic.o_dc_req.valid && !u_lsu.u_atomic.i_dc_ready)
        p0_wait++;
      if (u_lsu.u_atomic.o_own_req.valid && u_lsu.u_atomic.i_own_ack) taken_at = now;
    end
    u_l2.hold_ack[0] = 0;
    run_program();
    drain();
    if (fb < 0) begin
      tb_error($sformatf("trial %0d: the op's ownership request was not refused", trial));
      continue;
    end
    refused++;
    // The CompAck's beat waited from its valid to its acceptance: that is L_A here
    ack_wait = int'(compack_at - ack_valid_at);
    bound = ack_term(ack_wait) + 6 + p0_wait;
    $display("atomic_refused: trial %0d, CompAck held %0d cycles, refused for %0d cycles, request %0d cycles after the CompAck, bound %0d",
             trial, ack_wait, int'(taken_at - refused_at), int'(taken_at - compack_at), bound);
    if (int'(taken_at - compack_at) - p0_wait > worst_resend)
      worst_resend = int'(taken_at - compack_at) - p0_wait;
    if (int'(taken_at - refused_at) > bound)
      tb_error($sformatf("trial %0d: refused request took %0d cycles, bound %0d", trial,
                         int'(taken_at - refused_at), bound));
    coh_collect();
    drain();
  end
  u_l2.share_percent = 20;
  $display("atomic_refused: %0d of 24 trials refused, at most %0d cycles from the CompAck to the request besides P0 waits",
           refused, worst_resend);
endtask
