// Random choices for the store-queue harness, to run its assertions in the simulator
module sp_store_queue_formal_tb;

  import sp_lsu_pkg::*;

  localparam int unsigned CYCLES = 200000;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic [DISP_SLOTS-1:0] alloc_req;
  mem_kind_e [DISP_SLOTS-1:0] alloc_kind;
  mem_size_e [DISP_SLOTS-1:0] alloc_size;
  logic [DISP_SLOTS-1:0] alloc_release;
  logic flush_req;
  logic [AGE_W-1:0] flush_offset;
  logic [2:0] retire_step;
  logic addr_req;
  logic [1:0] addr_entry;
  logic addr_fault;
  logic [2:0] addr_offset;
  word_addr_t addr_word;
  logic done_req;
  logic [1:0] done_entry;
  logic std_req;
  logic [1:0] std_entry;
  xdata_t std_data;
  logic atomic_done_req;
  logic [1:0] drain_ready;
  drain_slot_t [1:0] drain_slot;
  logic [WC_MAX-1:0] wc_done;
  logic load_req;
  logic [2:0] load_offset;
  word_addr_t load_word;
  byte_mask_t load_mask;

  sp_store_queue_formal #(
      .SQ_ENTRIES(4)
  ) u_harness (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc_req      (alloc_req),
      .i_alloc_kind     (alloc_kind),
      .i_alloc_size     (alloc_size),
      .i_alloc_release  (alloc_release),
      .i_flush_req      (flush_req),
      .i_flush_offset   (flush_offset),
      .i_retire_step    (retire_step),
      .i_addr_req       (addr_req),
      .i_addr_entry     (addr_entry),
      .i_addr_fault     (addr_fault),
      .i_addr_offset    (addr_offset),
      .i_addr_word      (addr_word),
      .i_done_req       (done_req),
      .i_done_entry     (done_entry),
      .i_std_req        (std_req),
      .i_std_entry      (std_entry),
      .i_std_data       (std_data),
      .i_atomic_done_req(atomic_done_req),
      .i_drain_ready    (drain_ready),
      .i_drain_slot     (drain_slot),
      .i_wc_done        (wc_done),
      .i_load_req       (load_req),
      .i_load_offset    (load_offset),
      .i_load_word      (load_word),
      .i_load_mask      (load_mask)
  );

  always #5 i_clk = ~i_clk;

  // Word addresses from a pool of four, so that stores and loads meet
  function automatic word_addr_t pool_word();
    return word_addr_t'($urandom_range(3)) + word_addr_t'(32'h1000);
  endfunction

  // Inputs change on the falling edge. The first draw is made at time zero,
  // so that no input is unknown at the first rising edge in four states.
  initial begin
    i_rst_n = 1'b0;
    forever begin
      for (int unsigned k = 0; k < DISP_SLOTS; k++) begin
        alloc_req[k] <= $urandom_range(2) == 0;
        alloc_kind[k] <= ($urandom_range(7) == 0) ? mem_kind_e'($urandom_range(2, 4)) : KIND_STORE;
        alloc_size[k] <= mem_size_e'($urandom_range(3));
        alloc_release[k] <= $urandom_range(1);
      end
      flush_req <= $urandom_range(19) == 0;
      flush_offset <= AGE_W'($urandom_range(5));
      retire_step <= 3'($urandom_range(7));
      addr_req <= $urandom_range(1);
      addr_entry <= 2'($urandom_range(3));
      addr_fault <= $urandom_range(31) == 0;
      addr_offset <= 3'($urandom_range(7));
      addr_word <= pool_word();
      done_req <= $urandom_range(1);
      done_entry <= 2'($urandom_range(3));
      std_req <= $urandom_range(1);
      std_entry <= 2'($urandom_range(3));
      std_data <= {$urandom, $urandom};
      atomic_done_req <= $urandom_range(3) == 0;
      drain_ready <= 2'($urandom_range(3));
      drain_slot[0] <= drain_slot_t'($urandom_range(63));
      drain_slot[1] <= drain_slot_t'($urandom_range(63));
      wc_done <= WC_MAX'($urandom_range(255)) & {WC_MAX{$urandom_range(3) == 0}};
      load_req <= $urandom_range(1);
      load_offset <= 3'($urandom_range(4));
      load_word <= pool_word();
      load_mask <= byte_mask_t'($urandom_range(255));
      @(negedge i_clk);
      i_rst_n <= $urandom_range(999) != 0;
    end
  end

  // Answers seen, to show the checks were not idle
  int unsigned forwarded = 0;
  int unsigned waited = 0;
  int unsigned handed = 0;
  int unsigned atomics = 0;
  int unsigned held = 0;

  always @(posedge i_clk) begin
    if (u_harness.check_rsp && u_harness.s4_r.fwd != '0) forwarded++;
    if (u_harness.check_rsp && u_harness.s4_r.waits != '0) waited++;
    if (u_harness.rst_n && u_harness.drain_cand0 && u_harness.drain_ready[0]) handed++;
    if (u_harness.atomic_done_legal) atomics++;
    if (u_harness.check_rsp && u_harness.s4_r.hold != '0) held++;
  end

  initial begin
    repeat (CYCLES) @(posedge i_clk);
    $display(
        "sp_store_queue_formal_tb: %0d cycles, %0d loads forwarded, %0d waited, %0d stores handed over",
        CYCLES, forwarded, waited, handed);
    $display("sp_store_queue_formal_tb: %0d atomics done, %0d loads held on an atomic", atomics,
             held);
    if (forwarded == 0 || waited == 0 || handed == 0 || atomics == 0 || held == 0) begin
      $fatal(1, "stimulus never reached a check");
    end
    $display("PASS sp_store_queue_formal_tb: %0d cycles", CYCLES);
    $finish;
  end

endmodule
