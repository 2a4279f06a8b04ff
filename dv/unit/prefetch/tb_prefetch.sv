// Stride prefetcher unit testbench against its own model of the table and queue

// Testbench helpers take whole integers and structs and use part of them,
// and the model computes in 64-bit integers
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module tb_prefetch;
  import sp_lsu_pkg::*;

  parameter int unsigned LD_PIPES = 2;
  parameter int unsigned PF_ENTRIES = 16;
  parameter int unsigned PF_DEPTH = 8;
  parameter int unsigned PF_QUEUE = 4;
  parameter int unsigned RANDOM_CYCLES = 20000;

  // Figures of the specification
  localparam longint STRIDE_LIMIT = 32768;
  localparam longint LINE = 64;
  localparam longint VA_MASK = (64'd1 << VA_W) - 1;

  //--------------------------------------------------------------------
  // DUT
  //--------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic pf_enable;
  xlate_ctrl_t xlate;
  logic mode_change;
  age_t retire_age;
  logic flush_valid;
  age_t flush_age;
  pf_train_t [LD_PIPES-1:0] train;
  pf_probe_t [LD_PIPES-1:0] probe;
  logic [LD_PIPES-1:0] probe_take;
  pf_epoch_t epoch;
  pf_done_t [LD_PIPES-1:0] probe_done;
  logic [PTW_SLOTS-1:0] walk_busy;
  walk_end_t walk_end;

  sp_prefetch #(
      .LD_PIPES  (LD_PIPES),
      .PF_ENTRIES(PF_ENTRIES),
      .PF_DEPTH  (PF_DEPTH),
      .PF_QUEUE  (PF_QUEUE)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_pf_enable  (pf_enable),
      .i_xlate      (xlate),
      .i_mode_change(mode_change),
      .i_retire_age (retire_age),
      .i_flush_valid(flush_valid),
      .i_flush_age  (flush_age),
      .i_train      (train),
      .o_probe      (probe),
      .i_probe_take (probe_take),
      .o_epoch      (epoch),
      .i_probe_done (probe_done),
      .i_walk_busy  (walk_busy),
      .i_walk_end   (walk_end)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------
  // Reference model: table
  //--------------------------------------------------------------------

  // What the lookup of a new training sees: tag, last accepted load, and
  // whether that load is still unretired and not flushed
  typedef struct {
    bit     valid;
    int     tag;
    longint va;
    age_t   age;
    bit     live;
  } look_t;

  // What the training has made of the entry: stride, confidence, frontier
  // (the next address to prefetch) and steps ahead
  typedef struct {
    bit     valid;
    int     tag;
    longint va;
    longint stride;
    int     conf;
    longint front;
    int     ahead;
    bit     stop;
    longint stop_page;
  } entry_t;

  // One accepted training or allocation, applied to the entry later
  typedef struct {
    int     due;
    int     idx;
    bit     alloc;
    int     pc;
    longint va;
  } update_t;

  typedef struct {
    bit     valid;
    int     pc;
    longint va;
    age_t   age;
    bit     miss;
  } load_t;

  look_t look[PF_ENTRIES];
  entry_t entry[PF_ENTRIES];
  update_t updates[$];
  int replace_ptr;
  bit written_last[PF_ENTRIES];
  load_t arrived[2];
  bit arrived_flush_valid;
  age_t arrived_flush_age;
  age_t arrived_retire_age;
  int starve[PF_ENTRIES];

  function automatic bit gone(age_t age, age_t retire, bit fvalid, age_t fage);
    return age_older(age, retire) || (fvalid && !age_older(age, fage));
  endfunction

  function automatic longint abs64(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic longint step_of(longint stride);
    if (abs64(stride) >= LINE) return stride;
    return stride < 0 ? -LINE : LINE;
  endfunction

  function automatic longint restart_front(longint va, longint stride);
    if (stride == 0) return va;
    if (abs64(stride) >= LINE) return va + stride;
    if (stride > 0) return (va & ~(LINE - 1)) + LINE;
    return (va & ~(LINE - 1)) - 1;
  endfunction

  function automatic longint line_of(longint va);
    return (va & VA_MASK) >> LINE_OFF_W;
  endfunction

  function automatic longint page_of(longint va);
    return (va & VA_MASK) >> PAGE_OFF_W;
  endfunction

  function automatic void model_table_reset();
    for (int i = 0; i < PF_ENTRIES; i++) begin
      look[i] = '{default: 0};
      entry[i] = '{default: 0};
      written_last[i] = 0;
      starve[i] = 0;
    end
    updates.delete();
    replace_ptr = 0;
    for (int p = 0; p < 2; p++) arrived[p] = '{default: 0};
  endfunction

  function automatic void model_table_clear();
    for (int i = 0; i < PF_ENTRIES; i++) begin
      look[i].valid = 0;
      entry[i].valid = 0;
      written_last[i] = 0;
    end
    updates.delete();
    for (int p = 0; p < 2; p++) arrived[p].valid = 0;
  endfunction

  function automatic int find_tag(int pc);
    for (int i = 0; i < PF_ENTRIES; i++) begin
      if (look[i].valid && look[i].tag == pc) return i;
    end
    return -1;
  endfunction

  int n_trained;
  int n_rejected;
  int n_alloc;
  int n_replace;
  int n_pairs;
  int n_no_alloc_hit;
  int n_stop_releases;

  // Lookup of the loads that arrived last cycle: age order within one PC,
  // allocation of one entry a cycle
  function automatic void model_lookup();
    int x;
    int y;
    bit pair;
    int hit[2];
    bit want_x;
    bit want_y;
    int alloc_pipe;
    bit busy[PF_ENTRIES];
    int victim;
    bit victim_ok;
    bit replace;
    bit take_x;
    bit take_y;
    bit alloc_x;
    bit alloc_y;
    int idx_x;
    int idx_y;
    bit written[PF_ENTRIES];

    x = 0;
    y = 1;
    pair = 0;
    if (LD_PIPES > 1 && arrived[0].valid && arrived[1].valid && arrived[0].pc == arrived[1].pc) begin
      pair = 1;
      if (age_older(arrived[1].age, arrived[0].age)) begin
        x = 1;
        y = 0;
      end
    end
    for (int p = 0; p < 2; p++) hit[p] = -1;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (arrived[p].valid) hit[p] = find_tag(arrived[p].pc);
    end

    want_x = arrived[x].valid && hit[x] < 0 && arrived[x].miss;
    want_y = LD_PIPES > 1 && arrived[y].valid && hit[y] < 0 && arrived[y].miss && !want_x;
    alloc_pipe = want_x ? x : y;
    for (int i = 0; i < PF_ENTRIES; i++) busy[i] = written_last[i];
    if (LD_PIPES > 1 && !pair && hit[1-alloc_pipe] >= 0) busy[hit[1-alloc_pipe]] = 1;
    victim = -1;
    for (int i = 0; i < PF_ENTRIES; i++) begin
      if (victim < 0 && !look[i].valid && !busy[i]) victim = i;
    end
    replace = victim < 0;
    if (replace) victim = replace_ptr;
    victim_ok = !busy[victim];

    take_x = 0;
    alloc_x = 0;
    idx_x = hit[x];
    if (arrived[x].valid && hit[x] >= 0) begin
      take_x = !look[hit[x]].live || age_older(look[hit[x]].age, arrived[x].age);
      if (!take_x) n_rejected++;
    end else if (want_x && victim_ok) begin
      alloc_x = 1;
      idx_x = victim;
    end

    take_y = 0;
    alloc_y = 0;
    idx_y = -1;
    if (LD_PIPES > 1 && arrived[y].valid) begin
      if (pair && (take_x || alloc_x)) begin
        take_y = age_older(arrived[x].age, arrived[y].age);
        idx_y = idx_x;
        if (take_y) n_pairs++;
      end else if (hit[y] >= 0) begin
        take_y = !look[hit[y]].live || age_older(look[hit[y]].age, arrived[y].age);
        idx_y = hit[y];
        if (!take_y) n_rejected++;
      end else if (want_y && victim_ok) begin
        alloc_y = 1;
        idx_y = victim;
      end
    end
    if (arrived[x].valid && hit[x] < 0 && !arrived[x].miss) n_no_alloc_hit++;

    if ((alloc_x || alloc_y) && replace) begin
      replace_ptr = (replace_ptr == PF_ENTRIES - 1) ? 0 : replace_ptr + 1;
      n_replace++;
    end

    for (int i = 0; i < PF_ENTRIES; i++) written[i] = 0;
    if (take_x || alloc_x) begin
      record(idx_x, alloc_x, arrived[x]);
      written[idx_x] = 1;
    end
    if (take_y || alloc_y) begin
      record(idx_y, alloc_y, arrived[y]);
      written[idx_y] = 1;
    end
    for (int i = 0; i < PF_ENTRIES; i++) written_last[i] = written[i];
  endfunction

  function automatic void record(int idx, bit alloc, load_t load);
    look[idx].valid = 1;
    look[idx].tag = load.pc;
    look[idx].va = load.va;
    look[idx].age = load.age;
    look[idx].live = !gone(load.age, arrived_retire_age, arrived_flush_valid, arrived_flush_age);
    updates.push_back('{due: cycle + 1, idx: idx, alloc: alloc, pc: load.pc, va: load.va});
    if (alloc) n_alloc++;
    else n_trained++;
  endfunction

  function automatic void model_events();
    for (int i = 0; i < PF_ENTRIES; i++) begin
      if (gone(look[i].age, retire_age, flush_valid, flush_age)) look[i].live = 0;
    end
  endfunction

  // Stride, confidence and frontier of one training, in program order
  function automatic void apply_update(update_t u);
    entry_t e;
    longint delta;
    bit legal;
    bit changed;
    bit restart;
    longint distance;
    longint size;
    e = entry[u.idx];
    if (u.alloc) begin
      entry[u.idx] = '{valid: 1, tag: u.pc, va: u.va, stride: 0, conf: 0, front: u.va, ahead: 0,
                       stop: 0, stop_page: 0};
      starve[u.idx] = 0;
      return;
    end

    delta = u.va - e.va;
    legal = delta != 0 && abs64(delta) <= STRIDE_LIMIT;
    changed = 0;
    if (e.stride != 0 && legal && delta == e.stride) begin
      if (e.conf < 3) e.conf++;
    end else if (e.conf == 0) begin
      if (legal) begin
        e.stride = delta;
        changed = 1;
      end
    end else begin
      e.conf--;
    end

    restart = 1;
    if (e.stride != 0 && !changed) begin
      size = abs64(step_of(e.stride));
      distance = (e.stride < 0) ? u.va - e.front : e.front - u.va;
      if (distance > 0 && distance <= (PF_DEPTH + 1) * size) begin
        restart = 0;
        e.ahead = 0;
        for (int k = 1; k <= PF_DEPTH; k++) begin
          if (k * size < distance) e.ahead++;
        end
      end
    end
    if (restart) begin
      e.front = restart_front(u.va, e.stride);
      e.ahead = 0;
    end

    if (e.stop) begin
      if (e.stride == 0 && page_of(u.va) == e.stop_page) e.stop = 0;
      if (e.stride > 0 && page_of(u.va) >= e.stop_page) e.stop = 0;
      if (e.stride < 0 && page_of(u.va) <= e.stop_page) e.stop = 0;
    end
    if (entry[u.idx].stop && !e.stop) n_stop_releases++;
    e.va = u.va;
    e.tag = u.pc;
    entry[u.idx] = e;
    starve[u.idx] = 0;
  endfunction

  //--------------------------------------------------------------------
  // Reference model: queue and epoch
  //--------------------------------------------------------------------

  typedef enum int {
    M_READY,
    M_FLIGHT,
    M_WAIT
  } mq_state_e;

  typedef struct {
    mq_state_e state;
    longint    line;
    int        src;
    int        walk;
    int        qidx;
  } mq_t;

  mq_t mq[$];
  bit held_now[PF_ENTRIES];
  bit held_last[PF_ENTRIES];
  int model_epoch;
  bit enable_last;
  bit xlate_last;

  function automatic void model_queue_reset();
    mq.delete();
    model_epoch = 0;
    enable_last = 0;
    xlate_last = 0;
    for (int i = 0; i < PF_ENTRIES; i++) begin
      held_now[i] = 0;
      held_last[i] = 0;
    end
  endfunction

  function automatic int mq_find_qidx(int qidx);
    foreach (mq[k]) if (mq[k].qidx == qidx) return k;
    return -1;
  endfunction

  function automatic int mq_find_line(longint line);
    foreach (mq[k]) if (mq[k].line == line) return k;
    return -1;
  endfunction

  function automatic bit eligible(int i);
    entry_t e;
    e = entry[i];
    if (!e.valid || e.conf < 2 || e.ahead >= PF_DEPTH || e.stop || held_last[i]) return 0;
    if (!xlate_last && page_of(e.front) != page_of(e.va)) return 0;
    return 1;
  endfunction

  //--------------------------------------------------------------------
  // Load pipes and walker as the unit sees them
  //--------------------------------------------------------------------

  typedef struct {
    int        pipe;
    int        qidx;
    pf_epoch_t epoch;
    longint    line;
    int        due;
  } flight_t;

  typedef struct {
    bit     busy;
    longint page;
    int     left;
    bit     fault;
    bit     ended;
  } walk_slot_t;

  flight_t flights[$];
  walk_slot_t walks[PTW_SLOTS];
  bit tlb_all;
  longint tlb_pages[longint];
  bit fault_pages[longint];
  int take_pct;
  int retry_pct;
  int old_result_pct;
  int probe_latency_max;
  int walk_len_max;

  function automatic void env_reset();
    flights.delete();
    for (int s = 0; s < PTW_SLOTS; s++) walks[s] = '{default: 0};
  endfunction

  // Walk ends: at most one a cycle; the busy level falls with the end or a
  // cycle later
  function automatic void drive_walks();
    walk_end = '0;
    for (int s = 0; s < PTW_SLOTS; s++) begin
      if (walks[s].ended) begin
        walks[s].busy  = 0;
        walks[s].ended = 0;
      end
    end
    for (int s = 0; s < PTW_SLOTS; s++) begin
      if (walks[s].busy && walks[s].left > 0) walks[s].left--;
    end
    for (int s = 0; s < PTW_SLOTS; s++) begin
      if (!walk_end.valid && walks[s].busy && walks[s].left == 0) begin
        walk_end.valid = 1'b1;
        walk_end.id = ptw_id_t'(s);
        walk_end.fault = walks[s].fault;
        if (!walks[s].fault) tlb_pages[walks[s].page] = 1;
        if ($urandom_range(0, 1) == 0) walks[s].busy = 0;
        else walks[s].ended = 1;
        n_walk_ends++;
        if (walks[s].fault) n_faults++;
      end
    end
    for (int s = 0; s < PTW_SLOTS; s++) walk_busy[s] = walks[s].busy;
  endfunction

  function automatic pf_done_t probe_result(flight_t f);
    pf_done_t done;
    longint page;
    int slot;
    int free_slots;
    done = '0;
    done.valid = 1'b1;
    done.qidx = PF_QIDX_W'(f.qidx);
    done.epoch = f.epoch;
    done.result = PF_DONE;
    page = f.line >> (PAGE_OFF_W - LINE_OFF_W);
    if ($urandom_range(0, 99) < retry_pct) begin
      done.result = PF_RETRY;
      return done;
    end
    // The pipe saw the walk in flight before it ended in this cycle
    if (walk_end.valid && walks[walk_end.id].page == page) begin
      done.result = PF_WALK;
      done.walk_id = walk_end.id;
      return done;
    end
    if (tlb_all || tlb_pages.exists(page)) begin
      done.alloc = $urandom_range(0, 1);
      return done;
    end
    slot = -1;
    free_slots = 0;
    for (int s = 0; s < PTW_SLOTS; s++) begin
      if (walks[s].busy && walks[s].page == page) slot = s;
      if (!walks[s].busy && !(walk_end.valid && int'(walk_end.id) == s)) free_slots++;
    end
    if (slot < 0 && free_slots >= 2) begin
      for (int s = 0; s < PTW_SLOTS; s++) begin
        if (slot < 0 && !walks[s].busy && !(walk_end.valid && int'(walk_end.id) == s)) slot = s;
      end
      walks[slot] = '{busy: 1, page: page, left: $urandom_range(0, walk_len_max), fault: fault_pages.exists(page), ended: 0};
      n_walks++;
    end
    if (slot < 0) begin
      done.result = PF_RETRY;
      return done;
    end
    done.result = PF_WALK;
    done.walk_id = ptw_id_t'(slot);
    return done;
  endfunction

  // Takes and results of this cycle. A pipe drops a probe of an old epoch,
  // and sometimes still reports how it ended.
  function automatic void drive_pipes();
    bit used[LD_PIPES];
    probe_take = '0;
    probe_done = '0;
    for (int p = 0; p < LD_PIPES; p++) used[p] = 0;

    // Bring some probes of a page whose walk ends now to their end as well
    if (walk_end.valid) begin
      foreach (flights[k]) begin
        if (flights[k].line >> (PAGE_OFF_W - LINE_OFF_W) == walks[walk_end.id].page
            && $urandom_range(0, 1) == 0)
          flights[k].due = cycle;
      end
    end

    for (int k = 0; k < flights.size(); k++) begin
      if (flights[k].due <= cycle && !used[flights[k].pipe]) begin
        if (flights[k].epoch != epoch) begin
          if ($urandom_range(0, 99) < old_result_pct) begin
            probe_done[flights[k].pipe] = probe_result(flights[k]);
            used[flights[k].pipe] = 1;
            n_old_results++;
          end
        end else begin
          probe_done[flights[k].pipe] = probe_result(flights[k]);
          used[flights[k].pipe] = 1;
        end
        flights.delete(k);
        k--;
      end
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (probe[p].valid && $urandom_range(0, 99) < take_pct) probe_take[p] = 1'b1;
    end
  endfunction

  //--------------------------------------------------------------------
  // Checks and the model's cycle
  //--------------------------------------------------------------------

  int errors;
  int cycle;
  int checks;
  int n_advances;
  int n_inserts;
  int n_dups;
  int n_offers;
  int n_takes;
  int n_walks;
  int n_walk_ends;
  int n_faults;
  int n_stops;
  int n_results[3];
  int n_old_results;
  int n_walk_same_cycle;
  int n_changes_in_flight;
  int n_mode_changes;
  int n_disables;
  int n_flushes;
  bit inserted_lines[longint];
  longint last_insert_line;

  `define CHECK(cond, msg) \
    begin \
      checks++; \
      if (!(cond)) begin \
        $display("ERROR cycle %0d: %s", cycle, msg); \
        errors++; \
        if (errors > 20) $fatal(1, "too many errors"); \
      end \
    end

  // The table against the model, entry by entry
  function automatic void check_table();
    for (int i = 0; i < PF_ENTRIES; i++) begin
      longint front;
      `CHECK(u_dut.u_table.valid_r[i] == entry[i].valid,
             $sformatf("entry %0d valid %0b, model %0b", i, u_dut.u_table.valid_r[i], entry[i].valid))
      if (entry[i].valid && u_dut.u_table.valid_r[i]) begin
        front = longint'(u_dut.u_table.last_va_r[i]) + longint'(u_dut.u_table.lead_r[i]);
        `CHECK(int'(u_dut.u_table.tag_r[i]) == entry[i].tag && longint'(u_dut.u_table.last_va_r[i]) == entry[i].va,
               $sformatf("entry %0d tag %h va %h, model %h %h", i, u_dut.u_table.tag_r[i],
                         u_dut.u_table.last_va_r[i], entry[i].tag, entry[i].va))
        `CHECK(longint'(u_dut.u_table.stride_r[i]) == entry[i].stride && int'(u_dut.u_table.conf_r[i]) == entry[i].conf,
               $sformatf("entry %0d stride %0d conf %0d, model %0d %0d", i,
                         u_dut.u_table.stride_r[i], u_dut.u_table.conf_r[i], entry[i].stride, entry[i].conf))
        `CHECK(front == entry[i].front && int'(u_dut.u_table.ahead_r[i]) == entry[i].ahead,
               $sformatf("entry %0d frontier %h ahead %0d, model %h %0d", i, front,
                         u_dut.u_table.ahead_r[i], entry[i].front, entry[i].ahead))
        `CHECK(u_dut.u_table.stop_r[i] == entry[i].stop,
               $sformatf("entry %0d stop %0b, model %0b", i, u_dut.u_table.stop_r[i], entry[i].stop))
      end
    end
  endfunction

  // Offers must be the model's ready lines, as many as the pipes can take
  function automatic void check_offers();
    int ready;
    int want;
    int seen;
    ready = 0;
    foreach (mq[k]) if (mq[k].state == M_READY) ready++;
    want = (pf_enable && !mode_change) ? ((ready < LD_PIPES) ? ready : LD_PIPES) : 0;
    seen = 0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (probe[p].valid) begin
        int k;
        seen++;
        n_offers++;
        k = mq_find_line(longint'(probe[p].line));
        `CHECK(k >= 0 && mq[k].state == M_READY,
               $sformatf("pipe %0d offered line %h, not ready in the model", p, probe[p].line))
        `CHECK(int'(probe[p].epoch) == model_epoch % (1 << PF_EPOCH_W),
               $sformatf("pipe %0d offer epoch %0d, model %0d", p, probe[p].epoch, model_epoch))
        if (k >= 0) begin
          if (mq[k].qidx < 0 && mq_find_qidx(int'(probe[p].qidx)) < 0) mq[k].qidx = int'(probe[p].qidx);
          `CHECK(mq[k].qidx == int'(probe[p].qidx),
                 $sformatf("pipe %0d offered line %h as entry %0d, before as %0d", p, probe[p].line,
                           probe[p].qidx, mq[k].qidx))
        end
        for (int r = 0; r < p; r++) begin
          `CHECK(!probe[r].valid || probe[r].qidx != probe[p].qidx, "two pipes offered one entry")
        end
      end
    end
    `CHECK(seen == want, $sformatf("%0d offers, model has %0d ready for %0d pipes", seen, ready, LD_PIPES))
  endfunction

  // One frontier advance, checked against the model entry before it moves
  function automatic void check_advance();
    int i;
    if (!u_dut.u_table.o_advance_valid) return;
    i = int'(u_dut.u_table.o_advance_src);
    n_advances++;
    `CHECK(pf_enable && mq.size() < PF_QUEUE, "advance while disabled or with the queue full")
    `CHECK(eligible(i), $sformatf("entry %0d advanced, model: valid %0b conf %0d ahead %0d stop %0b held %0b",
           i, entry[i].valid, entry[i].conf, entry[i].ahead, entry[i].stop, held_last[i]))
    `CHECK(longint'(u_dut.u_table.o_advance_line) == line_of(entry[i].front),
           $sformatf("entry %0d advanced to line %h, model %h", i, u_dut.u_table.o_advance_line,
                     line_of(entry[i].front)))
    if (entry[i].valid) begin
      entry[i].front += step_of(entry[i].stride);
      entry[i].ahead++;
    end
    starve[i] = 0;
  endfunction

  // An entry eligible with room in the queue must advance within a round
  function automatic void check_starve();
    for (int i = 0; i < PF_ENTRIES; i++) begin
      if (eligible(i) && pf_enable && !mode_change && mq.size() < PF_QUEUE) begin
        starve[i]++;
        `CHECK(starve[i] <= 2 * PF_ENTRIES + 6, $sformatf("entry %0d eligible for %0d cycles", i, starve[i]))
      end else begin
        starve[i] = 0;
      end
    end
  endfunction

  function automatic void stop_entry(int src, longint line);
    entry[src].stop = 1;
    entry[src].stop_page = line >> (PAGE_OFF_W - LINE_OFF_W);
    n_stops++;
  endfunction

  // Queue model, in the order the unit applies a cycle's events
  function automatic void model_queue_cycle();
    bit dup;
    bit disable_now;
    dup = 0;
    if (u_dut.u_table.o_advance_valid) dup = mq_find_line(longint'(u_dut.u_table.o_advance_line)) >= 0;

    for (int k = 0; k < mq.size(); k++) begin
      if (mq[k].state == M_WAIT) begin
        if (walk_end.valid && walk_end.fault && int'(walk_end.id) == mq[k].walk) begin
          stop_entry(mq[k].src, mq[k].line);
          mq.delete(k);
          k--;
        end else if (!walk_busy[mq[k].walk]) begin
          mq[k].state = M_READY;
        end
      end
    end

    for (int p = 0; p < LD_PIPES; p++) begin
      if (probe[p].valid && probe_take[p]) begin
        int k;
        k = mq_find_qidx(int'(probe[p].qidx));
        if (k >= 0) mq[k].state = M_FLIGHT;
        flights.push_back('{pipe: p, qidx: int'(probe[p].qidx), epoch: probe[p].epoch,
                            line: longint'(probe[p].line),
                            due: cycle + $urandom_range(1, probe_latency_max)});
        n_takes++;
      end
    end

    for (int p = 0; p < LD_PIPES; p++) begin
      if (probe_done[p].valid && int'(probe_done[p].epoch) == model_epoch % (1 << PF_EPOCH_W)) begin
        int k;
        k = mq_find_qidx(int'(probe_done[p].qidx));
        `CHECK(k >= 0 && mq[k].state == M_FLIGHT,
               $sformatf("result for entry %0d, not in flight in the model", probe_done[p].qidx))
        n_results[int'(probe_done[p].result)]++;
        if (k >= 0) begin
          case (probe_done[p].result)
            PF_DONE: mq.delete(k);
            PF_RETRY: mq[k].state = M_READY;
            default: begin
              if (walk_end.valid && walk_end.id == probe_done[p].walk_id) n_walk_same_cycle++;
              if (walk_end.valid && walk_end.fault && walk_end.id == probe_done[p].walk_id) begin
                stop_entry(mq[k].src, mq[k].line);
                mq.delete(k);
              end else begin
                mq[k].state = M_WAIT;
                mq[k].walk  = int'(probe_done[p].walk_id);
              end
            end
          endcase
        end
      end
    end

    if (u_dut.u_table.o_advance_valid) begin
      if (dup) begin
        n_dups++;
      end else begin
        mq.push_back('{state: M_READY, line: longint'(u_dut.u_table.o_advance_line),
                       src: int'(u_dut.u_table.o_advance_src), walk: 0, qidx: -1});
        inserted_lines[longint'(u_dut.u_table.o_advance_line)] = 1;
        last_insert_line = longint'(u_dut.u_table.o_advance_line);
        n_inserts++;
      end
    end

    disable_now = enable_last && !pf_enable;
    if ((mode_change || disable_now) && flights.size() > 0) n_changes_in_flight++;
    if (mode_change || !pf_enable) mq.delete();
    if (mode_change || disable_now) model_epoch++;
    if (mode_change) n_mode_changes++;
    if (disable_now) n_disables++;
    enable_last = pf_enable;
  endfunction

  // Every cycle, once the stimulus has set this cycle's inputs after the
  // falling edge: the environment answers, then the model checks the outputs
  // and moves on ahead of the rising edge
  initial begin
    forever begin
      @(negedge clk);
      #1;
      drive_walks();
      drive_pipes();
      #1;
      model_cycle();
      cycle++;
    end
  end

  function automatic void model_cycle();
    if (!rst_n) begin
      model_table_reset();
      model_queue_reset();
      env_reset();
      return;
    end
    `CHECK(int'(epoch) == model_epoch % (1 << PF_EPOCH_W),
           $sformatf("epoch %0d, model %0d", epoch, model_epoch))
    check_table();
    check_offers();
    check_advance();
    check_starve();
    for (int i = 0; i < PF_ENTRIES; i++) held_last[i] = held_now[i];
    xlate_last = xlate.en;

    // Trainings whose entry write lands this cycle, then the faults
    while (updates.size() > 0 && updates[0].due <= cycle) begin
      apply_update(updates[0]);
      void'(updates.pop_front());
    end
    model_queue_cycle();
    for (int i = 0; i < PF_ENTRIES; i++) held_now[i] = 0;
    foreach (mq[k]) if (mq[k].state == M_WAIT) held_now[mq[k].src] = 1;

    // Lookup of last cycle's loads, then this cycle's retire and flush
    if (mode_change) begin
      model_table_clear();
    end else begin
      model_lookup();
    end
    model_events();
    for (int p = 0; p < LD_PIPES; p++) begin
      arrived[p] = '{valid: train[p].valid && !mode_change, pc: int'(train[p].pc_hash),
                     va: longint'(train[p].va), age: train[p].age, miss: train[p].miss};
    end
    arrived_retire_age = retire_age;
    arrived_flush_valid = flush_valid;
    arrived_flush_age = flush_age;
    if (flush_valid) n_flushes++;
  endfunction

  // The stimulus sets a cycle's inputs, then waits for the next cycle
  task automatic step();
    @(negedge clk);
  endtask

  //--------------------------------------------------------------------
  // Stimulus helpers
  //--------------------------------------------------------------------

  age_t next_age;
  string test_name;

  typedef struct {
    int     pc;
    longint va;
    longint stride;
  } gen_t;
  int seed;

  task automatic idle_inputs();
    train = '0;
    flush_valid = 1'b0;
    flush_age = '0;
    mode_change = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      idle_inputs();
      step();
    end
  endtask

  // A load on one pipe this cycle; the retire pointer trails the ages given
  function automatic void put_load(int pipe, int pc, longint va, bit miss, age_t age);
    train[pipe].valid = 1'b1;
    train[pipe].pc_hash = pc_hash_t'(pc);
    train[pipe].va = va_t'(va);
    train[pipe].age = age;
    train[pipe].miss = miss;
  endfunction

  function automatic age_t new_age();
    age_t age;
    age = next_age;
    next_age = next_age + 1'b1;
    return age;
  endfunction

  // Keep the retire pointer a few ages behind the next one
  function automatic void trail_retire(int lag);
    age_t target;
    target = next_age - age_t'(lag);
    if (age_older(retire_age, target)) retire_age = target;
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    step();
    rst_n = 1'b1;
  endtask

  task automatic default_env();
    tlb_all = 1;
    tlb_pages.delete();
    fault_pages.delete();
    take_pct = 100;
    retry_pct = 0;
    old_result_pct = 50;
    probe_latency_max = 4;
    walk_len_max = 12;
    pf_enable = 1'b1;
    xlate = '0;
    xlate.en = 1'b1;
  endtask

  // Demand lines that found their line queued beforehand
  int cover_lines;
  int cover_hits;
  longint cover_last_line;

  function automatic void cover_reset();
    cover_lines = 0;
    cover_hits = 0;
    cover_last_line = -1;
  endfunction

  function automatic void cover_note(longint va, bit count);
    longint line;
    line = line_of(va);
    if (line == cover_last_line) return;
    cover_last_line = line;
    if (!count) return;
    cover_lines++;
    if (inserted_lines.exists(line)) cover_hits++;
  endfunction

  // One PC streaming at a stride, one load every gap cycles
  task automatic stream(int pc, longint base, longint stride, int loads, int gap, int warm,
                        bit miss = 1);
    for (int n = 0; n < loads; n++) begin
      idle_inputs();
      put_load(0, pc, base + n * stride, miss, new_age());
      trail_retire(4);
      cover_note(base + n * stride, n >= warm);
      step();
      idle(gap - 1);
    end
  endtask

  function automatic void expect_cover(int percent, string what);
    $display("  %s: %0d of %0d demand lines queued ahead", what, cover_hits, cover_lines);
    `CHECK(cover_lines > 0 && cover_hits * 100 >= percent * cover_lines,
           $sformatf("%s: %0d of %0d demand lines were queued ahead", what, cover_hits, cover_lines))
  endfunction

  //--------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------

  task automatic test_streams();
    longint strides[6] = '{8, 24, 64, 192, -64, 4096};
    foreach (strides[s]) begin
      int loads;
      do_reset();
      default_env();
      cover_reset();
      inserted_lines.delete();
      loads = (strides[s] == 4096) ? 40 : 400;
      stream(s + 1, 64'h10_0000 + (strides[s] < 0 ? 64'h8_0000 : 0), strides[s], loads,
             (LD_PIPES > 1) ? 8 : 16, 16);
      idle(10);
      expect_cover(90, $sformatf("stride %0d", strides[s]));
    end
  endtask

  // A buffer larger than the window swept twice: the jump back restarts the
  // frontier at the start of the buffer
  task automatic test_jump();
    do_reset();
    default_env();
    inserted_lines.delete();
    stream(7, 64'h20_0000, 64, 600, 8, 16);
    inserted_lines.delete();
    cover_reset();
    stream(7, 64'h20_0000, 64, 600, 8, 4);
    idle(10);
    expect_cover(90, "second sweep");
  endtask

  // Two loads of one PC in one cycle, in either pipe order, keep the stride
  task automatic test_pair();
    do_reset();
    default_env();
    for (int n = 0; n < 200; n += 2) begin
      age_t older;
      age_t younger;
      idle_inputs();
      older = new_age();
      younger = new_age();
      if (LD_PIPES > 1) begin
        bit swap;
        swap = $urandom_range(0, 1);
        put_load(swap ? 1 : 0, 9, 64'h30_0000 + n * 64, 1, older);
        put_load(swap ? 0 : 1, 9, 64'h30_0000 + (n + 1) * 64, 1, younger);
        step();
      end else begin
        put_load(0, 9, 64'h30_0000 + n * 64, 1, older);
        step();
        idle_inputs();
        put_load(0, 9, 64'h30_0000 + (n + 1) * 64, 1, younger);
        step();
      end
      trail_retire(6);
      idle($urandom_range(0, 3));
    end
    idle(6);
    begin
      int i;
      i = find_tag(9);
      `CHECK(i >= 0 && entry[i].stride == 64 && entry[i].conf == 3,
             "pair: the entry did not keep stride 64 at full confidence")
    end
    `CHECK(LD_PIPES == 1 || n_pairs > 50, "pair: too few pairs reached the table")
  endtask

  // Loads trained out of age order: older ones after younger ones are dropped
  task automatic test_order();
    do_reset();
    default_env();
    for (int n = 0; n < 300; n += 4) begin
      age_t ages[4];
      int order[$] = '{0, 1, 2, 3};
      for (int k = 0; k < 4; k++) ages[k] = new_age();
      order.shuffle();
      for (int k = 0; k < 4; k++) begin
        idle_inputs();
        put_load(k % LD_PIPES, 11, 64'h40_0000 + (n + order[k]) * 128, 1, ages[order[k]]);
        if (LD_PIPES == 1 || k % 2 == 1) step();
      end
      if ($urandom_range(0, 3) == 0) trail_retire(0);
      idle($urandom_range(0, 4));
    end
    idle(6);
    `CHECK(n_rejected > 10, "order: no training was dropped for age")
  endtask

  // A PC that always hits never takes an entry
  task automatic test_alloc();
    do_reset();
    default_env();
    for (int n = 0; n < 64; n++) begin
      idle_inputs();
      put_load(0, 100 + n % 8, 64'h50_0000 + n * 64, 0, new_age());
      trail_retire(4);
      step();
    end
    idle(4);
    `CHECK(u_dut.u_table.valid_r == '0, "alloc: a load that hit took an entry")
    for (int n = 0; n < 3 * PF_ENTRIES; n++) begin
      idle_inputs();
      put_load(0, 200 + n, 64'h60_0000 + n * 4096, 1, new_age());
      trail_retire(4);
      step();
    end
    idle(4);
    `CHECK(&u_dut.u_table.valid_r, "alloc: missing loads did not fill the table")
    `CHECK(n_replace > 0, "alloc: no entry was replaced")
  endtask

  // Pipes that take nothing fill the queue; two PCs on one buffer share lines
  task automatic test_queue();
    do_reset();
    default_env();
    take_pct = 0;
    for (int n = 0; n < 60; n++) begin
      idle_inputs();
      put_load(0, 21, 64'h70_0000 + n * 64, 1, new_age());
      if (LD_PIPES > 1) put_load(1, 22, 64'h70_0000 + n * 64, 1, new_age());
      step();
      if (LD_PIPES == 1) begin
        idle_inputs();
        put_load(0, 22, 64'h70_0000 + n * 64, 1, new_age());
        step();
      end
      trail_retire(4);
      idle(2);
    end
    `CHECK(mq.size() == PF_QUEUE, "queue: the queue did not fill")
    take_pct = 50;
    idle(100);
    `CHECK(n_dups > 0, "queue: no advance met its line in the queue")
  endtask

  // Probes that wait for walks, with walk ends in the result's cycle, and
  // refused probes
  task automatic test_walk();
    do_reset();
    default_env();
    tlb_all = 0;
    retry_pct = 20;
    walk_len_max = 4;
    probe_latency_max = 8;
    stream(31, 64'h80_0000, 256, 400, 6, 16);
    stream(32, 64'h90_0000, 4096, 60, 8, 16);
    idle(40);
    `CHECK(n_walks > 10 && n_results[PF_WALK] > 10 && n_results[PF_RETRY] > 10,
           "walk: too few walks or refusals")
    $display("  walk: %0d walks, %0d ends, %0d walk results, %0d in the end cycle", n_walks, n_walk_ends, n_results[PF_WALK], n_walk_same_cycle);
    `CHECK(n_walk_same_cycle > 0, "walk: no walk ended in the cycle of its probe's result")
  endtask

  // A walk that faults stops the entry until demand reaches the page
  task automatic test_fault();
    do_reset();
    default_env();
    tlb_all = 0;
    for (longint pg = 0; pg < 64; pg++) tlb_pages[(64'ha0_0000 >> 12) + pg] = 1;
    fault_pages[(64'ha0_0000 >> 12) + 3] = 1;
    fault_pages[(64'ha0_0000 >> 12) + 9] = 1;
    tlb_pages.delete((64'ha0_0000 >> 12) + 3);
    tlb_pages.delete((64'ha0_0000 >> 12) + 9);
    stream(41, 64'ha0_0000, 128, 400, 8, 16);
    idle(20);
    `CHECK(n_stops >= 2 && n_stop_releases >= 2, "fault: no entry was stopped and released")
  endtask

  // Mode changes and disables with probes in flight: nothing of the old
  // stream is offered afterwards, and old results are ignored
  task automatic test_mode();
    do_reset();
    default_env();
    probe_latency_max = 8;
    for (int round = 0; round < 8; round++) begin
      longint base;
      base = 64'hb0_0000 + round * 64'h1_0000;
      stream(51, base, 64, 40, 4, 40);
      idle_inputs();
      if (round % 2 == 0) begin
        mode_change = 1'b1;
        if (round % 4 == 0) xlate.en = !xlate.en;
        step();
        xlate.en = 1'b1;
        mode_change = 1'b1;
        step();
        idle(1);
      end else begin
        pf_enable = 1'b0;
        step();
        stream(51, base + 40 * 64, 64, 10, 4, 10);
        pf_enable = 1'b1;
      end
      // Lines queued before the change never come back while the PC restarts
      for (int c = 0; c < 3; c++) begin
        for (int p = 0; p < LD_PIPES; p++) begin
          `CHECK(!probe[p].valid || longint'(probe[p].line) > line_of(base + 40 * 64),
                 "mode: a line of the old stream was offered after the change")
        end
        idle(1);
      end
    end
    `CHECK(n_mode_changes >= 8 && n_disables >= 4, "mode: too few mode changes or disables")
    `CHECK(n_old_results > 0, "mode: no result of an old epoch arrived")
    `CHECK(n_changes_in_flight >= 4, "mode: too few changes with probes in flight")
  endtask

  // Without translation the frontier stays in the page of the demand
  task automatic test_fence();
    do_reset();
    default_env();
    xlate.en = 1'b0;
    mode_change = 1'b1;
    step();
    mode_change = 1'b0;
    inserted_lines.delete();
    stream(61, 64'hc0_0000 + 4096 - 20 * 64, 64, 20, 8, 0);
    idle(20);
    foreach (inserted_lines[line]) begin
      `CHECK((line >> 6) == (64'hc0_0000 >> 12), $sformatf("fence: line %h left the page", line))
    end
    stream(62, 64'hd0_0000 + 20 * 64, -64, 20, 8, 0);
    idle(20);
    `CHECK(n_inserts > 0, "fence: nothing was prefetched")
  endtask

  // Reset in mid-stream, with a load in the first cycle after it
  task automatic test_reset();
    do_reset();
    default_env();
    tlb_all = 0;
    stream(71, 64'he0_0000, 64, 60, 4, 60);
    `CHECK(u_dut.u_table.valid_r != '0 && n_inserts > 0, "reset: the stream did not start")
    rst_n = 1'b0;
    idle_inputs();
    step();
    rst_n = 1'b1;
    `CHECK(u_dut.u_table.valid_r == '0 && u_dut.u_queue.state_r == '0, "reset: state left after reset")
    n_inserts = 0;
    stream(71, 64'he0_0000 + 61 * 64, 64, 3, 4, 3);
    `CHECK(n_inserts == 0, "reset: a prefetch before three trained loads")
    stream(71, 64'he0_0000 + 64 * 64, 64, 4, 4, 4);
    `CHECK(n_inserts > 0, "reset: no prefetch after the stream came back")
  endtask

  // Many PCs, both pipes, flushes, mode changes, toggles, walks and faults
  task automatic test_random();
    gen_t gens[12];
    load_t hold[$];
    do_reset();
    default_env();
    tlb_all = 0;
    retry_pct = 10;
    walk_len_max = 10;
    probe_latency_max = 6;
    for (int g = 0; g < 12; g++) begin
      longint strides[8] = '{8, 24, 64, 192, -64, 4096, -320, 32768};
      gens[g] = '{pc: 300 + g, va: 64'h100_0000 + g * 64'h10_0000, stride: strides[g % 8]};
    end
    for (longint pg = 0; pg < 256; pg++) if ($urandom_range(0, 19) == 0) fault_pages[(64'h100_0000 >> 12) + pg * 7] = 1;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      idle_inputs();
      take_pct = ($urandom_range(0, 9) == 0) ? 0 : 70;
      for (int p = 0; p < LD_PIPES; p++) begin
        if ($urandom_range(0, 2) == 0) begin
          int g;
          // Most loads come from a few PCs, the rest from more PCs than entries
          g = ($urandom_range(0, 3) != 0) ? $urandom_range(0, PF_ENTRIES / 2 - 1) : $urandom_range(0, 11);
          if ($urandom_range(0, 40) == 0) gens[g].va -= 200 * gens[g].stride;
          hold.push_back('{valid: 1, pc: gens[g].pc, va: gens[g].va, age: new_age(),
                           miss: $urandom_range(0, 3) != 0});
          if ($urandom_range(0, 50) == 0) gens[g].va += $urandom_range(1, 100);
          gens[g].va += gens[g].stride;
        end
      end
      hold.shuffle();
      for (int p = 0; p < LD_PIPES; p++) begin
        if (hold.size() > 0 && $urandom_range(0, 2) != 0) begin
          load_t l;
          l = hold.pop_front();
          put_load(p, l.pc, l.va, l.miss, l.age);
        end
      end
      if (hold.size() == 0) trail_retire($urandom_range(0, 8));
      if ($urandom_range(0, 300) == 0 && hold.size() == 0) begin
        flush_valid = 1'b1;
        flush_age = next_age - age_t'($urandom_range(1, 4));
        if (age_older(flush_age, retire_age)) flush_age = retire_age;
        next_age = flush_age;
      end
      if ($urandom_range(0, 1500) == 0) mode_change = 1'b1;
      if ($urandom_range(0, 1000) == 0) pf_enable = !pf_enable;
      if (!pf_enable && $urandom_range(0, 50) == 0) pf_enable = 1'b1;
      step();
    end
    idle(30);
    `CHECK(n_inserts > 500 && n_flushes > 5 && n_mode_changes > 2 && n_faults > 0 && n_pairs + n_rejected > 0,
           $sformatf("random: too little traffic: %0d queued, %0d flushes, %0d mode changes, %0d faults",
                     n_inserts, n_flushes, n_mode_changes, n_faults))
  endtask

  task automatic run_test(string name);
    case (name)
      "streams": test_streams();
      "jump": test_jump();
      "pair": test_pair();
      "order": test_order();
      "alloc": test_alloc();
      "queue": test_queue();
      "walk": test_walk();
      "fault": test_fault();
      "mode": test_mode();
      "fence": test_fence();
      "reset": test_reset();
      "random": test_random();
      default: $fatal(1, "unknown test %s", name);
    endcase
    idle(4);
    $display("tb_prefetch %s: %0d checks, %0d advances, %0d queued, %0d offers, %0d taken", name,
             checks, n_advances, n_inserts, n_offers, n_takes);
  endtask

  initial begin
    string names[$];
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_age = '0;
    retire_age = '0;
    default_env();
    walk_busy = '0;
    walk_end = '0;
    probe_take = '0;
    probe_done = '0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) step();
    rst_n = 1'b1;

    if (test_name == "all") begin
      names = '{"streams", "jump", "pair", "order", "alloc", "queue", "walk", "fault", "mode", "fence",
                "reset", "random"};
    end else begin
      names.push_back(test_name);
    end
    foreach (names[k]) run_test(names[k]);

    if (test_name == "all" && (n_advances == 0 || n_offers == 0))
      $fatal(1, "tb_prefetch: nothing was prefetched");
    if (errors != 0) $fatal(1, "tb_prefetch: %0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

  initial begin
    #(64'd10 * (64'(RANDOM_CYCLES) * 2 + 64'd200000));
    $fatal(1, "watchdog");
  end

endmodule
