// Fences behind LR and AMO ops that wait for ownership

// An LR or AMO at the retire pointer misses and waits about 150 cycles for
// its ownership response, and a fence with R in its predecessor set follows
// it. The op counts as a load for R, so the fence must not complete before
// the op has performed, which is after its line's ownership response. Each
// variant also has a younger load and store behind the fence, and some an
// older load that hits.
task automatic test_fence_after_atomic();
  longint unsigned hot = 64'h4_c800_0000;
  rw_set_t preds[2] = '{SET_R, SET_RW};
  rw_set_t succs[4] = '{SET_NONE, SET_R, SET_W, SET_RW};
  int early = 0;
  atomic_core();
  need_barriers();
  warm(hot, 4);
  drain();
  for (int v = 0; v < 16; v++) begin
    longint unsigned x = 64'h4_c900_0000 + 64'h1000 * longint'(v);
    bit amo = v % 2 == 1;
    string kind;
    rw_set_t pred = preds[(v / 2) % 2];
    rw_set_t succ = succs[v/4];
    int op, f;
    u_l2.line_delay[x>>6] = 150;
    if (v % 3 == 0) void'(u_core.push_load(SIZE_D, 0, hot + 8 * longint'(v % 8)));
    if (amo) begin
      kind = "AMO";
      op = u_core.push_amo(AMO_ADD, SIZE_D, x + 8, 64'h1);
    end else begin
      kind = "LR";
      op = u_core.push_lr(SIZE_D, x + 8);
    end
    f = u_core.push_fence(pred, succ);
    void'(u_core.push_load(SIZE_D, 0, hot + 64 + 8 * longint'(v % 8)));
    void'(u_core.push_store(SIZE_D, hot + 128 + 8 * longint'(v % 8), random_data()));
    run_program();
    drain();
    $display("fence_after_atomic %0d: %s, fence pred %s succ %s, GetM in cycle %0d, owned in %0d, op written back in %0d, fence completed in %0d",
             v, kind, set_text(pred), set_text(succ), own_asked_at(x), owned_at(x),
             u_core.prog[op].done_cycle, u_core.prog[f].done_cycle);
    if (own_asked_at(x) == 0) begin
      tb_error($sformatf("variant %0d: the %s never asked for ownership", v, kind));
    end else if (u_core.prog[f].done_cycle <= owned_at(x)) begin
      $display("variant %0d: fence pred %s completed in cycle %0d, before the older %s could perform (its line was owned in cycle %0d)",
               v, set_text(pred), u_core.prog[f].done_cycle, kind, owned_at(x));
      early++;
    end
    u_l2.line_delay.delete();
  end
  $display("fence_after_atomic: %0d of 16 fences completed before their LR or AMO had its line", early);
  if (early != 0) tb_error($sformatf("%0d fences completed before an older LR or AMO performed", early));
  check_barriers_free("after the atomic variants");
endtask
