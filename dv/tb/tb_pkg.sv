// Testbench types, reference-model imports and the error count
package tb_pkg;
  import sp_lsu_pkg::*;

  // Reference model
  import "DPI-C" function void sp_model_init(
    input int cores,
    input longint unsigned seed
  );
  import "DPI-C" function longint unsigned sp_model_init_word(input longint unsigned pa);
  import "DPI-C" function void sp_model_pt_map(
    input int asid,
    input longint unsigned va,
    input longint unsigned pa,
    input int size,
    input int perm
  );
  import "DPI-C" function void sp_model_pt_bad(
    input int asid,
    input longint unsigned va,
    input int level
  );
  import "DPI-C" function int sp_model_walk(
    input int asid,
    input longint unsigned vpn,
    output longint unsigned ppn,
    output int size,
    output int perm
  );
  import "DPI-C" function int sp_model_expect(
    input int xlate,
    input longint unsigned va,
    input int size,
    input int is_store,
    output int cause,
    output longint unsigned tval,
    output longint unsigned pa
  );
  import "DPI-C" function longint unsigned sp_model_load(
    input int core_id,
    input longint unsigned seq,
    input longint unsigned cycle,
    input int xlate,
    input longint unsigned va,
    input int size,
    input int sign,
    input longint unsigned seen,
    input int ord
  );
  import "DPI-C" function void sp_model_store(
    input int core_id,
    input longint unsigned seq,
    input longint unsigned cycle,
    input int xlate,
    input longint unsigned va,
    input int size,
    input longint unsigned data,
    input int ord
  );
  import "DPI-C" function void sp_model_fence(
    input int core_id,
    input longint unsigned seq,
    input longint unsigned cycle,
    input int pred,
    input int succ
  );
  import "DPI-C" function void sp_model_fault(
    input int core_id,
    input longint unsigned seq,
    input longint unsigned cycle,
    input int is_store,
    input longint unsigned va,
    input int size,
    input int cause
  );
  import "DPI-C" function int sp_model_expect_atomic(
    input int xlate,
    input longint unsigned va,
    input int size,
    input int kind,
    output int cause,
    output longint unsigned tval,
    output longint unsigned pa
  );
  import "DPI-C" function longint unsigned sp_model_amo_value(
    input int op,
    input int size,
    input longint unsigned old,
    input longint unsigned operand
  );
  import "DPI-C" function longint unsigned sp_model_lr(
    input int core_id,
    input longint unsigned seq,
    input longint unsigned cycle,
    input int xlate,
    input longint unsigned va,
    input int size,
    input longint unsigned seen,
    input int ord
  );
  import "DPI-C" function int sp_model_sc(
    input int core_id,
    input longint unsigned seq,
    input longint unsigned cycle,
    input int xlate,
    input longint unsigned va,
    input int size,
    input longint unsigned data,
    input longint unsigned seen,
    input int ord,
    input int shared
  );
  import "DPI-C" function longint unsigned sp_model_amo(
    input int core_id,
    input longint unsigned seq,
    input longint unsigned cycle,
    input int xlate,
    input longint unsigned va,
    input int size,
    input int op,
    input longint unsigned operand,
    input longint unsigned seen,
    input int ord,
    input int shared,
    output longint unsigned stored
  );
  import "DPI-C" function void sp_model_resv_strict(
    input int core_id,
    input int strict
  );
  import "DPI-C" function void sp_model_resv_unsure(input int core_id);
  import "DPI-C" function void sp_model_resv_cancel(input int core_id);
  import "DPI-C" function int sp_model_resv_state(
    input int core_id,
    output longint unsigned line
  );
  import "DPI-C" function int sp_model_touched_count();
  import "DPI-C" function longint unsigned sp_model_touched_line(input int index);
  import "DPI-C" function longint unsigned sp_model_touched_mask(input int index);
  import "DPI-C" function longint unsigned sp_model_mem_word(input longint unsigned pa);
  import "DPI-C" function void sp_model_set_word(
    input longint unsigned pa,
    input longint unsigned value
  );
  import "DPI-C" function void sp_model_forget_core(input int core_id);
  import "DPI-C" function longint sp_model_writer(
    input int xlate,
    input longint unsigned va,
    input int byte_index
  );
  import "DPI-C" function void sp_tb_exit(input int code);

  // Axiomatic checker, built in only where its source is present
`ifdef SP_AXIOM
  import "DPI-C" function void sp_ax_op(
    input int node,
    input int kind,
    input int ord,
    input int pred,
    input int succ,
    input longint unsigned pa,
    input int size,
    input longint unsigned value
  );
  import "DPI-C" function void sp_ax_atomic(
    input int node,
    input int kind,
    input int ord,
    input longint unsigned pa,
    input int size,
    input longint unsigned loaded,
    input longint unsigned stored,
    input int success
  );
  import "DPI-C" function void sp_ax_init(input int nodes);
  import "DPI-C" function void sp_ax_init_word(
    input longint unsigned pa_word,
    input longint unsigned value
  );
  import "DPI-C" function void sp_ax_coherence(
    input int node,
    input longint unsigned pa_word,
    input longint unsigned value
  );
  import "DPI-C" function void sp_ax_shared(
    input longint unsigned lo,
    input longint unsigned hi
  );
  import "DPI-C" function int sp_ax_check(input string path);
`endif
  import "DPI-C" function int sp_model_dump_log(
    input int core_id,
    input string path
  );

  // PTE bits as the model and the walker use them
  localparam int PTE_V = 1;
  localparam int PTE_R = 2;
  localparam int PTE_W = 4;
  localparam int PTE_X = 8;
  localparam int PTE_U = 16;
  localparam int PTE_G = 32;
  localparam int PTE_A = 64;
  localparam int PTE_D = 128;
  localparam int PTE_RW = PTE_V | PTE_R | PTE_W | PTE_A | PTE_D;

  // Errors
  int errors = 0;
  int error_limit = 20;
  longint unsigned now = 0;

  function automatic void tb_error(string text);
    errors++;
    if (errors <= error_limit) $display("ERROR cycle %0d: %s", now, text);
  endfunction

  function automatic void tb_note(string text);
    $display("note  cycle %0d: %s", now, text);
  endfunction

  // Random numbers on the one fixed seed
  function automatic int unsigned rand_below(int unsigned n);
    return n == 0 ? 0 : $urandom % n;
  endfunction

  function automatic int rand_range(int low, int high);
    return high <= low ? low : low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit chance_per_mille(int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  // Translation control as the model takes it
  function automatic int pack_xlate(xlate_ctrl_t xl);
    return int'(xl.en) | (int'(xl.priv) << 1) | (int'(xl.sum) << 3) | (int'(xl.mxr) << 4) |
        (int'(xl.asid) << 8);
  endfunction

  // Ages: distance from a to b going forward
  function automatic int age_distance(age_t a, age_t b);
    return int'(age_t'(b - a));
  endfunction

endpackage
