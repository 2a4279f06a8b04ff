// Data TLB: 48 fully associative entries in flops with 4 KiB, 2 MiB and 1 GiB
// pages, looked up by every load pipe and the store-address pipe in the same
// cycle. A miss allocates one of four walk slots, merged by VPN and ASID, and
// the walker response is registered, then installs the translation and frees
// the slot in the next cycle. An invalidation marks every walk already sent as
// stale, so its answer is dropped and its waiters walk again. Each port is told
// how many free slots it must leave to store halves that wait for one. A
// prefetch probe opens a walk only while two slots are free, and a walk that
// only probes wait on installs nothing when it faults.
module sp_dtlb
  import sp_lsu_pkg::*;
#(
    parameter int unsigned PORTS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input xlate_ctrl_t i_xlate,

    // Lookup
    input  tlb_req_t [    PORTS-1:0] i_req,
    output tlb_rsp_t [    PORTS-1:0] o_rsp,
    output logic     [PTW_SLOTS-1:0] o_miss_busy,
    output walk_end_t                o_walk_end,

    // Free walk slots that a new walk of each port must leave
    input logic [PORTS-1:0][PTW_ID_W:0] i_walk_keep,

    // Invalidation
    input  logic                    i_tlbi_valid,
    output logic                    o_tlbi_ready,
    input  tlbi_kind_e              i_tlbi_kind,
    input  logic       [ASID_W-1:0] i_tlbi_asid,
    // verilator lint_off UNUSEDSIGNAL
    // Invalidation is by page, the page offset is ignored
    input  va_t                     i_tlbi_va,
    // verilator lint_on UNUSEDSIGNAL

    // Walker
    output logic                   o_ptw_req_valid,
    input  logic                   i_ptw_req_ready,
    output ptw_id_t                o_ptw_req_id,
    output logic       [VPN_W-1:0] o_ptw_req_vpn,
    input  logic                   i_ptw_rsp_valid,
    output logic                   o_ptw_rsp_ready,
    input  ptw_id_t                i_ptw_rsp_id,
    input  logic       [PPN_W-1:0] i_ptw_rsp_ppn,
    input  page_size_e             i_ptw_rsp_size,
    input  pte_perm_t              i_ptw_rsp_perm,
    input  logic                   i_ptw_rsp_fault
);

  localparam int unsigned LEVEL_W = 9;
  localparam int unsigned ENTRY_W = $clog2(TLB_ENTRIES);

  typedef logic [VPN_W-1:0] vpn_t;
  typedef logic [TLB_ENTRIES-1:0] entry_vec_t;

  typedef struct packed {
    vpn_t              vpn;
    logic [ASID_W-1:0] asid;
    logic              global_page;
    page_size_e        size;
    logic [PPN_W-1:0]  ppn;
    pte_perm_t         perm;
    logic              access_fault;
  } tlb_entry_t;

  // Does a page of the given size hold this VPN
  function automatic logic page_match(vpn_t page, page_size_e size, vpn_t vpn);
    logic upper;
    logic middle;
    logic lower;
    upper  = page[VPN_W-1:2*LEVEL_W] == vpn[VPN_W-1:2*LEVEL_W];
    middle = page[2*LEVEL_W-1:LEVEL_W] == vpn[2*LEVEL_W-1:LEVEL_W];
    lower  = page[LEVEL_W-1:0] == vpn[LEVEL_W-1:0];
    return upper && (size == PAGE_1G || (middle && (size == PAGE_2M || lower)));
  endfunction

  entry_vec_t valid_r;
  entry_vec_t valid_nxt;
  tlb_entry_t entry_r[TLB_ENTRIES];
  tlb_entry_t entry_nxt[TLB_ENTRIES];

  logic ready_r;
  logic ready_nxt;
  logic translate;
  logic tlbi_take;
  logic rsp_take;

  // Readies rise in the second cycle after reset
  assign ready_nxt = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  assign o_tlbi_ready = ready_r;
  assign o_ptw_rsp_ready = ready_r;
  assign tlbi_take = i_tlbi_valid && o_tlbi_ready;
  assign rsp_take = i_ptw_rsp_valid && o_ptw_rsp_ready;
  assign translate = i_xlate.en && i_xlate.priv != PRIV_M;

  //--------------------------------------------------------------------
  // Lookup ports
  //--------------------------------------------------------------------

  logic [PORTS-1:0] port_miss;
  vpn_t [PORTS-1:0] port_vpn;
  logic [PORTS-1:0] port_full;
  ptw_id_t [PORTS-1:0] port_slot;
  logic [PORTS-1:0][PTW_ID_W:0] port_keep;

  // A probe leaves at least one slot free for demand walks
  for (genvar k = 0; k < PORTS; k++) begin : g_keep
    assign port_keep[k] = (i_req[k].probe && i_walk_keep[k] == '0) ? (PTW_ID_W + 1)'(1) :
        i_walk_keep[k];
  end

  for (genvar k = 0; k < PORTS; k++) begin : g_port
    vpn_t vpn;
    entry_vec_t match;
    tlb_entry_t hit;
    logic [PPN_W-1:0] ppn;
    logic read_ok;
    logic user_fault;
    logic page_fault;
    logic fault;
    cause_e cause;

    assign vpn = i_req[k].va[VA_W-1:PAGE_OFF_W];

    always_comb begin
      for (int unsigned e = 0; e < TLB_ENTRIES; e++) begin
        match[e] = valid_r[e] && page_match(entry_r[e].vpn, entry_r[e].size, vpn) &&
            (entry_r[e].global_page || entry_r[e].asid == i_xlate.asid);
      end
    end

    // Software keeps one translation per page and the installer merges a
    // repeated walk into its old entry, so an OR mux is enough here
    always_comb begin
      hit = '0;
      for (int unsigned e = 0; e < TLB_ENTRIES; e++) begin
        hit = hit | (match[e] ? entry_r[e] : '0);
      end
    end

    // Superpages take their low PPN bits from the VPN
    always_comb begin
      ppn = hit.ppn;
      if (hit.size == PAGE_1G) begin
        ppn[2*LEVEL_W-1:0] = vpn[2*LEVEL_W-1:0];
      end else if (hit.size == PAGE_2M) begin
        ppn[LEVEL_W-1:0] = vpn[LEVEL_W-1:0];
      end
    end

    // Permissions
    assign read_ok = hit.perm.r || (hit.perm.x && i_xlate.mxr);
    assign user_fault = hit.perm.u ? (i_xlate.priv != PRIV_U && !i_xlate.sum) :
        (i_xlate.priv == PRIV_U);
    assign page_fault = !hit.perm.v || (hit.perm.w && !hit.perm.r) || !hit.perm.a ||
        user_fault || (i_req[k].store ? (!hit.perm.w || !hit.perm.d) : !read_ok);
    assign fault = hit.access_fault || page_fault;

    always_comb begin
      if (hit.access_fault) begin
        cause = i_req[k].store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
      end else begin
        cause = i_req[k].store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
      end
    end

    assign port_vpn[k]  = vpn;
    assign port_miss[k] = i_req[k].valid && translate && !(|match);

    always_comb begin
      o_rsp[k] = '0;
      if (i_req[k].valid) begin
        if (!translate) begin
          o_rsp[k].hit = 1'b1;
          o_rsp[k].ppn = {1'b0, vpn};
        end else if (|match) begin
          o_rsp[k].hit   = !fault;
          o_rsp[k].ppn   = ppn;
          o_rsp[k].fault = fault;
          o_rsp[k].cause = cause;
        end else begin
          o_rsp[k].miss = 1'b1;
          o_rsp[k].miss_full = port_full[k];
          o_rsp[k].miss_id = port_slot[k];
        end
      end
    end
  end

  //--------------------------------------------------------------------
  // Walk slots
  //--------------------------------------------------------------------

  logic [PTW_SLOTS-1:0] busy_r;
  logic [PTW_SLOTS-1:0] busy_nxt;
  logic [PTW_SLOTS-1:0] sent_r;
  logic [PTW_SLOTS-1:0] sent_nxt;
  logic [PTW_SLOTS-1:0] stale_r;
  logic [PTW_SLOTS-1:0] stale_nxt;
  vpn_t [PTW_SLOTS-1:0] slot_vpn_r;
  vpn_t [PTW_SLOTS-1:0] slot_vpn_nxt;
  logic [PTW_SLOTS-1:0][ASID_W-1:0] slot_asid_r;
  logic [PTW_SLOTS-1:0][ASID_W-1:0] slot_asid_nxt;
  logic [PTW_SLOTS-1:0] slot_probe_r;
  logic [PTW_SLOTS-1:0] slot_probe_nxt;
  logic [PTW_SLOTS-1:0] slot_new_probe;
  logic [PTW_SLOTS-1:0] slot_demand;

  logic [PORTS-1:0] port_new;
  logic [PORTS-1:0][PTW_ID_W:0] port_room;
  logic [PTW_SLOTS-1:0] slot_new;
  vpn_t [PTW_SLOTS-1:0] slot_new_vpn;

  function automatic logic [PTW_ID_W:0] count_free(logic [PTW_SLOTS-1:0] free);
    logic [PTW_ID_W:0] count;
    count = '0;
    for (int unsigned s = 0; s < PTW_SLOTS; s++) begin
      count = count + (PTW_ID_W + 1)'(free[s]);
    end
    return count;
  endfunction

  // Merge into a live walk of the same page, then into a walk another port
  // opens this cycle, else take the lowest slot still free if more are free
  // than the port must leave
  always_comb begin
    logic [PTW_SLOTS-1:0] free;
    free = ~busy_r;
    port_full = '0;
    port_slot = '0;
    port_new = '0;
    port_room = '0;
    slot_new = '0;
    slot_new_vpn = '0;
    slot_new_probe = '0;
    slot_demand = '0;
    for (int unsigned k = 0; k < PORTS; k++) begin
      logic merged;
      logic merged_new;
      merged = 1'b0;
      merged_new = 1'b0;
      for (int unsigned s = 0; s < PTW_SLOTS; s++) begin
        if (!merged && busy_r[s] && !stale_r[s] && slot_vpn_r[s] == port_vpn[k] &&
            slot_asid_r[s] == i_xlate.asid) begin
          merged = 1'b1;
          port_slot[k] = ptw_id_t'(s);
        end
      end
      for (int unsigned j = 0; j < k; j++) begin
        if (!merged && port_miss[j] && port_new[j] && port_vpn[j] == port_vpn[k]) begin
          merged = 1'b1;
          merged_new = 1'b1;
          port_slot[k] = port_slot[j];
        end
      end
      port_room[k] = count_free(free);
      if (port_miss[k] && merged && !i_req[k].probe) begin
        if (merged_new) slot_new_probe[port_slot[k]] = 1'b0;
        else slot_demand[port_slot[k]] = 1'b1;
      end
      if (port_miss[k] && !merged) begin
        if (port_room[k] <= port_keep[k]) begin
          port_full[k] = 1'b1;
        end else begin
          for (int s = PTW_SLOTS - 1; s >= 0; s--) begin
            if (free[s]) port_slot[k] = ptw_id_t'(s);
          end
          port_new[k] = 1'b1;
          slot_new[port_slot[k]] = 1'b1;
          slot_new_vpn[port_slot[k]] = port_vpn[k];
          slot_new_probe[port_slot[k]] = i_req[k].probe;
          free[port_slot[k]] = 1'b0;
        end
      end
    end
  end

  // Walker request: the lowest slot not yet sent, held until taken
  logic [PTW_SLOTS-1:0] unsent;
  logic [PTW_SLOTS-1:0] send_now;
  logic held_r;
  logic held_nxt;
  ptw_id_t held_id_r;
  ptw_id_t held_id_nxt;

  assign unsent = busy_r & ~sent_r;

  always_comb begin
    o_ptw_req_id = '0;
    for (int s = PTW_SLOTS - 1; s >= 0; s--) begin
      if (unsent[s]) o_ptw_req_id = ptw_id_t'(s);
    end
    if (held_r) o_ptw_req_id = held_id_r;
  end

  assign held_nxt = o_ptw_req_valid && !i_ptw_req_ready;
  assign held_id_nxt = o_ptw_req_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      held_id_r <= '0;
    end else begin
      held_r <= held_nxt;
      held_id_r <= held_id_nxt;
    end
  end

  assign o_ptw_req_valid = (|unsent) && i_rst_n;
  assign o_ptw_req_vpn   = o_ptw_req_valid ? slot_vpn_r[o_ptw_req_id] : '0;

  always_comb begin
    send_now = '0;
    send_now[o_ptw_req_id] = o_ptw_req_valid && i_ptw_req_ready;
  end

  // Walker response stage. We register the answer and install it a cycle
  // later, because the slot select and the same-page search of 48 entries
  // behind a late response id did not fit in one cycle. The slot stays busy
  // until the install, so its waiters wake up to a filled entry.
  logic       rsp_take_r;
  logic       rsp_take_nxt;
  logic       rsp_good_r;
  logic       rsp_good_nxt;
  ptw_id_t    rsp_id_r;
  ptw_id_t    rsp_id_nxt;
  tlb_entry_t fill;
  tlb_entry_t fill_r;
  tlb_entry_t fill_nxt;

  assign rsp_take_nxt = rsp_take;
  assign rsp_good_nxt = rsp_take && !stale_r[i_ptw_rsp_id] && !tlbi_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_take_r <= 1'b0;
      rsp_good_r <= 1'b0;
    end else begin
      rsp_take_r <= rsp_take_nxt;
      rsp_good_r <= rsp_good_nxt;
    end
  end

  always_comb begin
    rsp_id_nxt = rsp_id_r;
    fill_nxt   = fill_r;
    if (rsp_take) begin
      rsp_id_nxt = i_ptw_rsp_id;
      fill_nxt   = fill;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_id_r <= rsp_id_nxt;
    fill_r   <= fill_nxt;
  end

  // Walks already with the walker when an invalidation is taken go stale. A
  // slot not yet sent reads the page tables after it and stays good.
  logic [PTW_SLOTS-1:0] rsp_free;

  always_comb begin
    rsp_free = '0;
    rsp_free[rsp_id_r] = rsp_take_r;
  end

  always_comb begin
    busy_nxt  = busy_r;
    sent_nxt  = sent_r;
    stale_nxt = stale_r;
    for (int unsigned s = 0; s < PTW_SLOTS; s++) begin
      if (rsp_free[s]) begin
        busy_nxt[s]  = 1'b0;
        sent_nxt[s]  = 1'b0;
        stale_nxt[s] = 1'b0;
      end else if (slot_new[s]) begin
        busy_nxt[s]  = 1'b1;
        sent_nxt[s]  = 1'b0;
        stale_nxt[s] = 1'b0;
      end else begin
        if (send_now[s]) sent_nxt[s] = 1'b1;
        if (tlbi_take && (sent_r[s] || send_now[s])) stale_nxt[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      sent_r  <= '0;
      stale_r <= '0;
    end else begin
      busy_r  <= busy_nxt;
      sent_r  <= sent_nxt;
      stale_r <= stale_nxt;
    end
  end

  always_comb begin
    slot_vpn_nxt  = slot_vpn_r;
    slot_asid_nxt = slot_asid_r;
    for (int unsigned s = 0; s < PTW_SLOTS; s++) begin
      if (slot_new[s]) begin
        slot_vpn_nxt[s]  = slot_new_vpn[s];
        slot_asid_nxt[s] = i_xlate.asid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_vpn_r  <= slot_vpn_nxt;
    slot_asid_r <= slot_asid_nxt;
  end

  // Walks that only probes wait on
  always_comb begin
    slot_probe_nxt = slot_probe_r;
    for (int unsigned s = 0; s < PTW_SLOTS; s++) begin
      if (slot_new[s]) begin
        slot_probe_nxt[s] = slot_new_probe[s];
      end else if (slot_demand[s]) begin
        slot_probe_nxt[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_probe_r <= '0;
    end else begin
      slot_probe_r <= slot_probe_nxt;
    end
  end

  assign o_miss_busy = busy_r;

  //--------------------------------------------------------------------
  // Install
  //--------------------------------------------------------------------

  logic install;
  logic fill_fault;
  logic probe_fault;
  entry_vec_t same_page;
  entry_vec_t target;
  logic [ENTRY_W-1:0] victim_r;
  logic [ENTRY_W-1:0] victim_nxt;
  logic [ENTRY_W-1:0] victim_step;
  logic use_victim;

  // A walk answered after an invalidation was taken is dropped, also one
  // that meets an invalidation in its install cycle. A fault of a walk that
  // only probes wait on is dropped too, because no load may see it.
  assign fill_fault = fill_r.access_fault || !fill_r.perm.v;
  assign probe_fault = slot_probe_r[rsp_id_r] && fill_fault;
  assign install = rsp_good_r && !tlbi_take && !probe_fault;

  // End of a walk, for the prefetcher. A dropped answer counts as a fault.
  always_comb begin
    o_walk_end       = '0;
    o_walk_end.valid = rsp_take_r;
    o_walk_end.id    = rsp_id_r;
    o_walk_end.fault = fill_fault || !install;
  end

  // An access fault is kept as a 4 KiB entry. An invalid PTE keeps the size
  // of the level it was found at, so that an invalidation of any address in
  // that range removes it.
  always_comb begin
    fill.vpn = slot_vpn_r[i_ptw_rsp_id];
    fill.asid = slot_asid_r[i_ptw_rsp_id];
    fill.global_page = i_ptw_rsp_perm.g && !i_ptw_rsp_fault;
    fill.size = i_ptw_rsp_fault ? PAGE_4K : i_ptw_rsp_size;
    fill.ppn = i_ptw_rsp_ppn;
    fill.perm = i_ptw_rsp_perm;
    fill.access_fault = i_ptw_rsp_fault;
  end

  // A repeated walk of a page already held overwrites that entry
  always_comb begin
    for (int unsigned e = 0; e < TLB_ENTRIES; e++) begin
      same_page[e] = valid_r[e] && entry_r[e].size == fill_r.size &&
          page_match(entry_r[e].vpn, fill_r.size, fill_r.vpn) && entry_r[e].global_page ==
          fill_r.global_page && (fill_r.global_page || entry_r[e].asid == fill_r.asid);
    end
  end

  // Else the lowest free entry, else the round-robin victim. At most one
  // entry holds a page, so the same-page vector is used as it is, and the
  // other choice depends on registers alone and settles early.
  entry_vec_t spare;

  always_comb begin
    spare = '0;
    use_victim = 1'b0;
    if (valid_r != '1) begin
      spare = ~valid_r & (valid_r + 1'b1);
    end else begin
      spare[victim_r] = 1'b1;
      use_victim = same_page == '0;
    end
    target = '0;
    if (install) target = same_page != '0 ? same_page : spare;
  end

  assign victim_step = (victim_r == ENTRY_W'(TLB_ENTRIES - 1)) ? '0 : victim_r + 1'b1;

  //--------------------------------------------------------------------
  // Invalidation
  //--------------------------------------------------------------------

  entry_vec_t tlbi_hit;

  always_comb begin
    vpn_t tlbi_vpn;
    tlbi_vpn = i_tlbi_va[VA_W-1:PAGE_OFF_W];
    for (int unsigned e = 0; e < TLB_ENTRIES; e++) begin
      logic page;
      logic space;
      page  = page_match(entry_r[e].vpn, entry_r[e].size, tlbi_vpn);
      space = !entry_r[e].global_page && entry_r[e].asid == i_tlbi_asid;
      unique case (i_tlbi_kind)
        TLBI_ALL: tlbi_hit[e] = 1'b1;
        TLBI_ASID: tlbi_hit[e] = space;
        TLBI_ADDR: tlbi_hit[e] = page;
        TLBI_ADDR_ASID: tlbi_hit[e] = page && (space || entry_r[e].global_page);
      endcase
    end
  end

  //--------------------------------------------------------------------
  // Entry registers
  //--------------------------------------------------------------------

  always_comb begin
    victim_nxt = victim_r;
    if (tlbi_take) valid_nxt = valid_r & ~tlbi_hit;
    else valid_nxt = valid_r | target;
    if (install && use_victim) victim_nxt = victim_step;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      victim_r <= '0;
    end else begin
      valid_r  <= valid_nxt;
      victim_r <= victim_nxt;
    end
  end

  always_comb begin
    entry_nxt = entry_r;
    for (int unsigned e = 0; e < TLB_ENTRIES; e++) begin
      if (target[e]) entry_nxt[e] = fill_r;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  //--------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rsp_for_live_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take |-> busy_r[i_ptw_rsp_id] && sent_r[i_ptw_rsp_id]);
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ptw_req_valid && !i_ptw_req_ready |=> o_ptw_req_valid && $stable(
      o_ptw_req_id
  ) && $stable(
      o_ptw_req_vpn
  ));
  a_rsp_not_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take && rsp_take_r |-> i_ptw_rsp_id != rsp_id_r);
  a_held_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> unsent[held_id_r]);
  for (genvar k = 0; k < PORTS; k++) begin : g_port_check
    a_one_outcome :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {o_rsp[k].hit, o_rsp[k].fault, o_rsp[k].miss}
    ) && (i_req[k].valid || !(o_rsp[k].hit || o_rsp[k].fault || o_rsp[k].miss)));
  end
  a_same_page_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(same_page));
  a_install_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(target));
  for (genvar k = 0; k < PORTS; k++) begin : g_keep_check
    a_walk_keep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_new[k] |-> port_room[k] > port_keep[k]);
  end
  // A probe opens a walk only while two slots are free
  for (genvar k = 0; k < PORTS; k++) begin : g_probe_check
    a_probe_walk_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_new[k] && i_req[k].probe |-> port_room[k] >= 2);
  end
  a_walk_end_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_end.valid |-> busy_r[o_walk_end.id]);
  a_victim_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(victim_r) < TLB_ENTRIES);
`endif

endmodule
