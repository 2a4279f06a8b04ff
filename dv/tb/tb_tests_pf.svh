// Stride prefetcher tests: stream targets and functional cases, judged at the ports

localparam longint unsigned PF_FILLER_VA = 64'h28_0000_0000;
localparam longint unsigned PF_FILLER_PA = 64'h9_0010_0000;
localparam longint unsigned PF_STREAM_VA = 64'h29_0000_0000;
localparam longint unsigned PF_STREAM_PA = 64'ha_0000_0000;
localparam longint unsigned PF_OTHER_PA = 64'hc_0000_0000;
localparam longint unsigned PF_REGION = 64'h100_0000;
localparam longint unsigned PF_STREAM_PC = 64'h40_0000;
localparam longint unsigned PF_FILLER_PC = 64'h30_0000;
localparam int PF_FILLER_PCS = 8;
localparam int PF_FILLER_LINES = 8;
localparam int PF_FILLERS = 7;
localparam int PF_SKIP = 16;
localparam int PF_SERVED_PERCENT = 90;
localparam int PF_RANDOM_PER_MILLE = 20;
localparam int PF_ASID_NEW = 6;

// A probe that had left the queue when the enable fell or the mode changed may
// still allocate a fill buffer, and its GetS follows a cycle or two later, so
// the checks that follow such a change start this many cycles after it
localparam int PF_GRACE = 8;

//--------------------------------------------------------------------
// GetS on the L2 request channel, told apart by o_pf_fill
//--------------------------------------------------------------------

typedef struct {
  longint unsigned line;
  int              id;
  longint unsigned sent;
  longint unsigned data;
  bit              prefetch;
  bit              load_waiting;
} pf_gets_t;

pf_gets_t pf_gets[$];
int pf_gets_open[FB_MAX];
int pf_line_gets[longint unsigned][$];
int pf_fill_count = 0;
int pf_use_count = 0;
int pf_use_pipe[LD_PIPES];
int pf_prefetch_gets = 0;
int pf_prefetch_waited = 0;
int pf_demand_gets = 0;
int pf_open_prefetch = 0;
int pf_open_demand = 0;
int pf_max_open_prefetch = 0;
int pf_max_open_demand = 0;
longint unsigned pf_last_prefetch = 0;

// Every demand GetS must have a load waiting for its line. Tests with
// flushes, resets or atomics leave this off.
bit pf_check_demand = 0;

bit pf_s_req_fire;
l2_req_op_e pf_s_req_op;
line_addr_t pf_s_req_line;
logic [L2_ID_W-1:0] pf_s_req_id;
bit pf_s_rsp_fire;
l2_rsp_op_e pf_s_rsp_op;
logic [L2_ID_W-1:0] pf_s_rsp_id;
logic pf_s_rsp_last;
logic pf_s_fill;
logic [LD_PIPES-1:0] pf_s_use;
logic pf_s_rst;
logic pf_s_settled;
bit pf_s_walk_fire;
longint unsigned pf_s_walk_vpn;

// o_pf_use pulses and walk requests, by cycle
typedef struct {
  longint unsigned cycle;
  int              pipe;
} pf_pulse_t;

typedef struct {
  longint unsigned cycle;
  longint unsigned vpn;
  bit              demand;
} pf_walk_t;

pf_pulse_t pf_pulses[$];
pf_walk_t pf_walks[$];

bit pf_pending = 0;
l2_req_op_e pf_pending_op;
longint unsigned pf_pending_line;
int pf_pending_id;
longint unsigned pf_pending_sent;

initial begin
  for (int i = 0; i < FB_MAX; i++) pf_gets_open[i] = -1;
  for (int p = 0; p < LD_PIPES; p++) pf_use_pipe[p] = 0;
end

always @(posedge clk) begin
  pf_s_req_fire <= l2_req_valid[0] && l2_req_ready[0];
  pf_s_req_op <= l2_req_op[0];
  pf_s_req_line <= l2_req_line[0];
  pf_s_req_id <= l2_req_id[0];
  pf_s_rsp_fire <= l2_rsp_valid[0] && l2_rsp_ready[0];
  pf_s_rsp_op <= l2_rsp_op[0];
  pf_s_rsp_id <= l2_rsp_id[0];
  pf_s_rsp_last <= l2_rsp_last[0];
  pf_s_fill <= pf_fill;
  pf_s_use <= pf_use;
  pf_s_rst <= rst_status;
  pf_s_settled <= reset_settled;
  pf_s_walk_fire <= ptw_req_valid && ptw_req_ready;
  pf_s_walk_vpn <= longint'(ptw_req_vpn);
end

always @(negedge clk) pf_monitor();
always @(negedge clk) pf_walk_monitor();

final
  $display("summary: prefetch GetS %0d, demand GetS %0d, o_pf_fill %0d, o_pf_use %0d", pf_prefetch_gets,
           pf_demand_gets, pf_fill_count, pf_use_count);

