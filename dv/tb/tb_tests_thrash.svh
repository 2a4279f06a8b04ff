// Single-node tests of loads and stores on sets with four lines per way

localparam longint unsigned THRASH_BASE = 64'h9_4000_0000;
localparam int THRASH_LATENCY_MIN = 2;
localparam int THRASH_LATENCY_MAX = 14;

// Bytes of one way, the distance between two lines of one set
function automatic longint unsigned thrash_way_bytes();
  return longint'(L1_KIB) * 1024 / longint'(L1_WAYS);
endfunction

// Most cycles one fetch of a line takes with this test's L2, from the terms of
// the progress bound: the LSU's own cycles to the request
// (12 + 5 * (F + Q) + 3 * L_Q), the L2's response latency and D_fill, with L_Q
// and L_A zero because the L2 holds every ready high
function automatic longint unsigned thrash_fetch_cycles();
  longint unsigned f = longint'(FILL_BUFFERS);
  longint unsigned q = longint'(SNOOP_ENTRIES);
  longint unsigned request = 12 + 5 * (f + q);
  longint unsigned fill = 5 * (f + q + 2) + 5 * (f + q - 1) + 9 + 3 * f;
  return request + longint'(THRASH_LATENCY_MAX) + fill;
endfunction

// Retirement gap the tests allow: the oldest load waits for every fill buffer
// to turn over once and then for its own fetch, and we allow four times that
function automatic longint unsigned thrash_limit();
  return 4 * (longint'(FILL_BUFFERS) + 1) * thrash_fetch_cycles();
endfunction

// A longer limit given with +thrash_limit=N, which tells a slow set from one
// that never lets its oldest load write back, fails the test all the same
// when a gap passes thrash_limit
longint unsigned thrash_stop = 0;

// The L2's latency window changes every THRASH_PHASE cycles within 2 to 14
// cycles, starting with the whole range. Half of the windows lie within 2 to
// THRASH_LATENCY_SHORT cycles, because only such short windows bring the
// installs of the set close enough together for a woken load to lose its
// line, which the whole range alone was not seen to do with this L2 model.
localparam int THRASH_PHASE = 1000;
localparam int THRASH_LATENCY_SHORT = 6;
bit thrash_phases_on = 0;
int thrash_phases = 0;

task automatic thrash_latency_phases();
  while (thrash_phases_on) begin
    repeat (THRASH_PHASE) begin
      @(posedge clk);
      if (!thrash_phases_on) break;
    end
    if (!thrash_phases_on) break;
    begin
      int highest = chance(50) ? THRASH_LATENCY_SHORT : THRASH_LATENCY_MAX;
      u_l2.latency_min = rand_range(THRASH_LATENCY_MIN, highest);
      u_l2.latency_max = rand_range(u_l2.latency_min, highest);
    end
    thrash_phases++;
  end
  u_l2.latency_min = THRASH_LATENCY_MIN;
  u_l2.latency_max = THRASH_LATENCY_MAX;
endtask

// Core and L2 as in the fault report: dispatch as fast as the credits allow,
// loads issued oldest first, every L2 ready high and answers after 2 to 14
// cycles
task automatic thrash_setup();
  calm_core();
  u_core.dispatch_full = 1;
  u_core.issue_oldest_percent = 100;
  u_l2.req_ready_percent = 100;
  u_l2.ack_ready_percent = 100;
  u_l2.beat_gap_percent = 0;
  u_l2.latency_min = THRASH_LATENCY_MIN;
  u_l2.latency_max = THRASH_LATENCY_MAX;
  watchdog = max(watchdog, int'(thrash_limit()) + 1000);
endtask

// Lines of one set, four per way, starting in a set drawn from the seed
function automatic void thrash_lines(longint unsigned first, output longint unsigned lines[$]);
  lines.delete();
  for (int k = 0; k < 4 * int'(L1_WAYS); k++) lines.push_back(first + thrash_way_bytes() * longint'(k));
endfunction

function automatic longint unsigned thrash_first_line();
  return THRASH_BASE + 64'h40 * longint'(rand_below(int'(thrash_way_bytes() / 64) - 1));
endfunction

// Runs the program and fails when no op retires for thrash_limit cycles,
// naming the op at the retire pointer
task automatic thrash_run(string name);
  longint unsigned start = now;
  longint unsigned longest = 0;
  longint unsigned last = now;
  int retired = u_core.retired_loads + u_core.retired_stores;
  int over = 0;
  thrash_phases_on = 1;
  fork
    thrash_latency_phases();
  join_none
  if (!$value$plusargs("thrash_limit=%d", thrash_stop) || thrash_stop < thrash_limit()) thrash_stop = thrash_limit();
  watchdog = max(watchdog, int'(thrash_stop) + 1000);
  u_core.run = 1;
  while (!u_core.idle()) begin
    cycles(1);
    if (errors != 0) finish(0);
    if (u_core.retired_loads + u_core.retired_stores != retired) begin
      retired = u_core.retired_loads + u_core.retired_stores;
      if (now - last > longest) longest = now - last;
      last = now;
    end
    if (now == last + thrash_limit() + 1 && thrash_stop > thrash_limit()) begin
      $display("%s: no op retired for %0d cycles from cycle %0d, running on to +thrash_limit", name,
               thrash_limit(), last);
      over++;
    end
    if (now > last + thrash_stop) begin
      int a = int'(u_core.ret_age);
      int p = u_core.inst[a].prog;
      tb_error($sformatf("%s: no op retired for %0d cycles; at the retire pointer %s, dispatched in cycle %0d, issued %0d in cycle %0d, written back %0d, L2 latency %0d to %0d",
                         name, thrash_stop, u_core.op_text(p), u_core.inst[a].disp_cycle,
                         u_core.inst[a].ld_issued || u_core.inst[a].sta_issued, u_core.inst[a].ld_cycle,
                         u_core.inst[a].done, u_l2.latency_min, u_l2.latency_max));
      finish(0);
    end
  end
  thrash_phases_on = 0;
  if (over != 0) tb_error($sformatf("%s: %0d retirement gaps longer than %0d cycles", name, over, thrash_limit()));
  $display("%s: %0d loads and %0d stores retired in %0d cycles, longest retirement gap %0d cycles (limit %0d), %0d GetS, %0d latency windows",
           name, u_core.retired_loads, u_core.retired_stores, now - start, longest, thrash_limit(),
           u_l2.count_gets, thrash_phases + 1);
endtask

// Every op of the program retired once, without a fault
function automatic void thrash_check(string name, int count);
  int missing = 0;
  foreach (u_core.prog[p]) begin
    if (!u_core.prog[p].retired || u_core.prog[p].faulted) missing++;
  end
  if (u_core.prog.size() != count || missing != 0)
    tb_error($sformatf("%s: %0d of %0d ops did not retire or faulted", name, missing, count));
endfunction

// Aligned doubleword loads in program order, cycling through the lines of
// one set
task automatic test_thrash_load();
  localparam int LOADS = 6000;
  longint unsigned lines[$];
  thrash_setup();
  thrash_lines(thrash_first_line(), lines);
  $display("thrash_load: %0d lines from 0x%0h, %0d bytes apart, fetch %0d cycles", lines.size(), lines[0],
           thrash_way_bytes(), thrash_fetch_cycles());
  for (int i = 0; i < LOADS; i++)
    void'(u_core.push_load(SIZE_D, chance(50), lines[i%lines.size()] + 8 * longint'(rand_below(8))));
  thrash_run("thrash_load");
  thrash_check("thrash_load", LOADS);
endtask

// The same loads with one op in six a store to a random doubleword or smaller
// piece of the set's lines, so that committed stores drain into the set while
// the loads keep fetching
task automatic test_thrash_store();
  localparam int OPS = 6000;
  longint unsigned lines[$];
  int stores = 0;
  thrash_setup();
  thrash_lines(thrash_first_line(), lines);
  for (int i = 0; i < OPS; i++) begin
    longint unsigned line = lines[i%lines.size()];
    if (rand_below(6) == 0) begin
      mem_size_e size = random_size();
      longint unsigned address = line + longint'(rand_below(64 >> size) << size);
      void'(u_core.push_store(size, address, random_data()));
      stores++;
    end else begin
      void'(u_core.push_load(SIZE_D, chance(50), line + 8 * longint'(rand_below(8))));
    end
  end
  $display("thrash_store: %0d lines from 0x%0h, %0d stores", lines.size(), lines[0], stores);
  thrash_run("thrash_store");
  thrash_check("thrash_store", OPS);
  if (u_core.retired_stores != stores)
    tb_error($sformatf("thrash_store: %0d of %0d stores retired", u_core.retired_stores, stores));
endtask

// Loads that cross from a line of one set into the next line, which lies in
// the neighbouring set, with both sets thrashed: three in four loads cross,
// the others are aligned loads of either set
task automatic test_thrash_split();
  localparam int LOADS = 6000;
  longint unsigned lines[$];
  int crossing = 0;
  thrash_setup();
  thrash_lines(thrash_first_line(), lines);
  for (int i = 0; i < LOADS; i++) begin
    longint unsigned line = lines[i%lines.size()];
    if (rand_below(4) != 0) begin
      mem_size_e size = mem_size_e'(rand_range(1, 3));
      int bytes = 1 << size;
      longint unsigned address = line + 64 - longint'(rand_range(1, bytes - 1));
      void'(u_core.push_load(size, chance(50), address));
      crossing++;
    end else begin
      void'(u_core.push_load(SIZE_D, chance(50), line + 64'h40 * longint'(rand_below(2)) +
                             8 * longint'(rand_below(8))));
    end
  end
  $display("thrash_split: %0d lines from 0x%0h and as many in the next set, %0d crossing loads", lines.size(),
           lines[0], crossing);
  thrash_run("thrash_split");
  thrash_check("thrash_split", LOADS);
endtask
