#ifndef LBO_MODEL_H
#define LBO_MODEL_H

#include <stdint.h>

#ifdef LBO_MODEL_STANDALONE
#ifndef LBO_SVBITVECVAL_DEFINED
#define LBO_SVBITVECVAL_DEFINED
typedef uint32_t svBitVecVal;
#endif
#else
#include "svdpi.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define LBO_N_LIMIT 4096
#define LBO_M_LIMIT 256
#define LBO_OSD_LIMIT 512   /* N_OSD of the largest build */
#define LBO_SCHED_LIMIT 96  /* L_MAX of the largest build */
#define LBO_ITER_LIMIT 32
#define LBO_ROW_WEIGHT LBO_SCHED_LIMIT
#define LBO_COL_WEIGHT 6
#define LBO_NW (LBO_N_LIMIT / 64)  /* words of a column-indexed bit vector */
#define LBO_MW (LBO_M_LIMIT / 64)  /* words of a check-indexed bit vector */

/* STATUS AND REASON CODES */
enum {
  LBO_ST_BP_CONVERGED = 0,
  LBO_ST_SWEEP_COMPLETE = 1,
  LBO_ST_SWEEP_PARTIAL = 2,
  LBO_ST_OSD0 = 3,
  LBO_ST_BP_HD = 4,
  LBO_ST_OSD_INCONSISTENT = 5
};

enum {
  LBO_RSN_DISABLED = 1,
  LBO_RSN_BANK_INVALID = 2,
  LBO_RSN_FRAMING = 3,
  LBO_RSN_FUTURE = 4,
  LBO_RSN_BUSY = 5,
  LBO_RSN_LATE = 6,
  LBO_RSN_COLLISION = 7,
  LBO_RSN_FLUSH_TIME = 8,
  LBO_RSN_FLUSH_SW = 9,
  LBO_RSN_CHAIN = 14
};

/* PHASES OF A JOB, FOR COVERAGE */
enum {
  LBO_PH_WAIT = 0,     /* admitted, waiting for the BP or OSD engine */
  LBO_PH_BP = 1,
  LBO_PH_ELIM = 2,     /* sort, load, elimination and OSD-0 */
  LBO_PH_SWEEP = 3,
  LBO_PH_CUTOFF = 4,   /* from the cutoff to the cycle before R */
  LBO_PH_RELEASE = 5,
  LBO_PH_PACKET = 6,   /* data beats */
  LBO_PH_CHECK = 7,    /* H.e check */
  LBO_PH_DONE = 8,     /* decoded, before its cutoff */
  LBO_PH_COUNT = 9
};

/* TESTBENCH INTERFACE */
/* The build's N_OSD is min(N_MAX, 2 M_MAX) and its L_MAX 6 N_MAX / M_MAX, which holds for
   every shipped build. */
void lbo_model_init(int n_max, int m_max);
int lbo_model_load_bank(int bank, const char *case_dir);
void lbo_model_set_params(int bank, int alpha, int iters, int lambda);
void lbo_model_set_enable(int enable);
void lbo_model_set_delay(int delay);
/* Time base of a register write, so that a switch retired by then is seen as retired. */
void lbo_model_set_time(unsigned long long t);
void lbo_model_set_bank_valid(int bank, int valid);
int lbo_model_select_bank(int bank);
int lbo_model_arm(unsigned long long boundary, unsigned long long now);
int lbo_model_frame(int job_id, unsigned long long capture, unsigned long long t_header,
                    unsigned long long t_last, int framing_bad, const svBitVecVal *syndrome);
/* Software flush whose flush cycle has time base t. Jobs whose header is sent in
   that cycle or before finish, the others get a record with time t - 1. */
void lbo_model_flush(unsigned long long t, int reason);
int lbo_model_next_release(int *job_id, unsigned long long *release, int *status, int *bank,
                           int *iters, int *rank, int *scored, svBitVecVal *correction);
int lbo_model_peek_release_time(unsigned long long *release);
int lbo_model_next_record(int *reason, int *job_id, unsigned long long *t);
/* Places the adjacency acts of the jobs released by time t, so that next_record gives every
   record a read in cycle t can find. */
