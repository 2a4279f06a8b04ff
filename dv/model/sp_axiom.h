// Saltpan-LSU axiomatic memory-model checker and litmus files, imported by the testbenches over DPI-C
#ifndef SP_AXIOM_H
#define SP_AXIOM_H

#ifdef __cplusplus
extern "C" {
#endif

// Kinds and ordering classes, numbered as mem_kind_e and ord_class_e
enum { SP_AX_LOAD = 0, SP_AX_STORE = 1, SP_AX_LR = 2, SP_AX_SC = 3, SP_AX_AMO = 4, SP_AX_FENCE = 5 };
enum {
  SP_AX_ORD_NONE = 0,
  SP_AX_ORD_ACQ_PC = 1,
  SP_AX_ORD_ACQ_SC = 2,
  SP_AX_ORD_REL_PC = 3,
  SP_AX_ORD_REL_SC = 4,
  SP_AX_ORD_ACQ_REL = 5
};

// Fence sets
enum { SP_AX_SET_W = 1, SP_AX_SET_R = 2 };

// Answers of sp_ax_check
enum { SP_AX_ALLOWED = 0, SP_AX_FORBIDDEN = 1, SP_AX_UNDECIDED = 2 };

// Execution under check
//
// sp_ax_op is called once per retired memory op of a node, in that node's
// program order. pa is physical, size is 1, 2, 4 or 8 bytes, value is the
// loaded or stored value, zero-extended. pred and succ matter for fences only.
//
// sp_ax_atomic is called instead of sp_ax_op for LR, SC and AMO. loaded is
// the value an LR or AMO returned, stored the value an SC or AMO wrote, and
// success is zero for an SC that failed (and wrote nothing).
//
// sp_ax_coherence says that the L2 took this 8-byte word's value from this
// node (write-back data, snoop response data, or the final collection at the
// end of a run), in the order in which the L2 serializes that line.
//
// sp_ax_shared is optional. Once it has been called, only words inside the
// given ranges [lo, hi) are judged, and a word there that breaks the rules
// for judged words (aligned 8-byte accesses only, every store value unique
// and different from the initial value) makes the check undecided. Without
// it, every word that keeps those rules is judged.
//
// sp_ax_check returns SP_AX_ALLOWED, SP_AX_FORBIDDEN or SP_AX_UNDECIDED and
// writes a report to path (the cycle, or the reason it could not decide).
void sp_ax_init(int nodes);
void sp_ax_op(int node, int kind, int ord, int pred, int succ, unsigned long long pa, int size,
              unsigned long long value);
void sp_ax_atomic(int node, int kind, int ord, unsigned long long pa, int size,
                  unsigned long long loaded, unsigned long long stored, int success);
void sp_ax_coherence(int node, unsigned long long pa_word, unsigned long long value);
void sp_ax_init_word(unsigned long long pa_word, unsigned long long value);
void sp_ax_shared(unsigned long long lo, unsigned long long hi);
int sp_ax_check(const char *path);

// Litmus files
//
// Every location of a litmus file is one 8-byte word at an offset that is a
// multiple of 64 (its own line), which the testbench adds to a base of its
// choice. Every location starts at zero. Store values are unique and non-zero.
//
// An AMO in a litmus file is a swap that writes its value, or an add of its
// value, and returns the old value. An SC writes its value when it succeeds.
//
// The outcome vector holds one entry for every load, LR, SC and AMO, in file
// order (node by node, each in program order), then the final value of every
// location the file names on its final line, in that order. The entry of a
// load, LR or AMO is the value it read, and that of an SC is its result as the
// LSU writes it back, 0 for success and 1 for failure. sp_lit_is_forbidden and
// sp_lit_outcome_forbidden return 0 for an outcome the file lists as allowed,
// 1 for one it lists as forbidden, and 2 for one it does not list at all
// (one that no execution can give, such as a value no store wrote).
//
// From SystemVerilog, sp_lit_is_forbidden takes
//   input longint unsigned outcome[SP_LIT_MAX_OUTCOME]
// and sp_lit_outcome_set with sp_lit_outcome_forbidden does the same one
// value at a time.
//
// sp_lit_load returns 0 once the file has been read and checked, non-zero
// otherwise. sp_lit_op gives the value a store or SC writes or an AMO's
// operand, and zero for loads, LRs and fences. sp_lit_amo_op gives an AMO's
// operation, numbered as amo_op_e.
#define SP_LIT_MAX_NODES 4
#define SP_LIT_MAX_OPS 16
#define SP_LIT_MAX_OUTCOME 16
enum { SP_LIT_AMO_SWAP = 0, SP_LIT_AMO_ADD = 1 };

int sp_lit_load(const char *path);
const char *sp_lit_name(void);
int sp_lit_nodes(void);
int sp_lit_ops(int node);
void sp_lit_op(int node, int index, int *kind, int *ord, int *pred, int *succ,
               unsigned long long *addr, unsigned long long *value);
int sp_lit_amo_op(int node, int index);
int sp_lit_loads(void);
void sp_lit_load_at(int position, int *node, int *index);
int sp_lit_finals(void);
unsigned long long sp_lit_final_addr(int position);
int sp_lit_is_forbidden(const unsigned long long *outcome);
void sp_lit_outcome_set(int position, unsigned long long value);
int sp_lit_outcome_forbidden(void);

#ifdef __cplusplus
}
#endif

#endif
