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
enum { SP_KIND_LOAD = 0, SP_KIND_STORE = 1, SP_KIND_FENCE = 5 };
enum { SP_PRIV_U = 0, SP_PRIV_S = 1, SP_PRIV_M = 3 };
enum {
  SP_CAUSE_LD_ACCESS = 5,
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
