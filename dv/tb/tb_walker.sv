// Page-table walker model over the reference model's Sv39 tables
module tb_walker
  import sp_lsu_pkg::*;
  import tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_status,
    input logic [ASID_W-1:0] i_asid,

    input  logic                   i_req_valid,
    output logic                   o_req_ready,
    input  ptw_id_t                i_req_id,
    input  logic       [VPN_W-1:0] i_req_vpn,
    output logic                   o_rsp_valid,
    input  logic                   i_rsp_ready,
    output ptw_id_t                o_rsp_id,
    output logic       [PPN_W-1:0] o_rsp_ppn,
    output page_size_e             o_rsp_size,
    output pte_perm_t              o_rsp_perm,
    output logic                   o_rsp_fault
);

  // Knobs
  int ready_percent = 80;
  int latency_min = 2;
  int latency_max = 20;
  bit hold = 0;

  // Walks in flight, one per id
  bit pending[PTW_SLOTS];
  longint unsigned due[PTW_SLOTS];
  longint unsigned result_ppn[PTW_SLOTS];
  int result_size[PTW_SLOTS];
  int result_perm[PTW_SLOTS];
  int result_fault[PTW_SLOTS];

  int requests = 0;
  int responses = 0;
  int max_in_flight = 0;

  // Walks per virtual page, for the tests that bound them
  int page_walks[longint unsigned];

  // Every request taken at once and answered after exactly this many cycles
  function automatic void fixed_latency(int latency);
    ready_percent = 100;
    latency_min = latency;
    latency_max = latency;
  endfunction

  // Handshakes of the cycle that ends
  bit req_fire;
  bit rsp_fire;
  ptw_id_t s_req_id;
  logic [VPN_W-1:0] s_req_vpn;
  bit s_rst;

  always @(posedge i_clk) begin
    req_fire <= i_req_valid && o_req_ready;
    rsp_fire <= o_rsp_valid && i_rsp_ready;
    s_req_id <= i_req_id;
    s_req_vpn <= i_req_vpn;
    s_rst <= i_rst_status;
  end

  function automatic int in_flight();
    int count = 0;
    for (int i = 0; i < PTW_SLOTS; i++) count += int'(pending[i]);
    return count;
  endfunction

  task automatic drop_all();
    for (int i = 0; i < PTW_SLOTS; i++) pending[i] = 0;
    o_rsp_valid = 0;
    o_req_ready = 0;
  endtask

  always @(negedge i_clk) step();

  task automatic step();
    if (i_rst_status || s_rst) begin
      drop_all();
    end else begin
      // Response accepted
      if (rsp_fire) begin
        pending[o_rsp_id] = 0;
        responses++;
        o_rsp_valid = 0;
      end

      // New walk, on the tables as they are now
      if (req_fire) begin
        if (pending[s_req_id]) begin
          tb_error($sformatf("walker request id %0d while its walk is in flight", s_req_id));
        end else begin
          longint unsigned ppn;
          int size, perm, fault;
          fault = sp_model_walk(int'(i_asid), longint'(s_req_vpn), ppn, size, perm);
          pending[s_req_id] = 1;
          result_ppn[s_req_id] = ppn;
          result_size[s_req_id] = fault != 0 ? 0 : size;
          result_perm[s_req_id] = perm;
          result_fault[s_req_id] = fault;
          due[s_req_id] = now + longint'(rand_range(latency_min, latency_max));
          requests++;
          if (page_walks.exists(longint'(s_req_vpn))) page_walks[longint'(s_req_vpn)]++;
          else page_walks[longint'(s_req_vpn)] = 1;
          if (in_flight() > max_in_flight) max_in_flight = in_flight();
        end
      end

      // Next response
      if (!o_rsp_valid && !hold) begin
        int pick = -1;
        int first = rand_below(PTW_SLOTS);
        for (int k = 0; k < PTW_SLOTS; k++) begin
          int i = (first + k) % PTW_SLOTS;
          if (pick < 0 && pending[i] && due[i] <= now) pick = i;
        end
        if (pick >= 0) begin
          o_rsp_valid = 1;
          o_rsp_id = ptw_id_t'(pick);
          o_rsp_ppn = PPN_W'(result_ppn[pick]);
          o_rsp_size = page_size_e'(result_size[pick]);
          o_rsp_perm = pte_perm_t'(result_perm[pick][7:0]);
          o_rsp_fault = result_fault[pick] != 0;
        end
      end

      o_req_ready = chance(ready_percent);
    end
  endtask

endmodule