void lbo_model_records_at(unsigned long long t);
/* Reason of the last frame as it now stands (0 admitted), which a later flush
   or step can change. */
int lbo_model_last_reason(void);
int lbo_model_bp_trace(int bank, const svBitVecVal *syndrome, int k, svBitVecVal *hd,
                       svBitVecVal *post);
int lbo_model_cost(int bank, const svBitVecVal *correction);
/* Phases that the jobs in flight are in at time t, one bit per LBO_PH_* code. */
int lbo_model_phases(unsigned long long t);

/* A time-base step: the cycle before it carried t_prev and the step cycle
   carries t. The block flushes in the next cycle, which sends no header, with
   records of time t, and a frame decided in the cycle before the step is late.
   Packets and checks that go on are moved onto the new time base. Call it before
   the frame decided in the step cycle, if any. */
void lbo_model_time_step(unsigned long long t_prev, unsigned long long t);

/* MEMORY PROTECTION
   Times are time-base values of the cycle in which a write takes effect or a unit is
   stored, or of the AR handshake of a read. */
/* A MEM_INJECT write with its register value. */
void lbo_model_inject(unsigned long long t, unsigned data);
/* A table unit stored in cycle t, with its byte offset in the bank and its words. */
void lbo_model_table_store(unsigned long long t, int bank, int offset, int words);
/* A write of 1 to VALID of the CE (ue 0) or UE capture, and a write to IRQ_STATUS. */
void lbo_model_mem_clear(unsigned long long t, int ue);
void lbo_model_irq_clear(unsigned long long t, int bits);
/* What a read in cycle t sees: MEM_CE or MEM_UE, a capture (returns VALID), IRQ_STATUS
   bits 8 and 9, and MEM_INJECT bits ARM and DONE. */
int lbo_model_mem_count(unsigned long long t, int ue);
int lbo_model_mem_capture(unsigned long long t, int ue, int *info, int *addr);
int lbo_model_mem_irq(unsigned long long t);
int lbo_model_inject_status(unsigned long long t);
/* Header bit 21 of the job next_release gave last, and whether its H.e check is void. */
int lbo_model_job_mem(int *adj_void);
/* MEM_INJECT writes that the model could not place against planned column-store writes,
   and schedule flips it could not predict. */
int lbo_model_unpredicted(void);
/* Planned write cycle of a column-store word by the last admitted job, 0 for none. */
unsigned long long lbo_model_cstore_write(int word);
/* RAM contents outlive lbo_model_init, as the tables do a reset; this empties them. */
void lbo_model_forget_faults(void);
/* A backdoor flip of one or two codeword bits (bit1 -1 for one) of a schedule chunk in the
   RAM at t, as an upset. Reads from t + 1 see it: in the jobs in flight, the first pass that
   reads the slot then acts, and every later job on the bank sees it from C_0 until a table
   write of the unit clears the chunk. Flips of one chunk add up, and a chunk left with more
   than two flipped bits counts in lbo_model_unpredicted. */
void lbo_model_sched_flip(unsigned long long t, int bank, int slot, int chunk, int bit0,
                          int bit1);
/* A backdoor flip of one or two codeword bits of a dense chunk (column, table word of the
   column) at t, as an upset; padding bits are not stored and are dropped. The load and the
   labelling of a job see it from their reads in t + 1 or later, by the read cycles of the
   specification, and every later job on the bank from its load on, until a table write of
   the unit stores the chunk again. A UE seen only by label reads keeps the OSD-0 write and
   drops the combination. Flips of one chunk add up as for the schedule. */
void lbo_model_dense_flip(unsigned long long t, int bank, int column, int chunk, int bit0,
                          int bit1);

/* ERASURE MAP AND SCALING SCHEDULE
   PARAM2 of a bank as stored; lbo_model_init clears it in both banks, as reset does.
   lbo_model_load_bank keeps PARAM2 and the ALPHA table of the bank, as a table load
   that writes neither does. */
