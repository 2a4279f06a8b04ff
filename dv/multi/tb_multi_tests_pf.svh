// Stride prefetcher with snoops and stores from another node

localparam longint unsigned PF_SHARED = SHARED_BASE + 64'h40_0000;

int pf_fills_a = 0;
always @(posedge clk) if (!rst_status[NODE_A] && g_node[NODE_A].u_lsu.o_pf_fill) pf_fills_a++;

// Node A loads a buffer of shared lines in order, two loads a line, so that
// its prefetcher runs ahead of it. Node B stores unique values to random
// words of the same lines and loads some, so that its snoops meet A's lines
// while a prefetch fetches them and after one has brought them in. The
// axiomatic checker judges every value.
task automatic test_pf_snoop(int rounds);
  localparam int LINES = 128;
  setup_shared(PF_SHARED, PF_SHARED + 64 * LINES, 1);
  init_shared_words(PF_SHARED, LINES);
  // Node A dispatches slowly, so that its prefetches run ahead of its loads
  knobs[NODE_A] = '{0, 0, 0, 100, 6, 0};
  busy_node(NODE_B);
  g_node[NODE_A].u_core.pc_region_shift = 24;
  for (int r = 0; r < rounds; r++) begin
    for (int k = 0; k < 2 * LINES; k++) begin
      void'(push_load(NODE_A, SIZE_D, PF_SHARED + 32 * longint'(k)));
      if (k % 2 == 0) begin
        longint unsigned pa = PF_SHARED + 8 * longint'($urandom % (8 * LINES));
        if (chance(70)) begin
          longint unsigned value = unique_value(NODE_B);
          void'(push_store(NODE_B, SIZE_D, pa, value));
          stored_value[pa][value] = 1;
        end else begin
          void'(push_load(NODE_B, SIZE_D, pa));
        end
      end
    end
  end
  run_all();
  $display("pf_snoop: node A sent %0d prefetch fills, the L2 sent %0d snoops", pf_fills_a,
           u_l2.count_snoops);
  if (pf_fills_a == 0) tb_error("node A sent no prefetch fill");
  if (u_l2.count_snoops == 0) tb_error("no snoop reached a node");
endtask