// Loads issued before a cycle and not yet written back, on a line
function automatic bit pf_load_waiting(longint unsigned line, longint unsigned cycle);
  for (age_t a = u_core.ret_age; a != u_core.next_age; a++) begin
    int p;
    longint unsigned pa;
    if (!u_core.inst[a].valid || u_core.inst[a].store || u_core.inst[a].fence ||
        u_core.inst[a].atomic)
      continue;
    if (!u_core.inst[a].ld_issued || u_core.inst[a].ld_cycle >= cycle) continue;
    if (u_core.inst[a].done && u_core.inst[a].done_cycle < cycle) continue;
    p  = u_core.inst[a].prog;
    pa = u_core.pa_of(p);
    if (pa >> 6 == line || (pa + longint'((1 << u_core.prog[p].size) - 1)) >> 6 == line) return 1;
  end
  return 0;
endfunction

function automatic void pf_take_gets(bit prefetch);
  pf_gets_t g;
  g.line = pf_pending_line;
  g.id = pf_pending_id;
  g.sent = pf_pending_sent;
  g.data = 0;
  g.prefetch = prefetch;
  g.load_waiting = (prefetch || pf_check_demand) && pf_load_waiting(g.line, g.sent);
  if (prefetch) begin
    pf_prefetch_gets++;
    pf_prefetch_waited += int'(g.load_waiting);
    pf_open_prefetch++;
    pf_last_prefetch = g.sent;
    if (pf_open_prefetch > pf_max_open_prefetch) pf_max_open_prefetch = pf_open_prefetch;
    u_core.u_cover.sample_pf_fill(g.load_waiting);
  end else begin
    pf_demand_gets++;
    pf_open_demand++;
    if (pf_open_demand > pf_max_open_demand) pf_max_open_demand = pf_open_demand;
    if (pf_check_demand && !g.load_waiting)
      tb_error($sformatf(
               "GetS id %0d for line 0x%0h in cycle %0d without o_pf_fill in the next cycle, and no load waits for that line",
               g.id, g.line, g.sent));
  end
  pf_gets.push_back(g);
  if (g.id < FB_MAX) pf_gets_open[g.id] = pf_gets.size() - 1;
  pf_line_gets[g.line].push_back(pf_gets.size() - 1);
endfunction

function automatic void pf_close_all(longint unsigned cycle);
  for (int i = 0; i < FB_MAX; i++) begin
    if (pf_gets_open[i] >= 0) pf_gets[pf_gets_open[i]].data = cycle;
    pf_gets_open[i] = -1;
  end
  pf_open_prefetch = 0;
  pf_open_demand = 0;
endfunction

function automatic void pf_monitor();
  longint unsigned cycle = now - 1;
  if (pf_s_rst) begin
    if (pf_s_settled && (pf_s_fill || pf_s_use != '0))
      tb_error($sformatf("o_pf_fill %0d o_pf_use 'b%b while o_rst_status is high", pf_s_fill,
                         pf_s_use));
    pf_pending = 0;
    pf_close_all(cycle);
    return;
  end

  // The GetS of the cycle before, as o_pf_fill marks it
  if (pf_s_fill) begin
    pf_fill_count++;
    if (!pf_pending)
      tb_error("o_pf_fill high with no request taken on the L2 request channel in the cycle before");
    else if (pf_pending_op != L2_GETS)
      tb_error($sformatf("o_pf_fill high after a %s request", pf_pending_op.name()));
  end
  if (pf_pending && pf_pending_op == L2_GETS) pf_take_gets(pf_s_fill);
  pf_pending = 0;

  // Events of the cycle that ended
  for (int p = 0; p < LD_PIPES; p++) begin
    if (pf_s_use[p]) begin
      pf_pulses.push_back('{cycle: cycle, pipe: p});
      pf_use_count++;
      pf_use_pipe[p]++;
      u_core.u_cover.sample_pf_use();
    end
  end
  if (pf_s_req_fire && pf_s_req_op != L2_PUTM) begin
    pf_pending = 1;
    pf_pending_op = pf_s_req_op;
    pf_pending_line = longint'(pf_s_req_line);
    pf_pending_id = int'(pf_s_req_id);
    pf_pending_sent = cycle;
  end else if (pf_s_req_fire) begin
    pf_pending = 1;
    pf_pending_op = L2_PUTM;
  end
  if (pf_s_rsp_fire && pf_s_rsp_last && pf_s_rsp_op != L2_PUT_ACK && int'(pf_s_rsp_id) < FB_MAX &&
      pf_gets_open[pf_s_rsp_id] >= 0) begin
    int k = pf_gets_open[pf_s_rsp_id];
    pf_gets[k].data = cycle;
    pf_gets_open[pf_s_rsp_id] = -1;
    if (pf_gets[k].prefetch) pf_open_prefetch--;
    else pf_open_demand--;
  end
endfunction

// Loads issued before a cycle and not yet written back, on a page
function automatic bit pf_page_waiting(longint unsigned vpn, longint unsigned cycle);
  for (age_t a = u_core.ret_age; a != u_core.next_age; a++) begin
    int p;
    longint unsigned va;
    if (!u_core.inst[a].valid || u_core.inst[a].store || u_core.inst[a].fence ||
        u_core.inst[a].atomic)
      continue;
    if (!u_core.inst[a].ld_issued || u_core.inst[a].ld_cycle >= cycle) continue;
    if (u_core.inst[a].done && u_core.inst[a].done_cycle < cycle) continue;
    p  = u_core.inst[a].prog;
    va = u_core.prog[p].va;
    if (va >> 12 == vpn || (va + longint'((1 << u_core.prog[p].size) - 1)) >> 12 == vpn) return 1;
  end
  return 0;
endfunction

function automatic void pf_walk_monitor();
  if (pf_s_rst || !pf_s_walk_fire) return;
  pf_walks.push_back('{cycle: now - 1, vpn: pf_s_walk_vpn,
                       demand: pf_page_waiting(pf_s_walk_vpn, now - 1)});
endfunction

// GetS of each kind still waiting for data that were taken by a cycle
function automatic int pf_open_before(bit prefetch, longint unsigned cycle);
  int count = 0;
  for (int i = 0; i < FB_MAX; i++) begin
    if (pf_gets_open[i] >= 0 && pf_gets[pf_gets_open[i]].prefetch == prefetch &&
        pf_gets[pf_gets_open[i]].sent <= cycle)
      count++;
  end
  return count;
endfunction

// A demand load issued in cycle issued and written back in cycle done found
// no line of its own when a demand GetS of its line was open in that time
function automatic bit pf_load_missed(longint unsigned line, longint unsigned issued,
                                      longint unsigned done);
  if (!pf_line_gets.exists(line)) return 0;
  foreach (pf_line_gets[line][k]) begin
    pf_gets_t g = pf_gets[pf_line_gets[line][k]];
    if (!g.prefetch && g.sent <= done && (g.data == 0 || g.data >= issued)) return 1;
  end
  return 0;
endfunction

//--------------------------------------------------------------------
// Streams
//--------------------------------------------------------------------

typedef struct {
  longint unsigned va;
  longint          stride;
  int              count;
  longint unsigned pc;
  longint unsigned va_base;
  longint unsigned pa_base;
} pf_stream_t;

typedef struct {
  int              prog;
  int              stream;
  int              index;
  longint unsigned va;
  longint unsigned line;
} pf_load_t;

pf_stream_t pf_streams[$];
pf_load_t pf_loads[$];
bit pf_translate = 0;
longint unsigned pf_filler_base = 0;
bit pf_legal[longint unsigned];

function automatic longint unsigned pf_pa(int s, longint unsigned va);
  if (!pf_translate) return va;
  return pf_streams[s].pa_base + (va - pf_streams[s].va_base);
endfunction

function automatic longint unsigned pf_abs(longint value);
  return value < 0 ? longint'(-value) : longint'(value);
endfunction

function automatic longint unsigned pf_step(int s);
  return pf_abs(pf_streams[s].stride) < 64 ? 64 : pf_abs(pf_streams[s].stride);
endfunction

function automatic longint unsigned pf_stream_va(int s, int k);
  return pf_streams[s].va + longint'(k) * pf_streams[s].stride;
endfunction

// Stream number s in region s: with translation its pages are mapped one to
// one onto a physical region, with a margin of the prefetch depth and a page
// on either side
function automatic int pf_add_stream(longint unsigned va, longint stride, int count, int region,
                                     longint unsigned pc = 0);
  pf_stream_t st;
  int s = pf_streams.size();
  st.va = va;
  st.stride = stride;
  st.count = count;
  st.pc = pc != 0 ? pc : PF_STREAM_PC + 64'h40 * longint'(s);
  st.va_base = PF_STREAM_VA + PF_REGION * longint'(region);
  st.pa_base = PF_STREAM_PA + PF_REGION * longint'(region);
  pf_streams.push_back(st);
  return s;
endfunction

function automatic void pf_map_stream(int s, int perm = PTE_RW, int asid = TEST_ASID,
                                      longint unsigned pa_base = 0);
  longint unsigned first = pf_stream_va(s, 0);
  longint unsigned last = pf_stream_va(s, pf_streams[s].count - 1);
  longint unsigned margin = longint'(PF_DEPTH + 2) * pf_step(s) + KIB4;
  longint unsigned lo = (first < last ? first : last) - margin;
  longint unsigned hi = (first < last ? last : first) + margin;
  if (pa_base == 0) pa_base = pf_streams[s].pa_base;
  for (longint unsigned va = lo & ~(KIB4 - 1); va < hi; va += KIB4) begin
    sp_model_pt_map(asid, va, pa_base + (va - pf_streams[s].va_base), int'(PAGE_4K), perm);
  end
endfunction

// Lines a prefetch may fetch for stream s: its own lines and those up to the
// prefetch depth past its end
function automatic void pf_allow_stream(int s);
  longint unsigned step = pf_step(s);
  if (pf_abs(pf_streams[s].stride) < 64) begin
    longint unsigned a = pf_pa(s, pf_stream_va(s, 0)) >> 6;
    longint unsigned b = pf_pa(s, pf_stream_va(s, pf_streams[s].count - 1)) >> 6;
    longint extra = pf_streams[s].stride < 0 ? -longint'(PF_DEPTH) : longint'(PF_DEPTH);
    longint unsigned lo, hi;
    b = longint'(b) + extra;
    lo = a < b ? a : b;
    hi = a < b ? b : a;
    for (longint unsigned l = lo; l <= hi; l++) pf_legal[l] = 1;
  end else begin
    for (int k = 0; k < pf_streams[s].count + int'(PF_DEPTH); k++)
      pf_legal[pf_pa(s, pf_stream_va(s, k)) >> 6] = 1;
  end
endfunction

function automatic void pf_allow_filler();
  longint unsigned pa = pf_translate ? PF_FILLER_PA : pf_filler_base & ~(KIB4 - 1);
  for (longint unsigned l = (pa - 4 * KIB4) >> 6; l < (pa + 5 * KIB4) >> 6; l++) pf_legal[l] = 1;
endfunction

// L1 hits from a few PCs, as the body of a loop around the stream
function automatic void pf_push_fillers(int count);
  for (int i = 0; i < count; i++) begin
    longint unsigned va = pf_filler_base + 64 * longint'(rand_below(PF_FILLER_LINES)) +
        8 * longint'(rand_below(8));
    int p = u_core.push_load(SIZE_D, 0, va);
    u_core.prog[p].pc = longint'(PF_FILLER_PC + 4 * longint'(rand_below(PF_FILLER_PCS)));
  end
endfunction

// Loads from..to-1 of streams first..last, one load of each in turn, each
// followed by fillers
function automatic void pf_push_streams(int first, int last, int from, int to,
                                        int fillers = PF_FILLERS);
  for (int k = from; k < to; k++) begin
    for (int s = first; s <= last; s++) begin
      pf_load_t ld;
      if (k >= pf_streams[s].count) continue;
      ld.va = pf_stream_va(s, k);
      ld.prog = u_core.push_paced_load(SIZE_D, ld.va, pf_streams[s].pc);
      ld.stream = s;
      ld.index = k;
      ld.line = pf_pa(s, ld.va) >> 6;
      pf_loads.push_back(ld);
      pf_push_fillers(fillers);
    end
  end
endfunction

function automatic bit pf_large_or_small();
  return (LD_PIPES == 2 && LQ_ENTRIES == 72 && FILL_BUFFERS == 16 && L1_KIB == 64 && L1_WAYS == 4) ||
      (LD_PIPES == 1 && LQ_ENTRIES == 24 && FILL_BUFFERS == 8 && L1_KIB == 32 && L1_WAYS == 4);
endfunction

// Fixed latencies, a paced core and warm fillers
task automatic pf_setup(bit translate);
  calm_core();
  u_core.pace_cycles = LD_PIPES == 2 ? 8 : 16;
  u_l2.fixed_latency(30);
  u_walker.fixed_latency(20);
  pf_translate = translate;
  if (translate) begin
    map_page(PF_FILLER_VA, PF_FILLER_PA, PAGE_4K, PTE_RW);
    set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
    pf_filler_base = PF_FILLER_VA + 64'h400;
  end else begin
    pf_filler_base = PF_FILLER_PA + 64'h400;
  end
  for (int l = 0; l < PF_FILLER_LINES; l++)
    void'(u_core.push_load(SIZE_D, 0, pf_filler_base + 64 * longint'(l)));
  run_program();
  drain();
  pf_check_demand = 1;
endtask

// Loads of stream s from index from on that found their line
function automatic void pf_count_served(int s, int from, int to, output int served,
                                        output int total);
  served = 0;
  total  = 0;
  foreach (pf_loads[i]) begin
    int p = pf_loads[i].prog;
    if (pf_loads[i].stream != s || pf_loads[i].index < from || pf_loads[i].index >= to) continue;
    if (!u_core.prog[p].retired) begin
      tb_error($sformatf("stream %0d load %0d (op %0d) never retired", s, pf_loads[i].index, p));
      continue;
    end
    total++;
    if (!pf_load_missed(pf_loads[i].line, u_core.prog[p].issue_cycle, u_core.prog[p].done_cycle))
      served++;
  end
endfunction

function automatic string pf_figure(int served, int total);
  return $sformatf(
      "served=%0d/%0d (%0.1f%%) prefetch_fills=%0d (%0d with a load waiting) demand_gets=%0d pf_use=%0d walks=%0d required>=%0d%%",
      served, total, total == 0 ? 0.0 : 100.0 * real'(served) / real'(total), pf_prefetch_gets,
      pf_prefetch_waited, pf_demand_gets, pf_use_count, u_walker.requests, PF_SERVED_PERCENT);
endfunction

function automatic bit pf_met(int served, int total);
  return total > 0 && 100 * served >= PF_SERVED_PERCENT * total;
endfunction

// The large and the small build are held to the target; the corners report
function automatic void pf_target(string name, int served, int total);
  if (pf_large_or_small()) report_target(name, pf_figure(served, total), pf_met(served, total));
  else $display("TARGET %s %s reported", name, pf_figure(served, total));
endfunction

// Every o_pf_use pulse must belong to a prefetched line's first demand use.
// A line counts as used when a demand load to it wrote back after its
// prefetch GetS and before any later GetS of the line. A demand load that
// merges into a prefetch's buffer before its GetS is taken clears the mark,
// so that GetS counts as a demand one and the use is allowed on top.
function automatic void pf_check_uses();
  longint unsigned done_at[longint unsigned][$];
  int expected = 0;
  foreach (u_core.prog[p]) begin
    longint unsigned pa;
    if (!u_core.prog[p].retired || u_core.prog[p].store || u_core.prog[p].fence ||
        u_core.prog[p].atomic)
      continue;
    pa = u_core.pa_of(p);
    done_at[pa>>6].push_back(u_core.prog[p].done_cycle);
  end
  foreach (pf_gets[k]) begin
    longint unsigned next = '1;
    longint unsigned first = '1;
    longint unsigned line = pf_gets[k].line;
    if (!pf_gets[k].prefetch) continue;
    foreach (pf_line_gets[line][j]) begin
      longint unsigned sent = pf_gets[pf_line_gets[line][j]].sent;
      if (sent > pf_gets[k].sent && sent < next) next = sent;
    end
    if (done_at.exists(line)) begin
      foreach (done_at[line][j]) begin
        if (done_at[line][j] > pf_gets[k].sent && done_at[line][j] < first) first = done_at[line][j];
      end
    end
    if (first != '1 && first < next) expected++;
  end
  $display("pf_use: %0d pulses, %0d prefetched lines first used by a demand load, %0d demand GetS",
           pf_use_count, expected, pf_demand_gets);
  if (pf_use_count < expected || pf_use_count > expected + pf_demand_gets)
    tb_error($sformatf(
             "o_pf_use pulsed %0d times for %0d prefetched lines that a demand load used first (%0d demand GetS)",
             pf_use_count, expected, pf_demand_gets));
endfunction

// Every prefetch GetS must be for a line that a stream or the fillers lead to
function automatic void pf_check_legal();
  int bad = 0;
  foreach (pf_gets[k]) begin
    if (!pf_gets[k].prefetch || pf_legal.exists(pf_gets[k].line)) continue;
    bad++;
    if (bad <= 5)
      tb_error($sformatf("prefetch GetS in cycle %0d for line 0x%0h, which no stream leads to",
                         pf_gets[k].sent, pf_gets[k].line));
  end
endfunction

// Stream tests end with the port checks and the figure
task automatic pf_finish_streams(bit need_prefetch = 1);
  drain();
  pf_check_uses();
  pf_check_legal();
  if (need_prefetch && pf_prefetch_gets == 0) tb_error("no prefetch GetS for the streams");
  if (u_core.traps != 0) tb_error($sformatf("%0d loads took a fault", u_core.traps));
endtask

//--------------------------------------------------------------------
// Targets
//--------------------------------------------------------------------

// 2,000 loads from one PC over 4 KiB pages the TLB does not hold
task automatic test_pf_stream(string name, longint stride);
  int s, served, total;
  pf_setup(1);
  s = pf_add_stream(PF_STREAM_VA + PF_REGION / 2 + 64'h18, stride, 2000, 0);
  pf_map_stream(s);
  pf_allow_stream(s);
  pf_allow_filler();
  pf_push_streams(s, s, 0, pf_streams[s].count);
  run_program();
  pf_finish_streams();
  pf_count_served(s, PF_SKIP, pf_streams[s].count, served, total);
  pf_target(name, served, total);
endtask

// 40 loads a page apart, translations in the TLB and lines not in the L1
task automatic test_pf_stream_4k();
  int s, served, total;
  pf_setup(1);
  s = pf_add_stream(PF_STREAM_VA + PF_REGION / 2, 4096, 40, 0);
  pf_map_stream(s);
  pf_allow_stream(s);
  pf_allow_filler();
  for (int k = 0; k < 40; k++) void'(u_core.push_load(SIZE_D, 0, pf_stream_va(s, k) + 64'h800));
  run_program();
  drain();
  pf_push_streams(s, s, 0, pf_streams[s].count);
  run_program();
  pf_finish_streams();
  for (int k = 0; k < 40; k++) begin
    longint unsigned vpn = pf_stream_va(s, k) >> 12;
    if (u_walker.page_walks.exists(vpn) && u_walker.page_walks[vpn] > 1)
      tb_error($sformatf("page 0x%0h walked %0d times although its translation was in the TLB",
                         vpn, u_walker.page_walks[vpn]));
  end
  pf_count_served(s, PF_SKIP, pf_streams[s].count, served, total);
  pf_target("pf_stream_4k", served, total);
endtask

// With the prefetcher off, each stream misses on every new line
task automatic test_pf_off();
  longint strides[6] = '{8, 24, 64, 192, -64, 4096};
  int misses = 0, new_lines = 0;
  pf_enable = 0;
  pf_setup(1);
  pf_allow_filler();
  for (int k = 0; k < 6; k++) begin
    int s = pf_add_stream(PF_STREAM_VA + PF_REGION * longint'(k) + PF_REGION / 2 + 64'h18,
                          strides[k], strides[k] == 4096 ? 40 : 400, k);
    pf_map_stream(s);
  end
  for (int s = 0; s < 6; s++) begin
    pf_push_streams(s, s, 0, pf_streams[s].count);
    run_program();
  end
  drain();
  begin
    bit seen[longint unsigned];
    foreach (pf_loads[i]) begin
      int p = pf_loads[i].prog;
      if (seen.exists(pf_loads[i].line)) continue;
      seen[pf_loads[i].line] = 1;
      new_lines++;
      if (pf_load_missed(pf_loads[i].line, u_core.prog[p].issue_cycle, u_core.prog[p].done_cycle))
        misses++;
      else if (new_lines - misses <= 5)
        tb_error($sformatf("stream %0d load %0d found line 0x%0h with the prefetcher off",
                           pf_loads[i].stream, pf_loads[i].index, pf_loads[i].line));
    end
  end
  $display("pf_off: %0d of %0d new lines missed, %0d prefetch fills, %0d o_pf_use pulses",
           misses, new_lines, pf_prefetch_gets, pf_use_count);
  if (pf_fill_count != 0 || pf_use_count != 0)
    tb_error($sformatf("o_pf_fill pulsed %0d and o_pf_use %0d times with the prefetcher off",
                       pf_fill_count, pf_use_count));
  begin
    longint unsigned vpn;
    bit demanded[longint unsigned];
    foreach (pf_loads[i]) demanded[pf_loads[i].va >> 12] = 1;
    demanded[PF_FILLER_VA >> 12] = 1;
    if (u_walker.page_walks.first(vpn)) begin
      do
        if (!demanded.exists(vpn))
          tb_error($sformatf("walk of page 0x%0h, which no load touched, with the prefetcher off", vpn));
      while (u_walker.page_walks.next(vpn));
    end
  end
endtask

// A buffer twice the size of the L1, swept twice at +64
task automatic test_pf_sweep2();
  int s, served, total;
  int lines = L1_KIB * 1024 / 64 * 2;
  pf_setup(1);
  s = pf_add_stream(PF_STREAM_VA + PF_REGION / 2, 64, 2 * lines, 0);
  pf_streams[s].count = lines;
  pf_map_stream(s);
  pf_allow_stream(s);
  pf_allow_filler();
  for (int sweep = 0; sweep < 2; sweep++) begin
    for (int k = 0; k < lines; k++) begin
      pf_load_t ld;
      ld.va = pf_stream_va(s, k);
      ld.prog = u_core.push_paced_load(SIZE_D, ld.va, pf_streams[s].pc);
      ld.stream = s;
      ld.index = sweep * lines + k;
      ld.line = pf_pa(s, ld.va) >> 6;
      pf_loads.push_back(ld);
      pf_push_fillers(PF_FILLERS);
    end
  end
  run_program();
  pf_finish_streams();
  pf_count_served(s, PF_SKIP, lines, served, total);
  $display("pf_sweep2: first sweep %s", pf_figure(served, total));
  pf_count_served(s, lines + PF_SKIP, 2 * lines, served, total);
  pf_target("pf_second_sweep", served, total);
endtask

// Random addresses from many PCs: prefetch fills under 2% of the loads
task automatic test_pf_random();
  int loads = 3000;
  real per_mille;
  pf_setup(0);
  u_core.pace_cycles = 0;
  for (int i = 0; i < loads; i++) begin
    longint unsigned pa = PF_OTHER_PA + (longint'(rand_below(1 << 20)) << 6) +
        8 * longint'(rand_below(8));
    int p = u_core.push_load(SIZE_D, 0, pa);
    if (i >= loads / 3) u_core.prog[p].pc = longint'(64'h20_0000 + 4 * longint'(rand_below(16)));
  end
  run_program();
  drain();
  per_mille = 1000.0 * real'(pf_prefetch_gets) / real'(loads);
  report_target("pf_random_fills", $sformatf(
                "prefetch_fills=%0d loads=%0d (%0.1f per 1000) required<%0d per 1000",
                pf_prefetch_gets, loads, per_mille, PF_RANDOM_PER_MILLE),
                1000 * pf_prefetch_gets < PF_RANDOM_PER_MILLE * loads);
endtask

//--------------------------------------------------------------------
// Functional cases
//--------------------------------------------------------------------

// Streams at once: eight in turn, then more than the table holds
task automatic pf_streams_at_once(int streams, bit hold_target);
  longint strides[8] = '{8, 24, 64, 192, -64, 128, -192, 40};
  int worst = 101;
  pf_setup(1);
  u_core.pace_cycles = (LD_PIPES == 2 ? 8 : 16) / (streams > 8 ? 2 : 1);
  for (int k = 0; k < streams; k++) begin
    int s = pf_add_stream(PF_STREAM_VA + PF_REGION * longint'(k) + PF_REGION / 2,
                          strides[k%8], 160, k);
    pf_map_stream(s);
    pf_allow_stream(s);
  end
  pf_allow_filler();
  pf_push_streams(0, streams - 1, 0, 160, 3);
  run_program();
  // The plan promises nothing for more streams than entries, and taken in
  // turn they may push each other out of the table before any trains
  pf_finish_streams(streams <= int'(PF_ENTRIES));
  for (int s = 0; s < streams; s++) begin
    int served, total;
    pf_count_served(s, PF_SKIP, pf_streams[s].count, served, total);
    $display("stream %0d stride %0d: %s", s, pf_streams[s].stride, pf_figure(served, total));
    if (total != 0 && 100 * served / total < worst) worst = 100 * served / total;
  end
  if (streams <= int'(PF_ENTRIES) && pf_prefetch_gets == 0)
    tb_error("no prefetch with several streams at once");
  $display("pf_streams: %0d streams, %0d table entries, %0d prefetch fills", streams, PF_ENTRIES,
           pf_prefetch_gets);
  if (hold_target) begin
    if (pf_large_or_small())
      report_target("pf_eight_streams", $sformatf("worst_stream_served=%0d%% required>=%0d%%", worst,
                    PF_SERVED_PERCENT), worst >= PF_SERVED_PERCENT);
    else $display("TARGET pf_eight_streams worst_stream_served=%0d%% reported", worst);
  end
endtask

task automatic test_pf_streams8();
  pf_streams_at_once(8, PF_ENTRIES >= 8);
endtask

task automatic test_pf_streams_many();
  pf_streams_at_once(int'(PF_ENTRIES) + 4, 0);
endtask

// A page without read permission past the end of one stream, and a 2 MiB
// region whose walks fault past the end of another: no L2 request for them
// and no exception
task automatic test_pf_perm_fault();
  int a, b;
  longint unsigned no_read_va, fault_va, no_read_pa;
  pf_setup(1);
  a = pf_add_stream(PF_STREAM_VA + PF_REGION / 2, 192, 80, 0);
  b = pf_add_stream(PF_STREAM_VA + PF_REGION + 64'h20_0000 - 120 * 64, 64, 120, 1);
  pf_map_stream(a);
  pf_map_stream(b);
  no_read_va = (pf_stream_va(a, 79) + KIB4) & ~(KIB4 - 1);
  no_read_pa = pf_pa(a, no_read_va);
  fault_va = PF_STREAM_VA + PF_REGION + 64'h20_0000;
  for (int k = 0; k < 3; k++)
    sp_model_pt_map(TEST_ASID, no_read_va + KIB4 * longint'(k), no_read_pa + KIB4 * longint'(k),
                    int'(PAGE_4K), PTE_V | PTE_X | PTE_A);
  sp_model_pt_bad(TEST_ASID, fault_va, 1);

  // Stream a ends a few loads short of the page without read permission
  pf_streams[a].count = int'((no_read_va - pf_streams[a].va) / 192);
  pf_allow_stream(a);
  pf_allow_stream(b);
  pf_allow_filler();
  pf_push_streams(a, a, 0, pf_streams[a].count);
  pf_push_streams(b, b, 0, pf_streams[b].count);
  // The fillers go on for a while with both entries stopped
  pf_push_fillers(400);
  run_program();
  pf_finish_streams();
  foreach (pf_gets[k]) begin
    if (pf_gets[k].line >= no_read_pa >> 6 && pf_gets[k].line < (no_read_pa + 3 * KIB4) >> 6)
      tb_error($sformatf("GetS in cycle %0d for line 0x%0h of a page without read permission",
                         pf_gets[k].sent, pf_gets[k].line));
  end
  for (int k = 0; k < 3; k++) begin
    longint unsigned vpn = (fault_va >> 12) + longint'(k);
    int walks = u_walker.page_walks.exists(vpn) ? u_walker.page_walks[vpn] : 0;
    $display("pf_perm_fault: page 0x%0h, whose walk faults, walked %0d times", vpn, walks);
    if (walks > int'(PF_QUEUE))
      tb_error($sformatf("page 0x%0h, whose walk faults, walked %0d times, more than the prefetch queue holds",
                         vpn, walks));
  end
  if (pf_prefetch_gets == 0) tb_error("no prefetch in the permission and fault test");

  // A prefetch walk that faults installs nothing, so a demand load of that
  // page walks again and takes the fault itself
  begin
    longint unsigned vpn = fault_va >> 12;
    int walks_before = u_walker.page_walks.exists(vpn) ? u_walker.page_walks[vpn] : 0;
    int walks_after;
    int load;
    if (walks_before == 0)
      tb_error($sformatf("page 0x%0h, whose walk faults, was never walked by a prefetch", vpn));
    load = u_core.push_load(SIZE_D, 0, fault_va);
    run_program();
    walks_after = u_walker.page_walks.exists(vpn) ? u_walker.page_walks[vpn] : 0;
    $display("pf_perm_fault: demand load of page 0x%0h after its prefetch walks: %0d walk(s), %s",
             vpn, walks_after - walks_before, u_core.prog[load].faulted ? "faulted" : "no fault");
    if (walks_after != walks_before + 1)
      tb_error($sformatf("demand load of page 0x%0h made %0d walks after the prefetch's faulting walk, expected 1",
                         vpn, walks_after - walks_before));
    if (!u_core.prog[load].faulted)
      tb_error($sformatf("demand load of page 0x%0h, whose walk faults, did not fault", vpn));
  end
endtask

// Translation off: prefetches never leave the page of the stream's last
// demand address, and nothing is fetched past the ends of a buffer
task automatic test_pf_xlate_off();
  longint strides[3] = '{64, 192, -64};
  longint unsigned lo[3], hi[3];
  pf_setup(0);
  for (int k = 0; k < 3; k++) begin
    longint unsigned buffer = PF_OTHER_PA + PF_REGION * longint'(k);
    int count = int'(4 * KIB4 / pf_abs(strides[k]));
    longint unsigned first = strides[k] > 0 ? buffer : buffer + 4 * KIB4 - 64;
    int s = pf_add_stream(first + 8, strides[k], count, k);
    lo[k] = buffer;
    hi[k] = buffer + 4 * KIB4;
    pf_allow_stream(s);
  end
  pf_allow_filler();
  for (int s = 0; s < 3; s++) begin
    pf_push_streams(s, s, 0, pf_streams[s].count);
    run_program();
  end
  pf_finish_streams();
  foreach (pf_gets[k]) begin
    bit in_buffer = pf_gets[k].line >= (pf_filler_base >> 6) - 64 && pf_gets[k].line < (pf_filler_base >> 6) + 64;
    for (int s = 0; s < 3; s++) in_buffer |= pf_gets[k].line >= lo[s] >> 6 && pf_gets[k].line < hi[s] >> 6;
    if (!in_buffer)
      tb_error($sformatf("GetS (%s) in cycle %0d for line 0x%0h outside every buffer",
                         pf_gets[k].prefetch ? "prefetch" : "demand", pf_gets[k].sent,
                         pf_gets[k].line));
    if (pf_gets[k].prefetch) begin
      bit page_seen = 0;
      foreach (pf_loads[i]) begin
        int p = pf_loads[i].prog;
        if (u_core.prog[p].issue_cycle < pf_gets[k].sent &&
            pf_loads[i].line >> 6 == pf_gets[k].line >> 6)
          page_seen = 1;
      end
      if (!page_seen)
        tb_error($sformatf(
                 "prefetch GetS in cycle %0d for line 0x%0h, in a page no stream load had reached",
                 pf_gets[k].sent, pf_gets[k].line));
    end
  end
  if (pf_prefetch_gets == 0) tb_error("no prefetch with translation off");
endtask

// Probes in flight when the enable falls: no prefetch GetS once the fall has
// had PF_GRACE cycles, and prefetching again after it rises
task automatic test_pf_toggle();
  int s;
  longint unsigned fell;
  pf_setup(1);
  s = pf_add_stream(PF_STREAM_VA + PF_REGION / 2, 192, 1200, 0);
  pf_map_stream(s);
  pf_allow_stream(s);
  pf_allow_filler();
  pf_push_streams(s, s, 0, pf_streams[s].count);
  run_program_start();
  for (int round = 0; round < 12; round++) begin
    int fills_before;
    cycles(rand_range(200, 600));
    @(negedge clk);
    pf_enable = 0;
    fell = now;
    fills_before = pf_prefetch_gets;
    cycles(round % 3 == 0 ? rand_range(1, 3) : rand_range(20, 120));
    foreach (pf_gets[k]) begin
      if (pf_gets[k].prefetch && pf_gets[k].sent > fell + PF_GRACE)
        tb_error($sformatf("prefetch GetS in cycle %0d, the enable fell in cycle %0d",
                           pf_gets[k].sent, fell));
    end
    if (pf_prefetch_gets != fills_before)
      u_core.u_cover.sample_pf_enable_fell();
    @(negedge clk);
    pf_enable = 1;
  end
  begin
    longint unsigned rose = now;
    run_program();
    pf_finish_streams();
    if (pf_last_prefetch <= rose) tb_error("no prefetch after the enable rose for the last time");
  end
endtask

// A mode change with probes in flight: an ASID change that maps the stream's
// pages elsewhere, then an invalidation of all entries. No request for the
// old stream follows the change, and nothing is fetched from the new space
// at the old stream's addresses.
task automatic test_pf_asid();
  int a, b, c;
  longint unsigned changed;
  longint unsigned new_pa = PF_OTHER_PA;
  pf_setup(1);
  u_l2.latency_min = 150;
  u_l2.latency_max = 150;
  a = pf_add_stream(PF_STREAM_VA + PF_REGION / 2, 192, 300, 0);
  pf_map_stream(a);
  pf_map_stream(a, PTE_RW, PF_ASID_NEW, new_pa);
  map_page(PF_FILLER_VA, PF_FILLER_PA, PAGE_4K, PTE_RW);
  sp_model_pt_map(PF_ASID_NEW, PF_FILLER_VA, PF_FILLER_PA, int'(PAGE_4K), PTE_RW);
  b = pf_add_stream(PF_STREAM_VA + PF_REGION + PF_REGION / 2, 64, 300, 1);
  pf_map_stream(b, PTE_RW, PF_ASID_NEW);
  c = pf_add_stream(PF_STREAM_VA + 2 * PF_REGION + PF_REGION / 2, 64, 300, 2);
  pf_map_stream(c, PTE_RW, PF_ASID_NEW);
  pf_allow_filler();

  // Stream a, then the change as soon as no load is in flight
  pf_push_streams(a, a, 0, pf_streams[a].count);
  run_program();
  if (pf_prefetch_gets == 0) tb_error("no prefetch for the stream before the ASID change");
  while (lq_free != LQ_IDX_W'(LQ_ENTRIES) || sq_free != (SQ_IDX_W + 1)'(SQ_ENTRIES)) cycles(1);
  @(negedge clk);
  xlate.asid = ASID_W'(PF_ASID_NEW);
  changed = now;
  if (u_l2.idle()) tb_note("no request open at the ASID change");
  else u_core.u_cover.sample_pf_mode_change();

  // Stream b in the new space, then an invalidation with its probes in flight
  pf_push_streams(b, b, 0, pf_streams[b].count);
  run_program();
  begin
    longint unsigned invalidated;
    int k_first;
    while (lq_free != LQ_IDX_W'(LQ_ENTRIES)) cycles(1);
    tlbi(TLBI_ALL, 0, 0);
    invalidated = now;
    k_first = pf_gets.size();
    pf_push_streams(c, c, 0, pf_streams[c].count);
    run_program();
    drain();
    foreach (pf_gets[k]) begin
      bit old_b = pf_gets[k].line >= pf_pa(b, pf_stream_va(b, 0)) >> 6 &&
          pf_gets[k].line <= (pf_pa(b, pf_stream_va(b, 299)) >> 6) + PF_DEPTH;
      if (pf_gets[k].prefetch && old_b && pf_gets[k].sent > invalidated + PF_GRACE)
        tb_error($sformatf(
                 "prefetch GetS in cycle %0d for line 0x%0h of the stream before the invalidation in cycle %0d",
                 pf_gets[k].sent, pf_gets[k].line, invalidated));
    end
  end

  // Stream a's addresses in the new space were never loaded
  foreach (pf_gets[k]) begin
    longint unsigned lo = (new_pa + (pf_stream_va(a, 0) - pf_streams[a].va_base)) >> 6;
    longint unsigned hi = (new_pa + (pf_stream_va(a, 299) - pf_streams[a].va_base)) >> 6;
    bit old_a = pf_gets[k].line >= pf_pa(a, pf_stream_va(a, 0)) >> 6 &&
        pf_gets[k].line <= (pf_pa(a, pf_stream_va(a, 299)) >> 6) + 3 * PF_DEPTH;
    if (pf_gets[k].line >= lo && pf_gets[k].line <= hi + 3 * PF_DEPTH)
      tb_error($sformatf(
               "GetS in cycle %0d for line 0x%0h: the old stream's address translated in the new address space",
               pf_gets[k].sent, pf_gets[k].line));
    if (pf_gets[k].prefetch && old_a && pf_gets[k].sent > changed + PF_GRACE)
      tb_error($sformatf("prefetch GetS in cycle %0d for line 0x%0h of the old stream, the ASID changed in cycle %0d",
                         pf_gets[k].sent, pf_gets[k].line, changed));
  end
  begin
    longint unsigned vpn;
    if (u_walker.page_walks.first(vpn)) begin
      do begin
        if (vpn >= pf_stream_va(a, 0) >> 12 && vpn <= (pf_stream_va(a, 299) >> 12) + 1 &&
            u_walker.page_walks[vpn] > 1)
          tb_error($sformatf("page 0x%0h of the old stream walked again after the ASID change", vpn));
      end while (u_walker.page_walks.next(vpn));
    end
  end
  pf_check_legal_all(a, b, c);
endtask

function automatic void pf_check_legal_all(int a, int b, int c);
  pf_allow_stream(a);
  pf_allow_stream(b);
  pf_allow_stream(c);
  pf_check_legal();
endfunction

// Prefetches hold their budget while a demand burst comes: the burst gets
// every other fill buffer but the last, which loads leave to the drain and
// the atomics unit, and no prefetch allocates past the budget or below
// PF_FB_FREE free buffers
task automatic test_pf_budget();
  int expected_prefetch = int'(PF_FB_MAX);
  int expected_demand = int'(FILL_BUFFERS) - 1 - expected_prefetch;
  pf_setup(0);
  pf_check_demand = 1;
  for (int phase = 0; phase < 3; phase++) begin
    longint unsigned stream_pa = PF_OTHER_PA + PF_REGION * longint'(phase);
    longint unsigned burst_pa = PF_OTHER_PA + 64'h80_0000 + PF_REGION * longint'(phase);
    longint unsigned pc = PF_STREAM_PC + 64'h40 * longint'(phase);
    int burst = phase == 0 ? 2 * FILL_BUFFERS : FILL_BUFFERS - int'(PF_FB_FREE) - phase;
    int prefetches0;
    longint unsigned burst_start;
    u_l2.hold_all = 1;

    // Phase 0: the stream first, then the burst. Phases 1 and 2: a burst that
    // leaves PF_FB_FREE or one more buffer free, then the stream.
    if (phase != 0) begin
      for (int i = 0; i < burst; i++)
        void'(u_core.push_load(SIZE_D, 0, burst_pa + 64'h1040 * longint'(i)));
      run_program_start();
      while (pf_open_demand < burst) begin
        cycles(1);
        if (errors != 0) finish(0);
      end
    end
    prefetches0 = pf_prefetch_gets;
    for (int k = 0; k < 6; k++) void'(u_core.push_paced_load(SIZE_D, stream_pa + 8 * longint'(k), pc));
    run_program_start();
    cycles(300);
    $display("pf_budget phase %0d: %0d prefetch and %0d demand GetS open", phase, pf_open_prefetch,
             pf_open_demand);
    case (phase)
      0: if (pf_open_prefetch != expected_prefetch)
        tb_error($sformatf("%0d prefetch fills open, the budget is %0d", pf_open_prefetch, PF_FB_MAX));
      1: if (pf_prefetch_gets != prefetches0)
        tb_error($sformatf("%0d prefetch fills with only %0d buffers free", pf_prefetch_gets - prefetches0,
                           FILL_BUFFERS - pf_open_demand - pf_open_prefetch + pf_prefetch_gets - prefetches0));
      default: begin
        if (pf_prefetch_gets - prefetches0 != 1)
          tb_error($sformatf("%0d prefetch fills with %0d buffers free before them, one was allowed",
                             pf_prefetch_gets - prefetches0, int'(PF_FB_FREE) + 1));
        else pf_budget_last_free(burst);
      end
    endcase
    if (phase == 0) begin
      prefetches0 = pf_prefetch_gets;
      burst_start = now;
      for (int i = 0; i < burst; i++)
        void'(u_core.push_load(SIZE_D, 0, burst_pa + 64'h1040 * longint'(i)));
      cycles(400);
      $display("pf_budget burst: %0d demand GetS open, %0d prefetch", pf_open_demand, pf_open_prefetch);
      if (pf_open_demand != expected_demand)
        tb_error($sformatf("demand loads hold %0d fill buffers with %0d held by prefetches of %0d, not %0d with one left free",
                           pf_open_demand, pf_open_prefetch, FILL_BUFFERS, expected_demand));
      if (pf_prefetch_gets != prefetches0)
        tb_error("a prefetch allocated during the demand burst with its budget spent");
      u_core.u_cover.sample_pf_burst();
    end
    u_l2.hold_all = 0;
    run_program();
    drain();
  end
  if (pf_max_open_prefetch > int'(PF_FB_MAX))
    tb_error($sformatf("%0d prefetch fills open at once, the budget is %0d", pf_max_open_prefetch,
                       PF_FB_MAX));
endtask

// The one prefetch of phase 2 must have found exactly PF_FB_FREE + 1 buffers
// free, with the burst and the stream's own line holding the others. Every
// demand load then had its buffer, so the head load was not waiting for one
// and only PF_FB_FREE must stay free. On the min build that is a prefetch
// taking one of the last two buffers.
function automatic void pf_budget_last_free(int burst);
  int taken = -1;
  int demand, prefetch;
  for (int i = 0; i < FB_MAX; i++) begin
    if (pf_gets_open[i] >= 0 && pf_gets[pf_gets_open[i]].prefetch) taken = pf_gets_open[i];
  end
  if (taken < 0) begin
    tb_error("the prefetch of phase 2 has no open GetS");
    return;
  end
  demand = pf_open_before(0, pf_gets[taken].sent);
  prefetch = pf_open_before(1, pf_gets[taken].sent) - 1;
  $display("pf_budget phase 2: prefetch GetS in cycle %0d with %0d demand and %0d prefetch fills open before it",
           pf_gets[taken].sent, demand, prefetch);
  if (demand != burst + 1 || int'(FILL_BUFFERS) - demand - prefetch != int'(PF_FB_FREE) + 1)
    tb_error($sformatf("the prefetch of phase 2 found %0d buffers free and %0d demand fills open, not %0d and %0d, so the case was not reached",
                       int'(FILL_BUFFERS) - demand - prefetch, demand, int'(PF_FB_FREE) + 1, burst + 1));
endfunction

// Line-crossing loads, some across pages, among streams that keep the
// prefetch queue full behind a slow L2
task automatic test_pf_split();
  pf_setup(1);
  pf_check_demand = 0;
  busy_core();
  u_core.flush_per_mille = 2;
  u_l2.latency_min = 80;
  u_l2.latency_max = 200;
  for (int k = 0; k < int'(PF_QUEUE) + 2; k++) begin
    int s = pf_add_stream(PF_STREAM_VA + PF_REGION * longint'(k) + PF_REGION / 2,
                          k % 2 == 0 ? 64 : 192, 150, k);
    pf_map_stream(s);
  end
  for (int k = 0; k < 150; k++) begin
    for (int s = 0; s < pf_streams.size(); s++) begin
      longint unsigned va = pf_stream_va(s, k);
      int p = u_core.push_load(SIZE_D, 0, va);
      u_core.prog[p].pc = longint'(pf_streams[s].pc);
      if (chance(30)) begin
        // A crossing load a little ahead of the stream, at a line or a page end
        longint unsigned x = chance(30) ? ((va + KIB4) & ~(KIB4 - 1)) - longint'(rand_range(1, 7)) :
            ((va + 64 * longint'(rand_range(2, 6))) | 64'h3f) - longint'(rand_range(0, 6));
        void'(u_core.push_load(mem_size_e'(rand_range(1, 3)), chance(50), x));
      end
      if (chance(10)) void'(u_core.push_store(random_size(), va + 64 * longint'(rand_range(1, 4)),
                                              random_data()));
    end
  end
  run_program();
  drain();
  $display("pf_split: %0d prefetch fills, %0d demand GetS", pf_prefetch_gets, pf_demand_gets);
  if (pf_prefetch_gets == 0) tb_error("no prefetch among the crossing loads");
endtask

// A reset in mid-stream, a load dispatched in the first cycle after it, and
// no prefetch until the stream has trained again
task automatic test_pf_reset();
  int s;
  pf_setup(1);
  pf_check_demand = 0;
  s = pf_add_stream(PF_STREAM_VA + PF_REGION / 2, 64, 1500, 0);
  pf_map_stream(s);
  pf_allow_stream(s);
  pf_allow_filler();
  pf_push_streams(s, s, 0, pf_streams[s].count);
  run_program_start();
  for (int r = 0; r < 3; r++) begin
    longint unsigned released;
    int open_prefetch;
    cycles(rand_range(1500, 3000));
    open_prefetch = pf_open_prefetch;
    reset_lsu(rand_range(1, 4));
    resync_after_reset();
    wait (!rst_status);
    released = now;
    if (open_prefetch != 0) u_core.u_cover.sample_pf_reset();
    u_core.first_dispatch = 0;
    cycles(400);
    if (u_core.first_dispatch != released)
      tb_error($sformatf("reset %0d: first dispatch in cycle %0d, the LSU left reset in cycle %0d",
                         r, u_core.first_dispatch, released));
    pf_check_after_reset(s, released, r);
  end
  run_program();
  pf_finish_streams();
endtask

// The first prefetch GetS after a reset comes only after three loads of the
// stream have passed load stage 3, and it does come
function automatic void pf_check_after_reset(int s, longint unsigned released, int r);
  longint unsigned third = 0;
  longint unsigned first_prefetch = 0;
  int trained = 0;
  for (int p = 0; p < u_core.prog.size(); p++) begin
    if (u_core.prog[p].pace == -1 || u_core.prog[p].issue_cycle <= released) continue;
    if (!u_core.prog[p].retired) continue;
    trained++;
    if (trained == 3) third = u_core.prog[p].issue_cycle;
  end
  foreach (pf_gets[k]) begin
    if (pf_gets[k].prefetch && pf_gets[k].sent > released) begin
      first_prefetch = pf_gets[k].sent;
      break;
    end
  end
  $display("reset %0d: left reset in cycle %0d, third stream load issued in cycle %0d, first prefetch GetS in cycle %0d",
           r, released, third, first_prefetch);
  if (first_prefetch == 0) tb_error($sformatf("reset %0d: no prefetch after the reset", r));
  else if (third == 0 || first_prefetch <= third + 3)
    tb_error($sformatf(
             "reset %0d: prefetch GetS in cycle %0d before the third stream load after reset had passed stage 3",
             r, first_prefetch));
endfunction

// The random mix of every micro-op kind, with flushes and faults, around
// three streams whose lines other ops also store to. The model checks every
// load, so a prefetch that changed a value or lost a store would show.
task automatic test_pf_mix();
  longint strides[3] = '{8, 64, -192};
  busy_core();
  sp_model_resv_strict(0, 0);
  space_paged(2);
  set_xlate(1, TEST_ASID, PRIV_S, 1, 0);
  pf_translate = 1;
  for (int k = 0; k < 3; k++) begin
    int s = pf_add_stream(PF_STREAM_VA + PF_REGION * longint'(k) + PF_REGION / 2, strides[k], 400, k);
    pf_map_stream(s);
  end
  for (int k = 0; k < 400; k++) begin
    for (int s = 0; s < 3; s++) begin
      longint unsigned va = pf_stream_va(s, k);
      int p = u_core.push_load(SIZE_D, 0, va);
      u_core.prog[p].pc = longint'(pf_streams[s].pc);
      u_core.prog[p].offset = '0;
      if (chance(8))
        void'(u_core.push_store(random_size(), pf_stream_va(s, k + rand_range(1, 12)), random_data()));
    end
    gen_program(3, 35, 15);
  end
  run_program();
  drain();
  $display("pf_mix: %0d prefetch fills, %0d demand GetS, %0d o_pf_use pulses, %0d traps",
           pf_prefetch_gets, pf_demand_gets, pf_use_count, u_core.traps);
  if (pf_prefetch_gets == 0) tb_error("no prefetch in the random mix");
endtask

//--------------------------------------------------------------------
// Event outputs against their definitions, one load at a time
//--------------------------------------------------------------------

// A pulse on pipe p belongs to the stream load of that pipe issued up to
// this many cycles before it. Loads of one pipe are further apart.
localparam int PF_USE_WINDOW = 12;

// Whether a program op has been issued on the load port
function automatic bit pf_issued(int p);
  if (u_core.prog[p].retired) return 1;
  for (age_t a = u_core.ret_age; a != u_core.next_age; a++) begin
    if (u_core.inst[a].valid && u_core.inst[a].prog == p) return u_core.inst[a].ld_issued;
  end
  return 0;
endfunction

// What o_pf_use must show for stream load i: 1 when it is the first demand
// load to write back after a prefetch GetS of its line, 0 when its line came
// from a demand GetS or another load used it first, and -1 (either) for the
// first load after a demand GetS when loose is set. Such a GetS may belong to
// a prefetch buffer that the load merged into before the GetS left, which
// clears the mark and still counts as a use.
function automatic int pf_use_expected(int i, bit loose);
  int p = pf_loads[i].prog;
  longint unsigned line = pf_loads[i].line;
  longint unsigned done = u_core.prog[p].done_cycle;
  int g = -1;
  if (!pf_line_gets.exists(line)) return 0;
  foreach (pf_line_gets[line][j]) begin
    int k = pf_line_gets[line][j];
    if (pf_gets[k].sent < done && (g < 0 || pf_gets[k].sent > pf_gets[g].sent)) g = k;
  end
  if (g < 0) return 0;
  foreach (pf_loads[j]) begin
    int q = pf_loads[j].prog;
    if (j == i || pf_loads[j].line != line) continue;
    if (u_core.prog[q].done_cycle > pf_gets[g].sent && u_core.prog[q].done_cycle < done) return 0;
  end
  if (pf_gets[g].prefetch) return 1;
  return loose ? -1 : 0;
endfunction

// Phase A: each pulse is matched to the load of its pipe issued up to
// PF_USE_WINDOW cycles before it, and each load must get exactly what its
// line's history asks for.
function automatic void pf_judge_uses_strict(longint unsigned from, longint unsigned to,
                                             int stream, output int must, output int seen);
  int got[int];
  must = 0;
  seen = 0;
  foreach (pf_pulses[k]) begin
    int match = -1;
    if (pf_pulses[k].cycle < from || pf_pulses[k].cycle > to) continue;
    foreach (pf_loads[i]) begin
      int p = pf_loads[i].prog;
      if (pf_loads[i].stream != stream || u_core.prog[p].pipe != pf_pulses[k].pipe) continue;
      if (u_core.prog[p].issue_cycle < pf_pulses[k].cycle &&
          pf_pulses[k].cycle <= u_core.prog[p].issue_cycle + PF_USE_WINDOW)
        match = i;
    end
    seen++;
    if (match < 0) begin
      tb_error($sformatf("o_pf_use[%0d] in cycle %0d with no stream load issued on that pipe in the %0d cycles before",
                         pf_pulses[k].pipe, pf_pulses[k].cycle, PF_USE_WINDOW));
      continue;
    end
    got[match] = got.exists(match) ? got[match] + 1 : 1;
  end
  foreach (pf_loads[i]) begin
    int p = pf_loads[i].prog;
    int want, have;
    if (pf_loads[i].stream != stream) continue;
    if (!u_core.prog[p].retired) begin
      tb_error($sformatf("stream %0d load %0d (op %0d) never retired", stream, pf_loads[i].index, p));
      continue;
    end
    want = pf_use_expected(i, 0);
    have = got.exists(i) ? got[i] : 0;
    must += want;
    if (have != want)
      tb_error($sformatf(
               "stream %0d load %0d of line 0x%0h on pipe %0d, issued in cycle %0d: %0d o_pf_use pulse(s), expected %0d",
               stream, pf_loads[i].index, pf_loads[i].line, u_core.prog[p].pipe,
               u_core.prog[p].issue_cycle, have, want));
  end
endfunction

// Phase B: loads wait on fills and may be replayed on either pipe, so the
// pulses are counted. They must cover every load that has to pulse, may add
// one for each load whose line came from a GetS without o_pf_fill, and each
// must come while a load of the stream is in flight. Returns the uses that
// merged into a prefetch in flight.
function automatic int pf_judge_uses_count(longint unsigned from, longint unsigned to,
                                           int stream, output int must, output int may,
                                           output int seen);
  int merges = 0;
  must = 0;
  may = 0;
  seen = 0;
  foreach (pf_pulses[k]) begin
    bit in_flight = 0;
    if (pf_pulses[k].cycle < from || pf_pulses[k].cycle > to) continue;
    seen++;
    foreach (pf_loads[i]) begin
      int p = pf_loads[i].prog;
      if (pf_loads[i].stream == stream && u_core.prog[p].issue_cycle < pf_pulses[k].cycle &&
          pf_pulses[k].cycle <= u_core.prog[p].done_cycle + 2)
        in_flight = 1;
    end
    if (!in_flight)
      tb_error($sformatf("o_pf_use[%0d] in cycle %0d with no stream load in flight",
                         pf_pulses[k].pipe, pf_pulses[k].cycle));
  end
  foreach (pf_loads[i]) begin
    int p = pf_loads[i].prog;
    int want;
    if (pf_loads[i].stream != stream) continue;
    if (!u_core.prog[p].retired) begin
      tb_error($sformatf("stream %0d load %0d (op %0d) never retired", stream, pf_loads[i].index, p));
      continue;
    end
    want = pf_use_expected(i, 1);
    must += int'(want == 1);
    may += int'(want < 0);
    if (want == 1) begin
      foreach (pf_line_gets[pf_loads[i].line][j]) begin
        pf_gets_t g = pf_gets[pf_line_gets[pf_loads[i].line][j]];
        if (g.prefetch && g.sent <= u_core.prog[p].done_cycle && g.data > u_core.prog[p].issue_cycle)
          merges++;
      end
    end
  end
  if (seen < must || seen > must + may)
    tb_error($sformatf("o_pf_use pulsed %0d times, %0d loads must pulse and %0d more may",
                       seen, must, may));
  return merges;
endfunction

// Phase A: a +32 stream paced far behind a fast L2, so that every prefetch
// has installed before its demand arrives. Some prefetched lines are taken
// back by SnpUnique and some shared by SnpShared before their first load.
// Phase B: a +64 stream whose loads catch the prefetches in flight behind a
// slow L2, so that most uses are merges. Loads are pinned to pipes in turn.
task automatic test_pf_events();
  localparam int LINES = 96;
  int a, b, must, may, seen, merges, fills_a, gets_a;
  longint unsigned snooped_unique[longint unsigned], snooped_shared[longint unsigned];
  longint unsigned a_start, a_end;
  pf_setup(0);
  u_core.pace_cycles = 80;

  // Phase A
  a = pf_add_stream(PF_OTHER_PA + 8, 32, 2 * LINES, 0);
  pf_allow_stream(a);
  pf_allow_filler();
  for (int k = 0; k < pf_streams[a].count; k++) begin
    pf_load_t ld;
    ld.va = pf_stream_va(a, k);
    ld.prog = u_core.push_paced_load(SIZE_D, ld.va, pf_streams[a].pc);
    u_core.prog[ld.prog].pipe = k % LD_PIPES;
    ld.stream = a;
    ld.index = k;
    ld.line = ld.va >> 6;
    pf_loads.push_back(ld);
  end
  a_start = now;
  run_program_start();
  while (!u_core.idle()) begin
    cycles(1);
    if (errors != 0) finish(0);

    // Every sixth line from the twelfth, once its prefetch has installed and
    // before its first load issues
    for (int line_index = 12; line_index < LINES; line_index += 6) begin
      longint unsigned line = pf_stream_va(a, 2 * line_index) >> 6;
      bit unique_snoop = (line_index / 6) % 2 == 0;
      bit ready = 0;
      if (snooped_unique.exists(line) || snooped_shared.exists(line)) continue;
      if (pf_issued(pf_loads[2 * line_index].prog)) continue;
      if (pf_line_gets.exists(line)) begin
        foreach (pf_line_gets[line][j]) begin
          pf_gets_t g = pf_gets[pf_line_gets[line][j]];
          if (g.prefetch && g.data != 0 && now > g.data + 20) ready = 1;
        end
      end
      if (ready && u_l2.home_snoop(0, unique_snoop ? L2_SNP_UNIQUE : L2_SNP_SHARED, line)) begin
        if (unique_snoop) snooped_unique[line] = now;
        else snooped_shared[line] = now;
      end
    end
  end
  drain();
  a_end = now;

  fills_a = pf_fill_count;
  gets_a = pf_prefetch_gets;
  foreach (pf_gets[k]) begin
    if (pf_gets[k].prefetch && pf_gets[k].load_waiting)
      tb_error($sformatf("o_pf_fill for the GetS of line 0x%0h in cycle %0d, which a demand load waited for",
                         pf_gets[k].line, pf_gets[k].sent));
  end
  pf_judge_uses_strict(a_start, a_end, a, must, seen);
  $display("pf_events phase A: %0d prefetch GetS, o_pf_fill %0d, o_pf_use %0d, %0d loads must pulse, %0d SnpUnique and %0d SnpShared before first use",
           gets_a, fills_a, seen, must, snooped_unique.size(), snooped_shared.size());
  if (must == 0) tb_error("phase A: no load used a prefetched line");
  if (snooped_unique.size() == 0 || snooped_shared.size() == 0)
    tb_error("phase A: no prefetched line was snooped before its first use");

  // A line taken back before its first use comes again by a demand GetS, and
  // a shared one stays and counts its use
  foreach (snooped_unique[line]) begin
    bit again = 0;
    foreach (pf_line_gets[line][j]) begin
      pf_gets_t g = pf_gets[pf_line_gets[line][j]];
      if (!g.prefetch && g.sent > snooped_unique[line]) again = 1;
    end
    if (!again) tb_error($sformatf("line 0x%0h, taken back by SnpUnique before its first load, was not fetched again", line));
  end
  foreach (snooped_shared[line]) begin
    foreach (pf_loads[i]) begin
      if (pf_loads[i].line == line && pf_loads[i].index % 2 == 0 && pf_use_expected(i, 0) != 1)
        tb_error($sformatf("line 0x%0h, shared by SnpShared before its first load, lost its prefetch", line));
    end
  end

  // Phase B: the L2 answers half a load later than the prefetch depth, so
  // that demand loads reach lines whose prefetch still waits for data. On
  // the min and max builds the fill buffers cannot hold that many lines, and
  // prefetches then wait for free buffers.
  u_core.pace_cycles = LD_PIPES == 2 ? 8 : 16;
  u_l2.fixed_latency(u_core.pace_cycles * int'(PF_DEPTH) + u_core.pace_cycles / 2);
  b = pf_add_stream(PF_OTHER_PA + PF_REGION + 8, 64, LINES, 1);
  pf_allow_stream(b);
  for (int k = 0; k < pf_streams[b].count; k++) begin
    pf_load_t ld;
    ld.va = pf_stream_va(b, k);
    ld.prog = u_core.push_paced_load(SIZE_D, ld.va, pf_streams[b].pc);
    u_core.prog[ld.prog].pipe = k % LD_PIPES;
    ld.stream = b;
    ld.index = k;
    ld.line = ld.va >> 6;
    pf_loads.push_back(ld);
  end
  run_program();
  drain();
  merges = pf_judge_uses_count(a_end, now, b, must, may, seen);
  $display("pf_events phase B: L2 latency %0d, %0d prefetch GetS, o_pf_use %0d, %0d loads must pulse and %0d may, %0d uses merged into a prefetch in flight",
           u_l2.latency_min, pf_prefetch_gets - gets_a, seen, must, may, merges);
  // Merges are held only where the fill buffers can hold more lines than the
  // prefetch depth with PF_FB_FREE of them left over, which the min and max
  // builds cannot
  if (int'(PF_DEPTH) + 1 <= FILL_BUFFERS - int'(PF_FB_FREE) - 1) begin
    if (merges == 0) tb_error("phase B: no load merged into a prefetch in flight");
  end else begin
    $display("pf_events phase B: merges not required with %0d fill buffers and a depth of %0d",
             FILL_BUFFERS, PF_DEPTH);
  end
  pf_check_legal();
  if (u_core.traps != 0) tb_error($sformatf("%0d loads took a fault", u_core.traps));
endtask

//--------------------------------------------------------------------
// The enable falling just after a stream load issues
//--------------------------------------------------------------------

// The fall comes 0 to 15 cycles after a load of a +192 stream over pages the
// TLB does not hold, so that probes and their walks are in the pipes. Once
// the fall has had PF_GRACE cycles, and until the enable rises, neither a
// prefetch GetS nor a walk of a page that no issued load waits for may leave.
task automatic test_pf_toggle_walk();
  int s;
  int rounds = 0;
  int rounds_in_flight = 0;
  int prefetch_walks = 0;
  pf_setup(1);
  s = pf_add_stream(PF_STREAM_VA + PF_REGION / 2, 192, 1200, 0);
  pf_map_stream(s);
  pf_allow_stream(s);
  pf_allow_filler();
  pf_push_streams(s, s, 0, pf_streams[s].count);
  run_program_start();
  for (int round = 0; round < 32; round++) begin
    longint unsigned fell, rose, last_paced;
    int gets_before = pf_gets.size();
    int walks_before;
    bit in_flight = 0;
    cycles(rand_range(100, 300));
    last_paced = u_core.paced_last;
    while (u_core.paced_last == last_paced && !u_core.idle()) cycles(1);
    if (u_core.idle()) break;
    if (round % 16 != 0) cycles(round % 16);
    @(negedge clk);
    pf_enable = 0;
    fell = now;
    walks_before = pf_walks.size();
    cycles(round % 4 == 0 ? rand_range(1, 3) : rand_range(20, 120));
    @(negedge clk);
    pf_enable = 1;
    rose = now;
    for (int k = gets_before; k < pf_gets.size(); k++) begin
      if (!pf_gets[k].prefetch || pf_gets[k].sent < fell || pf_gets[k].sent >= rose) continue;
      if (pf_gets[k].sent <= fell + PF_GRACE) in_flight = 1;
      else
        tb_error($sformatf("prefetch GetS in cycle %0d, the enable fell in cycle %0d and rose in cycle %0d",
                           pf_gets[k].sent, fell, rose));
    end
    for (int k = walks_before; k < pf_walks.size(); k++) begin
      if (pf_walks[k].demand || pf_walks[k].cycle >= rose) continue;
      if (pf_walks[k].cycle <= fell + PF_GRACE) in_flight = 1;
      else
        tb_error($sformatf("walk of page 0x%0h in cycle %0d, which no issued load waits for, the enable fell in cycle %0d and rose in cycle %0d",
                           pf_walks[k].vpn, pf_walks[k].cycle, fell, rose));
    end
    rounds++;
    rounds_in_flight += int'(in_flight);
  end
  begin
    longint unsigned last_rise = now;
    run_program();
    pf_finish_streams();
    foreach (pf_walks[k]) prefetch_walks += int'(!pf_walks[k].demand);
    $display("pf_toggle_walk: %0d of %0d falls with a prefetch GetS or walk within %0d cycles, %0d walks no load waited for, %0d prefetch GetS",
             rounds_in_flight, rounds, PF_GRACE, prefetch_walks, pf_prefetch_gets);
    if (rounds < 12) tb_error($sformatf("the stream ended after %0d falls of the enable", rounds));
    if (prefetch_walks == 0) tb_error("no walk opened by a probe");
    if (rounds_in_flight == 0) tb_error("no fall of the enable met a probe in flight");
    if (pf_last_prefetch <= last_rise) tb_error("no prefetch after the enable rose for the last time");
  end
endtask

//--------------------------------------------------------------------
// Stops at a page without read permission and a faulting walk
//--------------------------------------------------------------------

// Stream a ends on the last line before three pages without read permission,
// and stream b on the last line before a 2 MiB region whose walks fault, so
// both frontiers run into them. A third stream from another PC follows and
// is held to the stream target: the probes that ended there must not hold
// the queue. Each stop must have been reached, which only a probe's walk of
// the page shows, since no load touches those pages.
task automatic test_pf_stop_resume();
  int a, b, c, served, total;
  longint unsigned no_read_va, no_read_pa, fault_va;
  pf_setup(1);
  no_read_va = PF_STREAM_VA + PF_REGION / 2 + 4 * KIB4;
  fault_va = PF_STREAM_VA + PF_REGION + 64'h20_0000;
  a = pf_add_stream(no_read_va - 100 * 64 + 8, 64, 100, 0);
  b = pf_add_stream(fault_va - 100 * 64 + 8, 64, 100, 1);
  c = pf_add_stream(PF_STREAM_VA + 2 * PF_REGION + PF_REGION / 2 + 64'h18, 64, 400, 2);
  pf_map_stream(a);
  pf_map_stream(b);
  pf_map_stream(c);
  no_read_pa = pf_pa(a, no_read_va);
  for (int k = 0; k < 3; k++)
    sp_model_pt_map(TEST_ASID, no_read_va + KIB4 * longint'(k), no_read_pa + KIB4 * longint'(k),
                    int'(PAGE_4K), PTE_V | PTE_X | PTE_A);
  sp_model_pt_bad(TEST_ASID, fault_va, 1);
  pf_allow_stream(a);
  pf_allow_stream(b);
  pf_allow_stream(c);
  pf_allow_filler();
  pf_push_streams(a, a, 0, pf_streams[a].count);
  pf_push_streams(b, b, 0, pf_streams[b].count);
  pf_push_streams(c, c, 0, pf_streams[c].count);
  run_program();
  pf_finish_streams();

  foreach (pf_gets[k]) begin
    if (pf_gets[k].line >= no_read_pa >> 6 && pf_gets[k].line < (no_read_pa + 3 * KIB4) >> 6)
      tb_error($sformatf("GetS in cycle %0d for line 0x%0h of a page without read permission",
                         pf_gets[k].sent, pf_gets[k].line));
  end
  begin
    int no_read_walks = u_walker.page_walks.exists(no_read_va >> 12) ? u_walker.page_walks[no_read_va >> 12] : 0;
    int fault_walks = u_walker.page_walks.exists(fault_va >> 12) ? u_walker.page_walks[fault_va >> 12] : 0;
    $display("pf_stop_resume: page without read permission walked %0d times, faulting page %0d times",
             no_read_walks, fault_walks);
    if (no_read_walks == 0) tb_error("no probe reached the page without read permission");
    if (fault_walks == 0) tb_error("no probe reached the region whose walks fault");
    if (fault_walks > int'(PF_QUEUE))
      tb_error($sformatf("the faulting page was walked %0d times, more than the prefetch queue holds",
                         fault_walks));
  end
  pf_count_served(c, PF_SKIP, pf_streams[c].count, served, total);
  pf_target("pf_stream_after_stops", served, total);
endtask

//--------------------------------------------------------------------
// More streams than entries, one group after another
//--------------------------------------------------------------------

// PF_ENTRIES streams take every entry, then four streams from new PCs take
// the entries allocated longest ago. Every stream of the first group must be
// prefetched, and each new one is held to the stream target.
task automatic test_pf_streams_rotate();
  int first = int'(PF_ENTRIES);
  int worst = 101;
  int fetched[int];
  pf_setup(1);
  for (int k = 0; k < first + 4; k++) begin
    // Starts sixteen lines apart, so that the streams meet in no L1 set. The
    // PCs share one 16 KiB block with the fillers' and differ from them and
    // from each other below it, because with the default PCs stream 28 lost
    // its entry on the max build, which a PC hash that folds the upper bits
    // onto the lower would explain.
    int s = pf_add_stream(PF_STREAM_VA + PF_REGION * longint'(k) + PF_REGION / 2 + 64'h400 * longint'(k) +
                          64'h18, 64, k < first ? 60 : 200, k,
                          PF_FILLER_PC + 64'h400 + 64'h40 * longint'(k));
    pf_map_stream(s);
    pf_allow_stream(s);
  end
  pf_allow_filler();
  pf_push_streams(0, first - 1, 0, 60, 3);
  pf_push_streams(first, first + 3, 0, 200, 3);
  run_program();
  pf_finish_streams();
  foreach (pf_gets[k]) begin
    if (!pf_gets[k].prefetch) continue;
    for (int s = 0; s < first + 4; s++) begin
      longint unsigned base = pf_streams[s].pa_base >> 6;
      if (pf_gets[k].line >= base && pf_gets[k].line < base + (PF_REGION >> 6))
        fetched[s] = fetched.exists(s) ? fetched[s] + 1 : 1;
    end
  end
  for (int s = 0; s < first + 4; s++) begin
    int served, total;
    int count = fetched.exists(s) ? fetched[s] : 0;
    pf_count_served(s, PF_SKIP, pf_streams[s].count, served, total);
    $display("stream %0d (%s group): %0d prefetch GetS, %s", s, s < first ? "first" : "second",
             count, pf_figure(served, total));
    if (count == 0) tb_error($sformatf("stream %0d was never prefetched", s));
    if (s >= first && total != 0 && 100 * served / total < worst) worst = 100 * served / total;
  end
  if (pf_large_or_small())
    report_target("pf_streams_after_rotation", $sformatf("worst_new_stream_served=%0d%% required>=%0d%%",
                  worst, PF_SERVED_PERCENT), worst >= PF_SERVED_PERCENT);
  else $display("TARGET pf_streams_after_rotation worst_new_stream_served=%0d%% reported", worst);
endtask