void lbo_model_set_params2(int bank, int erase, int erase_llr, int asched);
/* ALPHA table of a bank as its four table words carry it: alpha_k in bits 8k+7:8k. */
void lbo_model_set_alpha(int bank, const svBitVecVal *alpha);
/* Erasure map of the frame that the next lbo_model_frame call decides, as sent (bit c is
   column c). The model applies it only on a bank with ERASE set and ignores bits at or
   above N; lbo_model_frame empties it. lbo_model_bp_trace and lbo_model_cost decode with
   the bank's PARAM2 and ALPHA table and with the map as it stands. */
void lbo_model_set_erase(const svBitVecVal *erase);

/* SOFT SYNDROMES AND THE EXHAUSTIVE SWEEP
   PARAM3 of a bank as stored; lbo_model_init clears it in both banks, as reset does, and
   lbo_model_load_bank keeps it. */
void lbo_model_set_params3(int bank, int soft, int osd_e, int order);
/* Kind bits that the header beat of the next frame carries (TUSER bits 16 and 17). The
   model compares them with the bound bank; lbo_model_frame sets them back to 0, 0. */
void lbo_model_set_kind(int soft, int map);
/* Soft values of the next frame, byte i (bits 8i+7:8i) for check i, as sent. The model
   uses them instead of the syndrome argument when the frame is bound to a bank with SOFT
   set; lbo_model_frame keeps them until the next call. lbo_model_bp_trace takes the
   values as they stand when its bank has SOFT set. */
void lbo_model_set_soft(const svBitVecVal *values);
/* Flips of the job that next_release gave last (bit i is check i), and its flip beat count
   FB, 0 for a hard job. */
int lbo_model_job_flips(svBitVecVal *flips);
/* Flips f_k of the last lbo_model_bp_trace call, with k as given to it. */
void lbo_model_trace_flips(svBitVecVal *flips);
/* Decodes a syndrome on a bank to completion outside the job state, with the bank's
   PARAM, PARAM2, PARAM3, the erasure map and soft values as they stand, for tests that
   search for a case. Returns the status and gives the winner's candidate index (0 for
   OSD-0 or a BP result), its number of flipped columns, K, the candidate count, and tie 1
   when a later candidate has the winner's cost. On a bank with CLUSTER set the winner is the
   OSD-CS best, which lbo_model_probe_cluster compares with the combination. */
int lbo_model_probe(int bank, const svBitVecVal *syndrome, int *winner_index,
                    int *winner_weight, int *k_nonpivot, int *candidates, int *tie);

/* LAYERED SCHEDULE AND CLUSTER-LOCAL OSD
   PARAM3 and PARAM4 of a bank as the table port carries them. Each returns 1 when the block
   refuses the word with SLVERR and the bank keeps its word, and 0 when the word is stored.
   PARAM3 is refused with ORDER above 4 or with OSD_E and CLUSTER both set, PARAM4 when a
   boundary is below the one before it. lbo_model_init clears both words in both banks, as
   reset does, and lbo_model_load_bank keeps them. lbo_model_set_params3 writes SOFT, OSD_E
   and ORDER with the bank's LAYERS and CLUSTER as they stand, so it is refused when it sets
   OSD_E on a bank with CLUSTER set. lbo_model_bp_trace follows the bank's layers. */
int lbo_model_set_param3_word(int bank, unsigned long long word);
int lbo_model_set_param4_word(int bank, unsigned long long word);

/* Decodes a syndrome to completion outside the job state, as lbo_model_probe does, and
   gives the cluster-local view of its sweep, on a copy of the bank with CLUSTER set and
   OSD_E clear. Returns the status. When the job does not reach the sweep (BP converged, OSD inconsistent) every
   output is 0 but kstar, which is -1.
   kstar           region size k*, 0 when s' = 0
   kstar_np        region non-pivots K*
   clusters        live clusters after column k* - 1
   improved        clusters whose best after the last merge is not OSD-0
   combined        1 when the result after the last merge is the combination
   comb_weight     flipped columns of the combination (0 to 16)
   cost_delta_cs   cost of the OSD-CS best less the OSD-0 cost
   cost_delta_comb cost of the combination less the OSD-0 cost, the sum of every d_t
   situations      LBO_CL_* bits of the cases that arose, below */
