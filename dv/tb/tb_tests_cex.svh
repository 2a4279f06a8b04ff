// Single-node tests of the protocol model's counterexamples on held victims

localparam longint unsigned CEX_BASE = 64'h4_d000_0000;

// D_fill of the progress bound, with one snoop at a time and the acknowledge
// channel always ready: the cycles from a fill's last Data beat, or from the
// end of the hold it waited for, to its CompAck. With a single snoop answer
// to take turns with, the 3F acknowledge beats shrink to the F CompAcks and
// that answer's two beats.
function automatic longint unsigned cex_fill_cycles();
  longint f = longint'(FILL_BUFFERS);
  return 5 * f + 9 + (f + 2);
endfunction

// A netlist has its parameters built in, so netlist builds take the hold
// window that the interface gives for every build
function automatic longint unsigned cex_hold();
`ifdef TB_NETLIST
  return 64;
`else
  return longint'(u_lsu.HOLD_CYCLES);
`endif
endfunction

// Cycle of the first L2 event at or after from, or zero
function automatic longint unsigned cex_event(string what, longint unsigned pa, int from);
  int index = u_l2.find_event(0, what, pa >> 6, from);
  return index < 0 ? 0 : u_l2.events[index].cycle;
endfunction

function automatic int cex_count(string what, longint unsigned pa, int from);
  int count = 0;
  for (int i = from; i < u_l2.events.size(); i++) begin
    if (u_l2.events[i].what == what && u_l2.events[i].line == pa >> 6) count++;
  end
  return count;
endfunction

task automatic cex_setup();
  calm_core();
  sp_model_resv_strict(0, 0);
  coh_steady_l2();
  u_l2.share_percent = 0;
  u_l2.keep_events = 1;
  if (L1_WAYS != 2)
    tb_error($sformatf("these tests need a set of two ways, so that one held line is half of it (L1_WAYS %0d)",
                       L1_WAYS));
  if (errors != 0) finish(0);
endtask

// Line w of the set in S, so that a store to it sends Upgrade and pins its way
task automatic cex_shared_line(longint unsigned w);
  int mark = u_l2.events.size();
  int shared = u_l2.count_share;
  u_l2.share_percent = 100;
  void'(u_core.push_load(SIZE_D, 0, w));
  run_program();
  drain();
  u_l2.share_percent = 0;
  if (u_l2.find_event(0, "Data", w >> 6, mark) < 0 || u_l2.count_share != shared + 1)
    tb_error($sformatf("line 0x%0h was not granted in S", w >> 6));
endtask

task automatic cex_wait(string what, longint unsigned start, longint unsigned limit);
  cycles(1);
  if (errors != 0) finish(0);
  if (now > start + limit) begin
    tb_error($sformatf("%s: not done within %0d cycles", what, limit));
    finish(0);
  end
endtask

// One run of the own-install case. The held write is an LR/SC pair on X,
// because a drain follows its install at once while an SC waits for every
// older op: here a load of Y in the same set. A store to W between them
// sends Upgrade, whose answer the L2 keeps back until Y is installed, so W's
// way stays pinned and X is the only victim Y's install can have. The load
// is issued the given number of cycles after the Upgrade arrives.
task automatic cex_own_install_trial(int trial, int offset, output longint unsigned wait_cycles);
  longint unsigned x = CEX_BASE + 64'h40 * longint'(trial);
  longint unsigned w = x + SET_STRIDE;
  longint unsigned y = x + 2 * SET_STRIDE;
  longint unsigned x_old = sp_model_mem_word(x);
  longint unsigned y_old = sp_model_mem_word(y);
  longint unsigned start, released, fill_x, data_y, ack_y, putm_x, lr_done, hold_end;
  int lr, st, ld, sc, retry, check, mark, mark_retry;
  string name = $sformatf("own install at offset %0d", offset);

  cex_shared_line(w);
  mark = u_l2.events.size();
  u_l2.hold_line[w>>6] = 1;
  lr = u_core.push_lr(SIZE_D, x);
  st = u_core.push_store(SIZE_D, w, random_data());
  ld = u_core.push_load(SIZE_D, 0, y);
  sc = u_core.push_sc_after(lr, SIZE_D, x, 64'h1);
  u_core.prog[ld].hold_ld = 1;
  start = now;
  released = 0;
  u_core.run = 1;
  while (!u_core.prog[sc].retired) begin
    longint unsigned upgrade = cex_event("Upgrade", w, mark);
    if (u_core.prog[ld].hold_ld && upgrade != 0 && now >= upgrade + longint'(offset)) begin
      u_core.prog[ld].hold_ld = 0;
      released = now;
    end
    if (u_l2.hold_line.exists(w >> 6) && cex_event("CompAck", y, mark) != 0)
      u_l2.hold_line.delete(w >> 6);
    cex_wait(name, start, 8 * cex_hold() + longint'(drain_limit));
  end
  run_program();

  fill_x = cex_event("Data", x, mark);
  data_y = cex_event("Data", y, mark);
  ack_y = cex_event("CompAck", y, mark);
  putm_x = cex_event("PutM received", x, mark);
  lr_done = u_core.prog[lr].done_cycle;
  hold_end = lr_done + cex_hold();
  wait_cycles = ack_y - data_y;
  $display("%s: Data X %0d, LR writeback %0d, load issued from %0d, Data Y %0d, PutM X %0d, CompAck Y %0d",
           name, fill_x, lr_done, released, data_y, putm_x, ack_y);

  // The case: Y arrives while X is held and W pinned
  if (fill_x == 0 || data_y == 0 || ack_y == 0)
    tb_error($sformatf("%s: X or Y was not fetched and installed", name));
  if (cex_event("Upgrade", w, mark) == 0) tb_error($sformatf("%s: the store to W sent no Upgrade", name));
  if (data_y >= fill_x + cex_hold())
    tb_error($sformatf("%s: Y's Data came after X's hold could have ended, so the case was not reached",
                       name));

  // X stays until its hold ends, then leaves, and Y's install follows
  // within D_fill of the hold's latest end
  if (ack_y < fill_x + cex_hold())
    tb_error($sformatf("%s: Y was installed in cycle %0d, inside X's hold, which lasts until at least cycle %0d",
                       name, ack_y, fill_x + cex_hold()));
  if (ack_y > hold_end + cex_fill_cycles())
    tb_error($sformatf("%s: Y's CompAck in cycle %0d, past the hold's latest end %0d plus D_fill %0d",
                       name, ack_y, hold_end, cex_fill_cycles()));
  if (putm_x == 0) tb_error($sformatf("%s: X did not leave through the write-back buffer", name));
  else if (putm_x < fill_x + cex_hold())
    tb_error($sformatf("%s: PutM X in cycle %0d, inside X's hold", name, putm_x));
  expect_value($sformatf("%s: load of Y", name), u_core.prog[ld].value, y_old);
  expect_value($sformatf("%s: SC after X was evicted", name), u_core.prog[sc].value, 1);
  if (cex_count("GetM", x, mark) != 1)
    tb_error($sformatf("%s: %0d GetM for X before the SC, expected 1", name, cex_count("GetM", x, mark)));

  // The write asks for X again and performs under its next hold
  mark_retry = u_l2.events.size();
  retry = u_core.push_inc_loop(SIZE_D, x, 64'h1, ORD_NONE, ORD_NONE);
  run_program();
  if (cex_count("GetM", x, mark_retry) != 1)
    tb_error($sformatf("%s: %0d GetM for X by the second LR, expected 1", name,
                       cex_count("GetM", x, mark_retry)));
  expect_value($sformatf("%s: SC after the second LR", name), u_core.prog[retry].value, 0);
  if (u_core.prog[retry].attempts != 1)
    tb_error($sformatf("%s: the second LR/SC pair took %0d attempts", name,
                       u_core.prog[retry].attempts));
  check = u_core.push_load(SIZE_D, 0, x);
  run_program();
  expect_value($sformatf("%s: X after the pair", name), u_core.prog[check].value, x_old + 64'h1);
  coh_collect();
  drain();
endtask

task automatic test_hold_counter_own_install();
  longint unsigned wait_cycles;
  int trial = 0;
  cex_setup();
  for (int offset = 0; offset <= 20; offset += 4) begin
    cex_own_install_trial(trial, offset, wait_cycles);
    $display("own install: offset %0d, Y's install waited %0d cycles from its Data", offset,
             wait_cycles);
    trial++;
  end
endtask

// One run of the held-victim case. A store to X fetches it under a drain's
// hold, while an LR keeps W, the other way of the set, reserved. Y's Data
// is kept back by the L2 until the given number of cycles after X's, so Y's
// install finds X held at some of the offsets and W reserved at all of them.
// X may leave only after the store has written it, and W not at all.
task automatic cex_victim_trial(int trial, int offset, output bit judged);
  longint unsigned x = CEX_BASE + 64'h1_0000 + 64'h40 * longint'(trial);
  longint unsigned w = x + SET_STRIDE;
  longint unsigned y = x + 2 * SET_STRIDE;
  longint unsigned x_value = random_data();
  longint unsigned y_old = sp_model_mem_word(y);
  longint unsigned start, fill_w, fill_x, ack_x, data_y, ack_y, putm_x, limit;
  bit released = 0;
  int lr, st, ld, sc, mark;
  string name = $sformatf("held victim at offset %0d", offset);

  mark = u_l2.events.size();
  u_l2.hold_line[y>>6] = 1;
  lr = u_core.push_lr(SIZE_D, w);
  st = u_core.push_store(SIZE_D, x, x_value);
  ld = u_core.push_load(SIZE_D, 0, y);
  sc = u_core.push_sc_after(lr, SIZE_D, w, 64'h1);
  start = now;
  u_core.run = 1;
  while (!u_core.prog[sc].retired) begin
    longint unsigned data_x = cex_event("Data", x, mark);
    if (!released && data_x != 0 && now >= data_x + longint'(offset)) begin
      u_l2.hold_line.delete(y >> 6);
      released = 1;
    end
    cex_wait(name, start, 8 * cex_hold() + longint'(drain_limit));
  end
  run_program();

  fill_w = cex_event("Data", w, mark);
  fill_x = cex_event("Data", x, mark);
  ack_x = cex_event("CompAck", x, mark);
  data_y = cex_event("Data", y, mark);
  ack_y = cex_event("CompAck", y, mark);
  putm_x = cex_event("PutM received", x, mark);
  $display("%s: Data W %0d, Data X %0d, CompAck X %0d, Data Y %0d, CompAck Y %0d, PutM X %0d", name,
           fill_w, fill_x, ack_x, data_y, ack_y, putm_x);
  if (fill_w == 0 || fill_x == 0 || ack_x == 0 || data_y == 0 || ack_y == 0)
    tb_error($sformatf("%s: W, X or Y was not fetched and installed", name));

  // The store wrote X under the one GetM its drain sent, so X was not a
  // victim before the write. X is then the only line Y may evict.
  if (cex_count("GetM", x, mark) != 1)
    tb_error($sformatf("%s: %0d GetM for X, so X was taken from its held drain before the write",
                       name, cex_count("GetM", x, mark)));
  judged = ack_y < fill_w + cex_hold();
  if (judged) begin
    if (putm_x == 0) tb_error($sformatf("%s: X did not leave through the write-back buffer", name));
    if (cex_count("PutM received", w, mark) != 0)
      tb_error($sformatf("%s: the reserved line W was evicted", name));
  end

  // Y waits at most for X's hold, which ends within HOLD_CYCLES of X's
  // install, and then for its own D_fill
  limit = ack_x + cex_hold() + cex_fill_cycles();
  if (data_y > ack_x) limit = data_y + cex_hold() + cex_fill_cycles();
  if (ack_y > limit)
    tb_error($sformatf("%s: Y's CompAck in cycle %0d, past X's latest hold end plus D_fill (%0d)",
                       name, ack_y, limit));
  expect_value($sformatf("%s: load of Y", name), u_core.prog[ld].value, y_old);

  // W was reserved while Y was installed, so the SC keeps its reservation
  if (judged)
    expect_value($sformatf("%s: SC on the reserved line", name), u_core.prog[sc].value, 0);
  else
    $display("%s: Y was installed after W's window could have ended, SC result %0d not judged", name,
             u_core.prog[sc].value);
  coh_collect();
  drain();
endtask

task automatic test_held_line_victim();
  bit judged;
  int reached = 0;
  cex_setup();
  for (int offset = 0; offset <= 16; offset++) begin
    cex_victim_trial(offset, offset, judged);
    reached += int'(judged);
  end
  $display("held victim: %0d of 17 trials installed Y while W was reserved", reached);
  if (reached == 0) tb_error("no trial installed Y while W was reserved, so the case was not reached");
endtask
