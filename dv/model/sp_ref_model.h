// Saltpan-LSU reference model, the functions the testbench imports over DPI-C
#ifndef SP_REF_MODEL_H
#define SP_REF_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned long long u64;

// PTE bits
enum {
  SP_PTE_V = 1 << 0,
  SP_PTE_R = 1 << 1,
  SP_PTE_W = 1 << 2,
  SP_PTE_X = 1 << 3,
  SP_PTE_U = 1 << 4,
  SP_PTE_G = 1 << 5,
  SP_PTE_A = 1 << 6,
  SP_PTE_D = 1 << 7
};

enum { SP_PAGE_4K = 0, SP_PAGE_2M = 1, SP_PAGE_1G = 2 };

// Event kinds as sp_lsu_pkg numbers them; pred and succ sets have R in bit 1, W in bit 0
enum {
  SP_KIND_LOAD = 0,
  SP_KIND_STORE = 1,
  SP_KIND_LR = 2,
  SP_KIND_SC = 3,
  SP_KIND_AMO = 4,
  SP_KIND_FENCE = 5
};
enum {
  SP_AMO_SWAP = 0,
  SP_AMO_ADD = 1,
  SP_AMO_XOR = 2,
  SP_AMO_AND = 3,
  SP_AMO_OR = 4,
  SP_AMO_MIN = 5,
  SP_AMO_MAX = 6,
  SP_AMO_MINU = 7,
  SP_AMO_MAXU = 8
};
enum { SP_PRIV_U = 0, SP_PRIV_S = 1, SP_PRIV_M = 3 };
enum {
  SP_CAUSE_LD_MISALIGNED = 4,
  SP_CAUSE_LD_ACCESS = 5,
  SP_CAUSE_ST_MISALIGNED = 6,
  SP_CAUSE_ST_ACCESS = 7,
  SP_CAUSE_LD_PAGE = 13,
  SP_CAUSE_ST_PAGE = 15
};

void sp_model_init(int cores, u64 seed);
u64 sp_model_init_word(u64 pa);

void sp_model_pt_map(int asid, u64 va, u64 pa, int size, int perm);
void sp_model_pt_bad(int asid, u64 va, int level);
int sp_model_walk(int asid, u64 vpn, u64 *ppn, int *size, int *perm);

int sp_model_expect(int xlate, u64 va, int size, int is_store, int *cause, u64 *tval, u64 *pa);
u64 sp_model_load(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, int sign, u64 seen,
                  int ord);
void sp_model_store(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, u64 data, int ord);
void sp_model_fence(int core_id, u64 seq, u64 cycle, int pred, int succ);
void sp_model_fault(int core_id, u64 seq, u64 cycle, int is_store, u64 va, int size, int cause);

// Exclusives and atomics. Word results are sign-extended. sp_model_sc returns
// the outcomes allowed for the SC (bit 0: success, bit 1: failure) and writes
// memory only for a success that was seen and allowed. With shared set the
// word is not judged: an AMO computes from the seen old value and either SC
// outcome is allowed.
int sp_model_expect_atomic(int xlate, u64 va, int size, int kind, int *cause, u64 *tval, u64 *pa);
u64 sp_model_amo_value(int op, int size, u64 old, u64 operand);
u64 sp_model_lr(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, u64 seen, int ord);
int sp_model_sc(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, u64 data, u64 seen,
                int ord, int shared);
u64 sp_model_amo(int core_id, u64 seq, u64 cycle, int xlate, u64 va, int size, int op, u64 operand,
                 u64 seen, int ord, int shared, u64 *stored);

// Reservation. In strict mode an SC that finds a certain reservation on its
// line must succeed; a test sets it only where nothing can take the line away
// between LR and SC. unsure says that something the model cannot see may have
// cleared the reservation, cancel that a flush cancelled an LR or SC.
void sp_model_resv_strict(int core_id, int strict);
void sp_model_resv_unsure(int core_id);
void sp_model_resv_cancel(int core_id);
int sp_model_resv_state(int core_id, u64 *line);

int sp_model_touched_count(void);
u64 sp_model_touched_line(int index);
u64 sp_model_touched_mask(int index);
u64 sp_model_mem_word(u64 pa);
void sp_model_set_word(u64 pa, u64 value);
void sp_model_forget_core(int core_id);
void sp_model_counts(int core_id, u64 *loads, u64 *stores, u64 *faults);
int sp_model_dump_log(int core_id, const char *path);
long long sp_model_writer(int xlate, u64 va, int byte_index);
void sp_tb_exit(int code);

#ifdef __cplusplus
}
#endif

#endif