int lbo_model_probe_cluster(int bank, const svBitVecVal *syndrome, int *kstar, int *kstar_np,
                            int *clusters, int *improved, int *combined, int *comb_weight,
                            int *cost_delta_cs, int *cost_delta_comb, int *situations);
/* After lbo_model_probe_cluster, the state after the merge of group x: returns 1 when the
   result is the combination, 0 when it is the OSD-CS best, -1 when x is not a group. It
   gives the result's cost less the OSD-0 cost and the mask of clusters (bit t for id t)
   whose best changed at that merge. */
int lbo_model_probe_merge(int group, int *cost_delta, int *improved_mask);
/* After lbo_model_probe_cluster, the sorted position of a column, -1 when the probe did not
   reach the sweep. */
int lbo_model_probe_position(int column);

/* WINDOW BANKS
   PARAM5 of a bank as the table port carries it. Returns 1 when the block refuses it (NC of 0
   or above N_MAX, SH above M_MAX) and the bank keeps its word. lbo_model_init sets NC = N_MAX
   and SH = 0 in both banks, as reset does, and lbo_model_load_bank keeps them. PARAM3 is also
   refused with SOFT and WINDOW both set. */
int lbo_model_set_param5_word(int bank, unsigned long long word);
/* START bit of the next frame's header (TUSER bit 18); lbo_model_frame clears it. */
void lbo_model_set_start(int start);
/* The carry after the check of a window job on a bank: (K xor H e_C) >> SH' with the rows
   from M - SH' up cleared, e_C the correction on columns below NC'. */
void lbo_model_carry(int bank, const svBitVecVal *correction, const svBitVecVal *carry_in,
                     svBitVecVal *carry_out);
/* Of the job that next_release gave last: 1 for a window job, with its data beats NB, the
   syndrome s it decoded (raw xor K, or raw for a START job) and the carry it took. */
int lbo_model_job_window(int *nb, svBitVecVal *syndrome, svBitVecVal *carry);
/* Chain flag as it stands after the last call, 1 when valid. */
int lbo_model_chain(void);

enum {
  LBO_CL_SHARED = 1 << 0,     /* a component found all eight ids live and joined cluster 7 */
  LBO_CL_MERGE = 1 << 1,      /* a region column merged two or more live clusters */
  LBO_CL_PAST_JOIN = 1 << 2,  /* a column after the region touches two clusters */
  LBO_CL_CS_OUTSIDE = 1 << 3, /* the OSD-CS best flips a column past the region non-pivots */
  LBO_CL_CS_KEPT = 1 << 4,    /* a cluster improved, yet the OSD-CS best is the result */
  LBO_CL_TIE = 1 << 5,        /* a later candidate of a cluster has its best's cost, below 0 */
  LBO_CL_CROSS_PAIR = 1 << 6, /* a scored pair of region non-pivots lies in two clusters */
  LBO_CL_CROSS_BELOW = 1 << 7, /* such a pair is below the d_t of both its clusters */
  LBO_CL_MULTI = 1 << 8,      /* two or more clusters improved, and the combination is the result */
  LBO_CL_EMPTY = 1 << 9       /* k* = 0, an empty region */
};

/* ALGORITHM CORE, SHARED BY THE SELF-TEST AND THE FAILURE-RATE PROGRAM */
typedef struct {
  int n, m;
  int n_osd;                              /* OSD columns of the build, N' = min(N, n_osd) */
  int sched_len, alpha, iters, lambda;
  int erase, erase_llr, asched;           /* PARAM2, erase_llr sign-extended */
  int soft, osd_e, order;                 /* PARAM3 */
  int layers, cluster;                    /* PARAM3, layers is G_L - 1 */
  int window, nc, sh;                     /* PARAM3 WINDOW, PARAM5 as stored */
  int bounds[7];                          /* PARAM4, B1 to B7 */
  int alpha_sched[LBO_ITER_LIMIT];        /* ALPHA table, entry k scales variable pass k */
  int prior[LBO_N_LIMIT];
  int row_deg[LBO_M_LIMIT];
  int row_col[LBO_M_LIMIT][LBO_ROW_WEIGHT];
  int col_deg[LBO_N_LIMIT];
  int col_row[LBO_N_LIMIT][LBO_COL_WEIGHT];
  uint64_t col_bits[LBO_N_LIMIT][LBO_MW];  /* column c of H, bit i is check i */
} lbo_code_t;

