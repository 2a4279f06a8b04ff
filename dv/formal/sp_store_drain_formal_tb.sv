// Random choices for the store-drain harness, to run its assertions in the simulator
module sp_store_drain_formal_tb;

  import sp_lsu_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic i_clk = 1'b0;
  logic rst_n;
  drain_store_t [1:0] fresh;
  logic [LINE_OFF_W-1:0] watch;
  logic dc_ready;
  logic rsp_req;
  logic [WC_ID_W-1:0] rsp_entry;
  drain_result_e rsp_result;
  way_t rsp_way;
  logic done_req;
  logic [WC_ID_W-1:0] done_entry;
  logic own_ack;
  fb_id_t own_fb_id;
  logic [FB_MAX-1:0] fb_busy;

  sp_store_drain_formal #(
      .WC_ENTRIES(2)
  ) u_harness (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_fresh     (fresh),
      .i_watch     (watch),
      .i_dc_ready  (dc_ready),
      .i_rsp_req   (rsp_req),
      .i_rsp_entry (rsp_entry),
      .i_rsp_result(rsp_result),
      .i_rsp_way   (rsp_way),
      .i_done_req  (done_req),
      .i_done_entry(done_entry),
      .i_own_ack   (own_ack),
      .i_own_fb_id (own_fb_id),
      .i_fb_busy   (fb_busy)
  );

  always #5 i_clk = ~i_clk;

  // Words from two lines, so that stores meet in the write-combine entries
  function automatic word_addr_t pool_word();
    return word_addr_t'($urandom_range(15)) + word_addr_t'(32'h4000);
  endfunction

  // Inputs change on the falling edge. The first draw is made at time zero,
  // so that no input is unknown at the first rising edge in four states.
  initial begin
    rst_n = 1'b0;
    forever begin
      watch <= LINE_OFF_W'($urandom_range(63));
      for (int unsigned k = 0; k < 2; k++) begin
        fresh[k].valid <= 1'($urandom_range(1));
        fresh[k].sq_idx <= '0;
        fresh[k].release_store <= $urandom_range(7) == 0;
        fresh[k].split <= $urandom_range(3) == 0;
        fresh[k].word_addr0 <= pool_word();
        fresh[k].mask0 <= byte_mask_t'($urandom_range(1, 255));
        fresh[k].data0 <= {$urandom, $urandom};
        fresh[k].word_addr1 <= pool_word();
        fresh[k].mask1 <= byte_mask_t'($urandom_range(1, 255));
        fresh[k].data1 <= {$urandom, $urandom};
      end
      dc_ready <= 1'($urandom_range(1));
      rsp_req <= 1'($urandom_range(1));
      rsp_entry <= WC_ID_W'($urandom_range(1));
      rsp_result <= drain_result_e'($urandom_range(3));
      rsp_way <= way_t'($urandom_range(7));
      done_req <= 1'($urandom_range(1));
      done_entry <= WC_ID_W'($urandom_range(1));
      own_ack <= 1'($urandom_range(1));
      own_fb_id <= fb_id_t'($urandom_range(15));
      fb_busy <= FB_MAX'($urandom_range(65535));
      @(negedge i_clk);
      rst_n <= $urandom_range(1999) != 0;
    end
  end

  // Answers seen, to show the checks were not idle
  int unsigned written = 0;
  int unsigned merged = 0;

  always @(posedge i_clk) begin
    if (u_harness.written_now) written++;
    if (u_harness.rst_n && u_harness.half_take[0] && u_harness.shadow_r[u_harness.half_target[0]].live)
      merged++;
  end

  initial begin
    repeat (CYCLES) @(posedge i_clk);
    $display("sp_store_drain_formal_tb: %0d cycles, %0d entries written, %0d halves merged",
             CYCLES, written, merged);
    if (written == 0 || merged == 0) $fatal(1, "stimulus never reached a check");
    $display("PASS sp_store_drain_formal_tb: %0d cycles", CYCLES);
    $finish;
  end

endmodule
