// Single-node tests of the holds that keep a fetched line until its write

localparam longint unsigned COH_BASE = 64'h4_f000_0000;

// The L2 takes every owned line back with SnpUnique
task automatic coh_collect();
  longint unsigned start = now;
  u_l2.collecting = 1;
  cycles(2);
  while (u_l2.owned_anywhere() || !u_l2.idle()) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (now > start + longint'(drain_limit)) begin
      tb_error($sformatf("owned lines not collected after %0d cycles", drain_limit));
      finish(0);
    end
  end
  u_l2.collecting = 0;
endtask

// Snoops, responses and both channels without random delays, so that an
// offset from the fill's last Data beat is the same in every trial
function automatic void coh_steady_l2();
  u_l2.snoop_latency_min = 1;
  u_l2.snoop_latency_max = 1;
  u_l2.latency_min = 8;
  u_l2.latency_max = 8;
  u_l2.req_ready_percent = 100;
  u_l2.ack_ready_percent = 100;
  u_l2.beat_gap_percent = 0;
endfunction

// One op that has to fetch its line, with the L2 starting to take the line
// back the given number of cycles after the fill's last Data beat. The snoop
// reaches the node at the earliest after the CompAck, so low offsets all put
// it between the install and the op's write. The hold must keep it out, so
// that the op writes under the one GetM it sent.
task automatic coh_hold_trial(int kind, longint unsigned x, int offset, output int getms,
                              output int snoops);
  int getm_before = u_l2.count_getm;
  int snoop_before = u_l2.count_snoops;
  longint unsigned start = now;
  longint unsigned old = sp_model_mem_word(x);
  int op;
  int load;
  bit armed = 0;
  unique case (kind)
    0: op = u_core.push_amo(AMO_ADD, SIZE_D, x, 64'h1);
    1: op = u_core.push_store(SIZE_D, x, old + 64'h1);
    default: begin
      int lr = u_core.push_lr(SIZE_D, x);
      op = u_core.push_sc_after(lr, SIZE_D, x, 64'h1);
    end
  endcase
  u_core.run = 1;
  while (!armed) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (u_l2.data_cycle.exists(x >> 6) && u_l2.data_cycle[x>>6] >= start &&
        now >= u_l2.data_cycle[x>>6] + longint'(offset)) begin
      u_l2.collecting = 1;
      armed = 1;
    end
    if (now > start + longint'(drain_limit)) begin
      tb_error($sformatf("trial at offset %0d: no Data for line 0x%0h", offset, x >> 6));
      finish(0);
    end
  end
  run_program();
  coh_collect();
  drain();
  getms = u_l2.count_getm - getm_before;
  snoops = u_l2.count_snoops - snoop_before;
  if (kind == 0) expect_value($sformatf("AMO at offset %0d: old value", offset),
                              u_core.prog[op].value, old);
  if (kind == 2) expect_value($sformatf("SC at offset %0d: result", offset), u_core.prog[op].value,
                              0);
  load = u_core.push_load(SIZE_D, 0, x);
  run_program();
  expect_value($sformatf("kind %0d at offset %0d: word after", kind, offset),
               u_core.prog[load].value, old + 64'h1);
  coh_collect();
  drain();
endtask

task automatic coh_hold_sweep(int kind, string name);
  int getms;
  int snoops;
  int taken = 0;
  atomic_core();
  coh_steady_l2();
  coh_collect();
  drain();
  for (int offset = 0; offset <= 16; offset++) begin
    longint unsigned x = COH_BASE + 64'h1_0000 * longint'(kind) + 64'h40 * longint'(offset);
    coh_hold_trial(kind, x, offset, getms, snoops);
    $display("hold sweep, %s: snoop armed %0d cycles after the Data, %0d GetM, %0d snoops",
             name, offset, getms, snoops);
    if (getms != 1)
      tb_error($sformatf("%s at offset %0d: %0d GetM, so a snoop took the line before the write",
                         name, offset, getms));
    if (snoops == 0) tb_error($sformatf("%s at offset %0d: the line was never snooped", name, offset));
    else taken++;
  end
  $display("hold sweep, %s: %0d trials, each line fetched once and snooped after its write", name,
           taken);
endtask

task automatic test_coh_hold_amo();
  coh_hold_sweep(0, "AMO add");
endtask

task automatic test_coh_hold_store();
  coh_hold_sweep(1, "store");
endtask

task automatic test_coh_hold_lrsc();
  coh_hold_sweep(2, "LR/SC");
endtask

// A flush of an AMO around its Upgrade answer must leave no way pinned once
// the node is idle. The sweep moves the flush over every cycle from the op
// reaching the retire pointer to well past the Upgrade's install. It reads
// the pins inside the cache and the miss unit, so netlist builds leave it out.
`ifndef TB_NETLIST
task automatic test_coh_upgrade_flush();
  int flushed = 0;
  int upgrades = u_l2.count_upgrade;
  atomic_core();
  coh_steady_l2();
  u_l2.share_percent = 100;
  for (int offset = 0; offset <= 24; offset++) begin
    longint unsigned x = COH_BASE + 64'h3_0000 + 64'h40 * longint'(offset);
    int flushes = u_core.flushes_random;
    int op;
    void'(u_core.push_load(SIZE_D, 0, x));
    run_program();
    drain();
    op = u_core.push_amo(AMO_ADD, SIZE_D, x, 64'h1);
    u_core.force_flush_prog  = op;
    u_core.force_flush_delay = offset;
    run_program();
    drain();
    u_core.force_flush_prog  = NO_OP;
    u_core.force_flush_delay = NO_OP;
    if (u_core.flushes_random != flushes) flushed++;
    if (u_lsu.u_dcache.u_line_pipe.u_atomic.upin_valid_r)
      tb_error($sformatf("flush at offset %0d: a way is still pinned for the atomic's Upgrade",
                         offset));
    for (int f = 0; f < int'(FILL_BUFFERS); f++) begin
      if (u_lsu.u_miss_unit.o_pin[f].valid)
        tb_error($sformatf("flush at offset %0d: fill buffer %0d still pins a way", offset, f));
    end
    // Both ways of the set must take new lines
    for (int k = 1; k <= 2; k++) void'(u_core.push_load(SIZE_D, 0, x + SET_STRIDE * longint'(k)));
    run_program();
    drain();
    if (errors != 0) finish(0);
    coh_collect();
    drain();
  end
  u_l2.share_percent = 20;
  $display("upgrade flush: %0d of 25 trials flushed the AMO, %0d Upgrades sent", flushed,
           u_l2.count_upgrade - upgrades);
  if (flushed == 0) tb_error("no trial flushed the AMO");
  if (u_l2.count_upgrade == upgrades) tb_error("no Upgrade was sent");
endtask
`endif