typedef struct {
  int status;      /* 0, 1 or 5 when decoded to completion */
  int conv;        /* check pass of convergence, -1 if none */
  int iters;
  int rank;
  int k_nonpivot;  /* K */
  int candidates;  /* C */
  int scored;
  int groups;      /* G of the sweep that ran */
  double cost;     /* cost of the correction */
  double cost_osd0;
  uint64_t cor[LBO_NW];
  uint64_t flips[LBO_MW];  /* flips of the correction, 0 for a hard job */
  int region;              /* k*, -1 without a sweep */
  int region_nonpivot;     /* K* */
  int clusters;            /* live clusters after the labelling */
  int combined;            /* 1 when the correction is the cluster combination */
} lbo_result_t;

/* Returns 0 when the case folder holds a code the tables can carry. n_osd is that of the
   build named by the folder's parent (small, layout or full), else LBO_OSD_LIMIT. */
int lbo_load_code(lbo_code_t *code, const char *case_dir);
/* N_OSD of a build, 0 for an unknown name. */
int lbo_build_osd(const char *build);
/* Sets row i of H from a string of '0' and '1', for codes built in place. n_osd is kept,
   and 0 there reads as LBO_OSD_LIMIT. */
int lbo_code_from_rows(lbo_code_t *code, int n, int m, const char *const *rows);

/* Carry update of a window bank, for the job model and the failure-rate program alike:
   carry becomes (carry xor H e_C) >> SH' on rows below M, with NC' = min(nc, N),
   SH' = min(sh, M) and e_C the correction on columns 0 to NC' - 1. */
void lbo_model_carry_update(const lbo_code_t *code, int nc, int sh, const uint64_t *correction,
                            uint64_t *carry);

/* Effective priors of a job with the given erasure map (NULL for none): erase_llr on
   every marked column below N when the code has erase set, the prior elsewhere. */
void lbo_effective_prior(const lbo_code_t *code, const uint64_t *erase, int *ep);

/* Fixed-point decode to completion. The prior given is the effective one, and the scaling
   of variable pass k is alpha_sched[k] when asched is set, else alpha. */
void lbo_fx_decode(const lbo_code_t *code, const int *prior, const uint64_t *syndrome,
                   lbo_result_t *result);
/* Syndrome bits and reliabilities of M soft values (sign and min(|v|, 63)). */
void lbo_soft_split(int m, const int8_t *values, uint64_t *syndrome, int *mu);
/* Soft decode to completion: as lbo_fx_decode, with mu the check reliabilities when the
   code has soft set (NULL or soft clear decodes as hard). The sweep follows osd_e and
   order in both builds. */
void lbo_fx_decode_soft(const lbo_code_t *code, const int *prior, const uint64_t *syndrome,
                        const int *mu, lbo_result_t *result);
/* OSD alone from given posteriors, ignoring BP. */
void lbo_fx_osd(const lbo_code_t *code, const int *prior, const int *post,
                const uint64_t *syndrome, lbo_result_t *result);

/* Double-precision decode to completion, from the build with LBO_MODEL_DOUBLE. */
void lbo_dbl_decode(const lbo_code_t *code, const double *prior, const uint64_t *syndrome,
                    lbo_result_t *result);
void lbo_dbl_decode_soft(const lbo_code_t *code, const double *prior,
                         const uint64_t *syndrome, const double *mu, lbo_result_t *result);
void lbo_dbl_osd(const lbo_code_t *code, const double *prior, const double *post,
                 const uint64_t *syndrome, lbo_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
