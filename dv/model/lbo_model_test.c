#include "lbo_model.h"

#include <dirent.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/stat.h>

static int passed;
static int failed;

#define CHECK(cond, ...)                     \
  do {                                       \
    if (cond) {                              \
      passed++;                              \
    } else {                                 \
      failed++;                              \
      printf("FAIL %s:%d ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                   \
      printf("\n");                          \
    }                                        \
  } while (0)

/* HELPERS */
static lbo_code_t code;
static lbo_result_t res;

static void make_code(int n, int m, const char *const *rows, const int *prior, int alpha,
                      int iters, int lambda)
{
  memset(&code, 0, sizeof(code));
  code.sched_len = 1;
  code.alpha = alpha;
  code.iters = iters;
  code.lambda = lambda;
  for (int j = 0; j < n; j++) code.prior[j] = prior[j];
  if (lbo_code_from_rows(&code, n, m, rows)) {
    printf("FAIL cannot build a test code\n");
    failed++;
  }
}

static uint64_t bits_from(const char *s)
{
  uint64_t v = 0;
  for (int j = 0; s[j]; j++)
    if (s[j] == '1') v |= (uint64_t)1 << j;
  return v;
}

static int cor_is(const uint64_t *cor, const char *s)
{
  if (cor[0] != bits_from(s)) return 0;
  for (int w = 1; w < LBO_NW; w++)
    if (cor[w]) return 0;
  return 1;
}

static int sv_is(const svBitVecVal *sv, const char *s)
{
  uint64_t v = bits_from(s);
  if (sv[0] != (svBitVecVal)(v & 0xffffffffu) || sv[1] != (svBitVecVal)(v >> 32)) return 0;
  for (int w = 2; w < 16; w++)
    if (sv[w]) return 0;
  return 1;
}

/* BELIEF PROPAGATION */
static void test_bp(void)
{
  static const char *const rep[] = {"110", "011"};
  uint64_t syn[LBO_MW] = {0};

  /* weak column 0 takes the error after one iteration */
  make_code(3, 2, rep, (const int[]){5, 10, 10}, 16, 4, 0);
  syn[0] = bits_from("10");
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.status == 0 && res.conv == 1 && res.iters == 1, "repetition: status %d conv %d",
        res.status, res.conv);
  CHECK(cor_is(res.cor, "100"), "repetition: correction");

  /* zero syndrome with positive priors converges before any pass */
  syn[0] = 0;
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.status == 0 && res.conv == 0 && res.iters == 0 && cor_is(res.cor, "000"),
        "zero syndrome: status %d conv %d", res.status, res.conv);

  /* zero syndrome with a negative prior is repaired in one pass */
  make_code(3, 2, rep, (const int[]){-3, 10, 10}, 16, 4, 0);
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.status == 0 && res.conv == 1 && cor_is(res.cor, "000"),
        "negative prior: status %d conv %d", res.status, res.conv);

  /* alpha of 8 halves the message: P0 = 5 - 5 = 0 is not an error, converges later */
  make_code(3, 2, rep, (const int[]){5, 10, 10}, 8, 1, 0);
  syn[0] = bits_from("10");
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.conv == -1 && res.status != 0, "alpha 8, one iteration: conv %d", res.conv);
  make_code(3, 2, rep, (const int[]){5, 10, 10}, 8, 2, 0);
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.conv == 2 && cor_is(res.cor, "100"), "alpha 8, two iterations: conv %d", res.conv);

  /* saturation: a prior of 100 enters a check as 63 */
  static const char *const one[] = {"11"};
  make_code(2, 1, one, (const int[]){100, -1}, 16, 1, 0);
  syn[0] = 0;
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.conv == 1 && cor_is(res.cor, "00"), "saturation: conv %d", res.conv);
}

/* OSD */
static const char *const tri[] = {"110", "011", "101"};

static void test_osd(void)
{
  uint64_t syn[LBO_MW] = {0};

  /* inconsistent syndrome on redundant checks */
  make_code(3, 3, tri, (const int[]){3, 5, 4}, 16, 3, 16);
  syn[0] = bits_from("100");
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.status == 5 && res.rank == 2 && res.scored == 0 && res.iters == 3,
        "inconsistent: status %d rank %d scored %d", res.status, res.rank, res.scored);

  /* redundant checks, rank 2, OSD-0 wins */
  syn[0] = bits_from("110");
  lbo_fx_osd(&code, code.prior, (const int[]){0, 1, 2}, syn, &res);
  CHECK(res.status == 1 && res.rank == 2 && res.k_nonpivot == 1 && res.candidates == 2 &&
            res.scored == 2 && res.cost == 5 && cor_is(res.cor, "010"),
        "redundant: status %d rank %d scored %d cost %g", res.status, res.rank, res.scored,
        res.cost);

  /* the weight-1 flip wins */
  make_code(3, 3, tri, (const int[]){1, 5, 2}, 16, 3, 16);
  lbo_fx_osd(&code, code.prior, (const int[]){0, 1, 2}, syn, &res);
  CHECK(res.cost == 3 && res.cost_osd0 == 5 && cor_is(res.cor, "101"), "flip wins: cost %g",
        res.cost);

  /* equal cost keeps the earlier candidate */
  make_code(3, 3, tri, (const int[]){2, 5, 3}, 16, 3, 16);
  lbo_fx_osd(&code, code.prior, (const int[]){0, 1, 2}, syn, &res);
  CHECK(res.cost == 5 && cor_is(res.cor, "010"), "cost tie: cost %g", res.cost);

  /* full rank, no non-pivot column */
  static const char *const eye[] = {"10", "01"};
  make_code(2, 2, eye, (const int[]){4, 4}, 16, 1, 16);
  syn[0] = bits_from("11");
  lbo_fx_osd(&code, code.prior, (const int[]){0, 0}, syn, &res);
  CHECK(res.status == 1 && res.rank == 2 && res.k_nonpivot == 0 && res.scored == 1 &&
            cor_is(res.cor, "11"),
        "full rank: status %d scored %d", res.status, res.scored);
}

/* SORT ORDER */
static void test_sort(void)
{
  static const char *const parity[] = {"111"};
  uint64_t syn[LBO_MW] = {1};
  const struct {
    int post[3];
    const char *cor;
    const char *what;
  } cases[] = {
      {{3, 0, 1}, "100", "equal bins keep column order"},
      {{4, 0, 1}, "010", "bin 33 after bin 32"},
      {{0, -1, 0}, "010", "floor toward minus infinity"},
      {{-1, 0, 0}, "100", "floor of -1"},
      {{-130, -200, 0}, "100", "clamp at bin 0"},
      {{200, 124, 130}, "100", "clamp at bin 63"},
  };

  /* equal priors, so the first sorted column wins every cost tie */
  make_code(3, 1, parity, (const int[]){5, 5, 5}, 16, 1, 0);
  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    lbo_fx_osd(&code, code.prior, cases[c].post, syn, &res);
    CHECK(cor_is(res.cor, cases[c].cor), "sort: %s", cases[c].what);
  }

  /* lambda above K */
  make_code(3, 1, parity, (const int[]){5, 5, 5}, 16, 1, 16);
  lbo_fx_osd(&code, code.prior, (const int[]){0, 0, 0}, syn, &res);
  CHECK(res.k_nonpivot == 2 && res.candidates == 4 && res.scored == 4,
        "lambda above K: K %d C %d scored %d", res.k_nonpivot, res.candidates, res.scored);
}

/* CASE FOLDERS FOR THE TIMING TESTS */
static char case_dir[4096];

static int write_case(const char *dir, const char *params, const char *const *rows, int m,
                      const int *prior, int n)
{
  char path[4200];
  FILE *f;
  mkdir(dir, 0777);
  snprintf(path, sizeof(path), "%s/params.txt", dir);
  if (!(f = fopen(path, "w"))) return 1;
  fprintf(f, "# written by lbo_model_test\n%s\n", params);
  fclose(f);
  snprintf(path, sizeof(path), "%s/h.txt", dir);
  if (!(f = fopen(path, "w"))) return 1;
  fprintf(f, "# written by lbo_model_test\n");
  for (int i = 0; i < m; i++) fprintf(f, "%s\n", rows[i]);
  fclose(f);
  snprintf(path, sizeof(path), "%s/priors.txt", dir);
  if (!(f = fopen(path, "w"))) return 1;
  fprintf(f, "# written by lbo_model_test\n");
  for (int j = 0; j < n; j++) fprintf(f, "%d\n", prior[j]);
  fclose(f);
  return 0;
}

static svBitVecVal syn_sv[8];
static svBitVecVal cor_sv[16];

typedef struct {
  int id, status, bank, iters, rank, scored;
  unsigned long long release;
} packet_t;

static int pop(packet_t *p)
{
  return lbo_model_next_release(&p->id, &p->release, &p->status, &p->bank, &p->iters,
                                &p->rank, &p->scored, cor_sv);
}

/* One row of twelve ones, alpha 0 so BP never converges, four negative priors. */
static const char *const wide[] = {"111111111111"};
static const int wide_prior[12] = {-10, -9, -8, -7, 20, 20, 20, 20, 20, 20, 20, 20};

/* ERASE of bank 0 as set, for the map bit of each frame's kind */
static int wide_erase;

static void set_params2(int erase, int erase_llr, int asched)
{
  lbo_model_set_params2(0, erase, erase_llr, asched);
  wide_erase = erase;
}

static void setup_wide(void)
{
  wide_erase = 0;
  lbo_model_init(64, 32);
  CHECK(lbo_model_load_bank(0, case_dir) == 0, "load bank 0");
  lbo_model_set_bank_valid(0, 1);
  lbo_model_set_enable(1);
}

static void test_cutoff(void)
{
  /* S = 1004, C_1 = 1030, H = 1031, E0 = 1163, merge x at 1176 + x, G = 17 */
  const struct {
    int delay, status, iters, rank, scored;
    const char *cor;
  } cases[] = {
      {29, 4, 0, 0, 0, "111100000000"},   {30, 4, 1, 0, 0, "111100000000"},
      {170, 4, 1, 0, 0, "111100000000"},  {182, 3, 1, 1, 1, "100000000000"},
      {184, 3, 1, 1, 1, "100000000000"},  {186, 2, 1, 1, 12, "100000000000"},
      {187, 2, 1, 1, 15, "111000000000"}, {200, 2, 1, 1, 18, "111000000000"},
      {201, 1, 1, 1, 18, "111000000000"},
  };
  packet_t p;

  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    setup_wide();
    lbo_model_set_delay(cases[c].delay);
    memset(syn_sv, 0, sizeof(syn_sv));
    syn_sv[0] = 1;
    int reason = lbo_model_frame(7, 1000, 1000, 1001, 0, syn_sv);
    CHECK(reason == 0, "cutoff D %d: reason %d", cases[c].delay, reason);
    CHECK(pop(&p) == 1, "cutoff D %d: no packet", cases[c].delay);
    CHECK(p.id == 7 && p.release == 1000ULL + (unsigned)cases[c].delay &&
              p.status == cases[c].status && p.iters == cases[c].iters &&
              p.rank == cases[c].rank && p.scored == cases[c].scored && p.bank == 0,
          "cutoff D %d: status %d iters %d rank %d scored %d", cases[c].delay, p.status,
          p.iters, p.rank, p.scored);
    CHECK(sv_is(cor_sv, cases[c].cor), "cutoff D %d: correction", cases[c].delay);
  }

  /* the cost of the complete result is below OSD-0 */
  memset(cor_sv, 0, sizeof(cor_sv));
  cor_sv[0] = 7;
  CHECK(lbo_model_cost(0, cor_sv) == -27, "cost of 111");
}

/* The second job waits for both engines, which the first frees at its cutoff. */
static void test_engines(void)
{
  packet_t p;
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;

  /* B: S = 1032 after A's handover at 1031, H = 1193 when A's sweep ends */
  setup_wide();
  lbo_model_set_delay(400);
  CHECK(lbo_model_frame(1, 1000, 1000, 1001, 0, syn_sv) == 0, "engines: job A");
  CHECK(lbo_model_frame(2, 1010, 1010, 1011, 0, syn_sv) == 0, "engines: job B");
  CHECK(pop(&p) == 1 && p.id == 1 && p.status == 1 && p.scored == 18, "engines: A complete");
  CHECK(pop(&p) == 1 && p.id == 2 && p.status == 1 && p.scored == 18, "engines: B complete");

  /* A is cut at 1172 holding OSD, B gets OSD at 1173 and is cut at 1182 before E0 */
  setup_wide();
  lbo_model_set_delay(180);
  CHECK(lbo_model_frame(1, 1000, 1000, 1001, 0, syn_sv) == 0, "engines: job A, D 180");
  CHECK(lbo_model_frame(2, 1010, 1010, 1011, 0, syn_sv) == 0, "engines: job B, D 180");
  CHECK(pop(&p) == 1 && p.id == 1 && p.status == 3 && p.scored == 1, "engines: A OSD-0");
  CHECK(pop(&p) == 1 && p.id == 2 && p.status == 4 && p.iters == 1 && p.rank == 0,
        "engines: B hard decision, status %d", p.status);

  /* with D 45 A is cut in OSD and B in its first pass */
  setup_wide();
  lbo_model_set_delay(45);
  CHECK(lbo_model_frame(1, 1000, 1000, 1001, 0, syn_sv) == 0, "engines: job A, D 45");
  CHECK(lbo_model_frame(2, 1010, 1010, 1011, 0, syn_sv) == 0, "engines: job B, D 45");
  /* A: cut at 1037 after H = 1031, BP free 1032; B: S = 1032, V_0 = 1049, cut at 1047 */
  CHECK(pop(&p) == 1 && p.id == 1 && p.status == 4 && p.iters == 1, "engines: A in OSD");
  CHECK(pop(&p) == 1 && p.id == 2 && p.status == 4 && p.iters == 0, "engines: B in BP");
}


/* MEMORY PROTECTION */
/* MEM_INJECT value for one RAM, bank, chunk and one or two bits. */
static unsigned inject_word(int ram, int bank, int chunk, int bit0, int bit1)
{
  return 1u | (unsigned)ram << 2 | (unsigned)bank << 4 | (unsigned)chunk << 5 |
         (unsigned)bit0 << 11 | (unsigned)(bit1 < 0 ? 0 : bit1) << 18 | (bit1 < 0 ? 0u : 1u << 25);
}

/* One frame of the wide code decided at 1001 with the given D, popped. */
static void wide_job(int id, int delay, packet_t *p, int *flag, int *adj_void)
{
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  lbo_model_set_delay(delay);
  CHECK(lbo_model_frame(id, 1000, 1000, 1001, 0, syn_sv) == 0, "memory job %d admitted", id);
  CHECK(pop(p) == 1, "memory job %d: no packet", id);
  *flag = lbo_model_job_mem(adj_void);
}

static int next_rec(int *reason, int *id)
{
  unsigned long long t;
  if (!lbo_model_next_record(reason, id, &t)) return -1;
  return (int)t;
}

static void test_memory(void)
{
  packet_t p;
  int flag, adj_void, info, addr, reason, id;

  /* Every single flip of a full chunk is a CE at its bit */
  lbo_model_init(64, 32);
  lbo_model_forget_faults();
  int wrong = 0;
  for (int b = 0; b < 72; b++) {
    lbo_model_init(64, 32);
    lbo_model_set_bank_valid(0, 1);
    lbo_model_set_enable(1);
    lbo_model_inject(10, inject_word(0, 0, 2, b, -1));
    lbo_model_table_store(11, 0, 0x3000, 4);
    wide_job(100 + b, 400, &p, &flag, &adj_void);
    if (p.status != 1 || flag || lbo_model_mem_capture(5000, 0, &info, &addr) != 1 ||
        info != (1 | 2 << 4 | b << 10))
      wrong++;
  }
  CHECK(wrong == 0, "%d single flips not corrected at their bit", wrong);

  /* Double error in schedule slot 0: the job stops at C_0 = 1012 with the priors' hard
     decision, and the next job starts BP at 1013 and stops at its own C_0 = 1021. */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(0, 0, 0, 3, 5));
  lbo_model_table_store(11, 0, 0x3000, 4);
  CHECK(lbo_model_inject_status(12) == 2, "injection DONE, status %d", lbo_model_inject_status(12));
  wide_job(1, 400, &p, &flag, &adj_void);
  CHECK(p.status == 4 && p.iters == 0 && p.rank == 0 && flag == 1 &&
            sv_is(cor_sv, "111100000000"),
        "schedule UE: status %d iters %d flag %d", p.status, p.iters, flag);
  CHECK(next_rec(&reason, &id) == 1011 && reason == 10 && id == 1, "schedule UE record");
  lbo_model_set_delay(410);
  CHECK(lbo_model_frame(2, 1001, 1001, 1002, 0, syn_sv) == 0, "second job admitted");
  CHECK(next_rec(&reason, &id) == 1020 && reason == 10 && id == 2,
        "second job starts at 1013, record %d", reason);
  CHECK(lbo_model_mem_count(1013, 1) == 0 && lbo_model_mem_count(1014, 1) == 1 &&
            lbo_model_mem_count(5000, 1) == 2 && lbo_model_mem_count(5000, 0) == 0,
        "MEM_UE counts");
  CHECK(lbo_model_mem_capture(5000, 1, &info, &addr) == 1 && info == 1 && addr == 0,
        "UE capture %x %d", info, addr);
  CHECK(lbo_model_mem_irq(5000) == 0x200, "IRQ bits %x", lbo_model_mem_irq(5000));
  lbo_model_irq_clear(5000, 0x300);
  CHECK(lbo_model_mem_irq(5001) == 0, "IRQ bit 9 cleared");

  /* A rewrite of the slot clears it, and a single error is corrected and reported once */
  setup_wide();
  lbo_model_table_store(20, 0, 0x3000, 4);
  lbo_model_inject(30, inject_word(0, 0, 1, 70, -1));
  lbo_model_table_store(40, 0, 0x3000, 4);
  wide_job(3, 400, &p, &flag, &adj_void);
  CHECK(p.status == 1 && p.scored == 18 && flag == 0, "schedule CE: status %d", p.status);
  CHECK(lbo_model_mem_count(5000, 0) == 1 && lbo_model_mem_count(5000, 1) == 0, "one CE");
  CHECK(lbo_model_mem_capture(5000, 0, &info, &addr) == 1 &&
            info == (1 | 1 << 4 | 70 << 10) && addr == 0,
        "CE capture %x", info);
  CHECK(next_rec(&reason, &id) < 0, "no record for a CE");

  /* Slot 1 is at or above L, so nothing counts */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(0, 0, 0, 3, 5));
  lbo_model_table_store(11, 0, 0x3020, 4);
  wide_job(4, 400, &p, &flag, &adj_void);
  CHECK(p.status == 1 && flag == 0 && lbo_model_mem_count(5000, 1) == 0, "slot at L");

  /* Dense double error in column 3: no OSD-0 at E0 = 1163, BP's result with I iterations */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(1, 0, 0, 0, 1));
  lbo_model_table_store(11, 0, 0x4018, 1);
  wide_job(5, 400, &p, &flag, &adj_void);
  CHECK(p.status == 4 && p.iters == 1 && p.rank == 0 && p.scored == 0 && flag == 1,
        "dense UE: status %d iters %d", p.status, p.iters);
  CHECK(next_rec(&reason, &id) == 1162 && reason == 11, "dense UE record");
  CHECK(lbo_model_mem_capture(5000, 1, &info, &addr) == 1 && info == (1 | 1 << 1) && addr == 3,
        "dense capture %x %d", info, addr);

  /* Dense column at or above N, and a padding flip that is not stored */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(1, 0, 0, 0, 1));
  lbo_model_table_store(11, 0, 0x4000 + 8 * 20, 1);
  lbo_model_inject(20, inject_word(1, 0, 0, 40, -1));
  lbo_model_table_store(21, 0, 0x4000, 1);
  CHECK(lbo_model_inject_status(22) == 2, "padding flip still applies the injection");
  wide_job(6, 400, &p, &flag, &adj_void);
  CHECK(p.status == 1 && flag == 0 && lbo_model_mem_count(5000, 0) == 0 &&
            lbo_model_mem_count(5000, 1) == 0,
        "dense chunks no reader uses");

  /* Column-store double error in word 0, written after the arm: group 0 does not merge */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(3, 1, 0, 0, 1));
  wide_job(7, 400, &p, &flag, &adj_void);
  CHECK(p.status == 3 && p.scored == 1 && flag == 1, "column store UE at group 0: status %d",
        p.status);
  CHECK(next_rec(&reason, &id) == 1175 && reason == 13, "column store record %d", reason);
  CHECK(lbo_model_mem_capture(5000, 1, &info, &addr) == 1 && info == (1 | 3 << 1) && addr == 0,
        "column store capture %x", info);

  /* The same with the cutoff on merge 0: dropped, so no flag and no report */
  setup_wide();
  lbo_model_inject(10, inject_word(3, 0, 0, 0, 1));
  wide_job(8, 184, &p, &flag, &adj_void);
  CHECK(p.status == 3 && flag == 0 && lbo_model_mem_count(5000, 1) == 0, "merge after cutoff");

  /* Word 1 holds u[8] to u[10], so chunks 0 to 2 count and chunk 3 does not. The arm comes
     after the frame, between the writes of word 0 (u[7] sorted eighth) and word 1. */
  setup_wide();
  wide_job(9, 400, &p, &flag, &adj_void);
  setup_wide();
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  lbo_model_set_delay(400);
  CHECK(lbo_model_frame(10, 1000, 1000, 1001, 0, syn_sv) == 0, "job 10");
  CHECK(lbo_model_cstore_write(0) == 1142 && lbo_model_cstore_write(1) == 1145 &&
            lbo_model_cstore_write(2) == 0,
        "column-store writes at E0 - N - 17 + 8 and E0 - 18: %llu %llu",
        lbo_model_cstore_write(0), lbo_model_cstore_write(1));
  lbo_model_inject(1143, inject_word(3, 0, 2, 5, 6));
  CHECK(pop(&p) == 1 && p.status == 2 && p.scored == 9 && lbo_model_job_mem(&adj_void) == 1,
        "last word, live chunk: status %d scored %d", p.status, p.scored);
  CHECK(next_rec(&reason, &id) == 1176 && reason == 13, "last word record");
  setup_wide();
  CHECK(lbo_model_frame(11, 1000, 1000, 1001, 0, syn_sv) == 0, "job 11");
  lbo_model_inject(1143, inject_word(3, 0, 3, 5, 6));
  CHECK(pop(&p) == 1 && p.status == 1 && lbo_model_job_mem(&adj_void) == 0 &&
            lbo_model_inject_status(2000) == 2,
        "last word, chunk past the live entries: status %d", p.status);

  /* Adjacency: column 2 counts and voids the check, column 13 does not */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(2, 0, 2, 7, 9));
  lbo_model_table_store(11, 0, 0x2000, 8);
  lbo_model_inject(20, inject_word(2, 0, 5, 7, 9));
  lbo_model_table_store(21, 0, 0x2040, 8);
  wide_job(12, 400, &p, &flag, &adj_void);
  CHECK(p.status == 1 && flag == 0 && adj_void == 1, "adjacency UE voids the check");
  lbo_model_set_time(2000);
  CHECK(next_rec(&reason, &id) == 1409 && reason == 12, "adjacency record at E - 1 = R + 9");
  CHECK(lbo_model_mem_count(2000, 1) == 1, "one adjacency UE");

  /* Injection rules: the arm cycle's own write is not injected, a non-covering SCHED unit
     leaves it armed, and a disarm keeps DONE */
  lbo_model_init(512, 256);
  lbo_model_forget_faults();
  lbo_model_inject(100, inject_word(0, 1, 5, 3, -1));
  lbo_model_table_store(100, 1, 0x3000 + 8 * 4, 4);
  lbo_model_table_store(101, 1, 0x3000, 4);
  CHECK(lbo_model_inject_status(102) == 1, "armed after the arm cycle's write and a miss");
  lbo_model_table_store(103, 1, 0x3000 + 8 * 4, 4);
  CHECK(lbo_model_inject_status(103) == 1 && lbo_model_inject_status(104) == 2, "applied at 103");
  lbo_model_inject(110, 0);
  CHECK(lbo_model_inject_status(111) == 2, "disarm keeps DONE");
  lbo_model_inject(120, inject_word(0, 1, 5, 3, -1));
  lbo_model_inject(130, 0);
  lbo_model_table_store(131, 1, 0x3000 + 8 * 4, 4);
  CHECK(lbo_model_inject_status(132) == 0, "disarmed before any write");

  /* Capture clears: an event entering in the clear's own cycle is captured */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(0, 0, 0, 3, 5));
  lbo_model_table_store(11, 0, 0x3000, 4);
  wide_job(13, 400, &p, &flag, &adj_void);
  lbo_model_mem_clear(1013, 1);
  CHECK(lbo_model_mem_capture(1014, 1, &info, &addr) == 1, "clear in the entering cycle");
  lbo_model_mem_clear(1014, 1);
  CHECK(lbo_model_mem_capture(1015, 1, &info, &addr) == 0, "clear after the event");
  lbo_model_forget_faults();
}

/* Backdoor flips of schedule slot 0 of the wide code (L = 1, T_CP = 9). S = 1004, so the
   slot is read at 1004 (C_0 = 1012), 1012 (V_0 = 1021) and 1021 (C_1 = 1030). */
static void test_sched_flip(void)
{
  const struct {
    unsigned long long t;
    int bit1, before, status, iters, flag, record;
  } cases[] = {
      {1003, 5, 1, 4, 0, 1, 1011}, {1004, 5, 0, 4, 0, 1, 1020}, {1011, 5, 0, 4, 0, 1, 1020},
      {1012, 5, 0, 4, 1, 1, 1029}, {1021, 5, 0, 1, 1, 0, -1},   {1012, -1, 0, 1, 1, 0, -1},
  };
  packet_t p;
  int reason, id, info, addr;

  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    setup_wide();
    lbo_model_forget_faults();
    lbo_model_set_delay(400);
    if (cases[c].before) lbo_model_sched_flip(cases[c].t, 0, 0, 0, 3, cases[c].bit1);
    CHECK(lbo_model_frame(30, 1000, 1000, 1001, 0, syn_sv) == 0, "flip %zu: admitted", c);
    if (!cases[c].before) lbo_model_sched_flip(cases[c].t, 0, 0, 0, 3, cases[c].bit1);
    CHECK(pop(&p) == 1 && p.status == cases[c].status && p.iters == cases[c].iters &&
              lbo_model_job_mem(&addr) == cases[c].flag,
          "flip %zu at %llu: status %d iters %d", c, cases[c].t, p.status, p.iters);
    CHECK(next_rec(&reason, &id) == cases[c].record, "flip %zu: record", c);
    CHECK(lbo_model_unpredicted() == 0, "flip %zu: predicted", c);
  }

  /* The CE case reports at C_1, and the next job sees the chunk from its own C_0 */
  CHECK(lbo_model_mem_count(1032, 0) == 1 && lbo_model_mem_count(1031, 0) == 0,
        "CE of a flip counted from C_1 + 2");
  CHECK(lbo_model_mem_capture(5000, 0, &info, &addr) == 1 && info == (1 | 3 << 10) && addr == 0,
        "CE capture of a flip %x", info);
  CHECK(lbo_model_frame(31, 1100, 1100, 1101, 0, syn_sv) == 0, "next job admitted");
  CHECK(pop(&p) == 1 && p.status == 1, "next job corrected");
  CHECK(lbo_model_mem_count(1114, 0) == 2, "next job reports the CE at its C_0");

  /* A second flip of the chunk makes the CE a UE from the pass that reads both */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_set_delay(400);
  CHECK(lbo_model_frame(32, 1000, 1000, 1001, 0, syn_sv) == 0, "two flips: admitted");
  lbo_model_sched_flip(1002, 0, 0, 0, 3, -1);
  lbo_model_sched_flip(1015, 0, 0, 0, 5, -1);
  CHECK(pop(&p) == 1 && p.status == 4 && p.iters == 1, "two flips: status %d", p.status);
  CHECK(lbo_model_mem_count(5000, 0) == 1 && lbo_model_mem_count(5000, 1) == 1,
        "two flips: one CE and one UE");
  CHECK(next_rec(&reason, &id) == 1029 && reason == 10, "two flips: UE record at C_1");

  /* A table write of the unit clears the flips */
  lbo_model_table_store(5000, 0, 0x3000, 4);
  CHECK(lbo_model_frame(33, 6000, 6000, 6001, 0, syn_sv) == 0, "after the rewrite: admitted");
  CHECK(pop(&p) == 1 && p.status == 1 && lbo_model_job_mem(&addr) == 0, "after the rewrite");
  lbo_model_forget_faults();
}

static void test_admission(void)
{
  int reason, id;
  unsigned long long t;
  packet_t p;

  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;

  /* checks in their order */
  setup_wide();
  lbo_model_set_enable(0);
  CHECK(lbo_model_frame(1, 100, 100, 101, 1, syn_sv) == 1, "disabled comes first");
  lbo_model_set_enable(1);
  lbo_model_set_bank_valid(0, 0);
  CHECK(lbo_model_frame(2, 100, 100, 101, 1, syn_sv) == 2, "bank invalid before framing");
  lbo_model_set_bank_valid(0, 1);
  CHECK(lbo_model_frame(3, 100, 100, 101, 1, syn_sv) == 3, "framing");
  CHECK(lbo_model_frame(4, 102, 100, 101, 0, syn_sv) == 4, "future");
  lbo_model_set_delay(16);
  CHECK(lbo_model_frame(5, 100, 100, 101, 0, syn_sv) == 6, "late below T_L + 16");
  lbo_model_set_delay(17);
  CHECK(lbo_model_frame(6, 100, 100, 101, 0, syn_sv) == 0, "R = T_L + 16 is in time");
  for (int want = 1; want <= 6; want++) {
    int got = lbo_model_next_record(&reason, &id, &t);
    int expect = want <= 4 ? want : (want == 5 ? 6 : -1);
    if (want == 6)
      CHECK(got == 0, "no record for an admitted frame");
    else
      CHECK(got == 1 && reason == expect && id == want && t == 101, "record %d: reason %d",
            want, reason);
  }

  /* busy and collision */
  setup_wide();
  lbo_model_set_delay(3000);
  CHECK(lbo_model_frame(10, 1000, 1000, 1001, 0, syn_sv) == 0, "first job");
  CHECK(lbo_model_frame(11, 1000, 1002, 1003, 0, syn_sv) == 7, "same R collides");
  CHECK(lbo_model_frame(12, 1001, 1004, 1005, 0, syn_sv) == 7, "R one later collides");
  CHECK(lbo_model_frame(13, 1002, 1006, 1007, 0, syn_sv) == 0, "R two later is apart");
  CHECK(lbo_model_frame(14, 1100, 1100, 1101, 0, syn_sv) == 5, "both slots busy");
  CHECK(pop(&p) == 1 && p.id == 10 && pop(&p) == 1 && p.id == 13 && pop(&p) == 0,
        "two packets in order");

  /* a slot frees after the H.e check: R + NB + 1 .. + ceil(12/8) + 6 */
  setup_wide();
  lbo_model_set_delay(200);
  CHECK(lbo_model_frame(20, 1000, 1000, 1001, 0, syn_sv) == 0, "job A");
  CHECK(lbo_model_frame(21, 1010, 1010, 1011, 0, syn_sv) == 0, "job B");
  /* A: R 1200, check 1202 .. 1210, slot 0 free from 1211 */
  CHECK(lbo_model_frame(22, 1207, 1207, 1208, 0, syn_sv) == 5, "slot 0 busy at 1210");
  CHECK(lbo_model_frame(23, 1208, 1208, 1209, 0, syn_sv) == 0, "slot 0 free at 1211");

  /* software flush takes both slots, records in slot order */
  setup_wide();
  lbo_model_set_delay(3000);
  CHECK(lbo_model_frame(30, 1000, 1000, 1001, 0, syn_sv) == 0, "flush: job 30");
  CHECK(lbo_model_frame(31, 1010, 1010, 1011, 0, syn_sv) == 0, "flush: job 31");
  lbo_model_flush(2000, 9);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 9 && id == 30 && t == 1999,
        "flush record slot 0");
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 9 && id == 31 && t == 1999,
        "flush record slot 1");
  CHECK(pop(&p) == 0, "flushed jobs send nothing");
  CHECK(lbo_model_frame(32, 1010, 2000, 2001, 0, syn_sv) == 0, "collision reference cleared");

  /* a flush between the decision beat and admission frees the slots first */
  setup_wide();
  lbo_model_set_delay(3000);
  CHECK(lbo_model_frame(40, 1000, 1000, 1001, 0, syn_sv) == 0, "job 40");
  CHECK(lbo_model_frame(41, 1010, 1010, 1011, 0, syn_sv) == 0, "job 41");
  CHECK(lbo_model_frame(42, 1020, 1020, 1021, 0, syn_sv) == 5, "job 42 busy for now");
  lbo_model_flush(1022, 9);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 9 && id == 40,
        "late flush: record 40 first");
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 9 && id == 41,
        "late flush: record 41");
  CHECK(lbo_model_next_record(&reason, &id, &t) == 0, "late flush: 42 not rejected");
  CHECK(pop(&p) == 1 && p.id == 42 && pop(&p) == 0, "late flush: 42 admitted");

  /* a job admitted in the flush cycle survives and starts at once */
  setup_wide();
  lbo_model_set_delay(201);
  CHECK(lbo_model_frame(50, 1000, 1000, 1001, 0, syn_sv) == 0, "job 50");
  lbo_model_flush(1003, 9);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 0, "survivor has no record");
  CHECK(pop(&p) == 1 && p.id == 50 && p.status == 1, "survivor completes: status %d",
        p.status);
}

static void test_bank_switch(void)
{
  packet_t p;
  int reason, id;
  unsigned long long t;

  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  setup_wide();
  CHECK(lbo_model_load_bank(1, case_dir) == 0, "load bank 1");
  lbo_model_set_delay(300);
  CHECK(lbo_model_arm(5000, 900) == 1, "arm refused, bank 1 invalid");
  lbo_model_set_bank_valid(1, 1);
  CHECK(lbo_model_arm(900, 900) == 1, "arm refused, B not later");
  CHECK(lbo_model_arm(5000, 900) == 0, "arm");
  CHECK(lbo_model_arm(6000, 901) == 1, "second arm refused");
  lbo_model_set_delay(100);
  CHECK(lbo_model_select_bank(1) == 1, "select refused while enabled and pending");
  CHECK(lbo_model_frame(60, 4990, 4990, 4991, 0, syn_sv) == 0, "old bank job");
  CHECK(lbo_model_frame(61, 5000, 5000, 5001, 0, syn_sv) == 0, "new bank job");
  CHECK(pop(&p) == 1 && p.id == 60 && p.bank == 0 && p.release == 5290, "job 60 on bank 0");
  CHECK(pop(&p) == 1 && p.id == 61 && p.bank == 1 && p.release == 5300, "job 61 on bank 1");
  /* retired at 5300 with the floor at 5000, so D can be written again */
  CHECK(lbo_model_frame(63, 5600, 5600, 5601, 0, syn_sv) == 0, "after the retire time");
  CHECK(pop(&p) == 1 && p.id == 63 && p.bank == 1 && p.release == 5900, "bank 1 active");
  lbo_model_set_delay(1000);
  CHECK(lbo_model_frame(62, 4999, 5700, 5701, 0, syn_sv) == 6, "below the floor is late");
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 6 && id == 62 && t == 5701,
        "floor record");

  /* a discontinuity flushes job 63 and clears the floor from the cycle after its flush cycle */
  lbo_model_time_step(5800, 100);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 8 && id == 63 && t == 100,
        "time step record");
  CHECK(lbo_model_frame(65, 90, 100, 101, 0, syn_sv) == 6, "floor still set in the flush cycle");
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 6 && id == 65,
        "record of the frame decided in the flush cycle");
  CHECK(lbo_model_frame(64, 90, 101, 102, 0, syn_sv) == 0, "floor cleared");
  CHECK(pop(&p) == 1 && p.id == 64 && p.release == 1090, "job after the step");

  /* a header in the step cycle is bound with the switch still pending, a later one is not */
  setup_wide();
  CHECK(lbo_model_load_bank(1, case_dir) == 0, "load bank 1 again");
  lbo_model_set_bank_valid(1, 1);
  lbo_model_set_delay(300);
  CHECK(lbo_model_arm(9500, 900) == 0, "arm before the step");
  lbo_model_time_step(2000, 9600);
  CHECK(lbo_model_frame(71, 9550, 9600, 9601, 0, syn_sv) == 0 && pop(&p) == 1 && p.bank == 1,
        "step cycle: capture at or after B on the new bank");
  CHECK(lbo_model_frame(72, 9560, 9602, 9603, 0, syn_sv) == 0 && pop(&p) == 1 && p.bank == 0,
        "after the flush cycle: switch cancelled");
}

/* Jobs A (R 1200) and B (R 1210) around a step or a flush. */
static void two_jobs(void)
{
  setup_wide();
  lbo_model_set_delay(200);
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  CHECK(lbo_model_frame(1, 1000, 1000, 1001, 0, syn_sv) == 0, "job A");
  CHECK(lbo_model_frame(2, 1010, 1010, 1011, 0, syn_sv) == 0, "job B");
}

static int record_is(int reason, int id, unsigned long long t)
{
  int got_reason, got_id;
  unsigned long long got_t;
  if (!lbo_model_next_record(&got_reason, &got_id, &got_t)) return 0;
  return got_reason == reason && got_id == id && got_t == t;
}

static void test_step(void)
{
  packet_t p;
  int reason, id;
  unsigned long long t;

  /* step in the header's cycle: A goes out, B is flushed in the next cycle */
  two_jobs();
  lbo_model_time_step(1199, 5000);
  CHECK(record_is(8, 2, 5000), "header cycle: record of B");
  CHECK(lbo_model_next_record(&reason, &id, &t) == 0, "header cycle: no record of A");
  CHECK(pop(&p) == 1 && p.id == 1 && p.release == 1200 && pop(&p) == 0, "header cycle: A only");

  /* A's check ends at 1210 on the old time base, 5010 after the step */
  CHECK(lbo_model_frame(3, 5001, 5002, 5002, 0, syn_sv) == 0, "after step: slot 1 free");
  CHECK(lbo_model_frame(4, 5003, 5004, 5004, 0, syn_sv) == 5, "after step: both busy at 5006");
  CHECK(lbo_model_frame(5, 5008, 5009, 5009, 0, syn_sv) == 0, "after step: slot 0 free at 5011");

  /* step in the cycle before the header */
  two_jobs();
  lbo_model_time_step(1198, 5000);
  CHECK(record_is(8, 1, 5000) && record_is(8, 2, 5000), "before header: both flushed");
  CHECK(pop(&p) == 0, "before header: no packet");

  /* step that lands on R - 1 */
  two_jobs();
  lbo_model_time_step(1100, 1199);
  CHECK(record_is(8, 1, 1199) && record_is(8, 2, 1199), "onto R - 1: both flushed at 1199");
  CHECK(pop(&p) == 0, "onto R - 1: no packet");

  /* step in the cutoff cycle */
  two_jobs();
  lbo_model_time_step(1191, 300);
  CHECK(record_is(8, 1, 300) && record_is(8, 2, 300), "cutoff cycle: both flushed");

  /* step during the packet */
  two_jobs();
  lbo_model_time_step(1200, 7);
  CHECK(record_is(8, 2, 7) && lbo_model_next_record(&reason, &id, &t) == 0,
        "data beat: only B flushed");
  CHECK(pop(&p) == 1 && p.id == 1 && pop(&p) == 0, "data beat: A goes out");

  /* a check that ended before a backward step holds no slot after it */
  setup_wide();
  lbo_model_set_delay(200);
  CHECK(lbo_model_frame(1, 1000, 1000, 1001, 0, syn_sv) == 0, "job A alone");
  lbo_model_time_step(1300, 100);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 0, "back after a check: no record");
  CHECK(lbo_model_frame(10, 105, 106, 106, 0, syn_sv) == 0 &&
            lbo_model_frame(11, 115, 116, 116, 0, syn_sv) == 0,
        "back after a check: both slots free");

  /* decided two cycles before the step: admitted in the step cycle, then flushed */
  setup_wide();
  lbo_model_set_delay(200);
  CHECK(lbo_model_frame(6, 2000, 2000, 2001, 0, syn_sv) == 0, "decided at t - 2");
  lbo_model_time_step(2002, 9000);
  CHECK(lbo_model_last_reason() == 0 && record_is(8, 6, 9000), "decided at t - 2: flushed");

  /* decided in the cycle before the step: late, record ahead of the flush */
  setup_wide();
  lbo_model_set_delay(200);
  CHECK(lbo_model_frame(1, 1000, 1000, 1001, 0, syn_sv) == 0, "job 1");
  CHECK(lbo_model_frame(8, 1020, 1020, 1021, 0, syn_sv) == 0, "job 8 admitted for now");
  lbo_model_time_step(1021, 9000);
  CHECK(lbo_model_last_reason() == 6, "decided at t - 1: late");
  CHECK(record_is(6, 8, 1021) && record_is(8, 1, 9000), "decided at t - 1: records in order");
  CHECK(pop(&p) == 0, "decided at t - 1: no packet");

  /* software flush in A's header cycle: A goes out, B is flushed */
  two_jobs();
  lbo_model_flush(1200, 9);
  CHECK(record_is(9, 2, 1199) && lbo_model_next_record(&reason, &id, &t) == 0,
        "flush on header: record of B only");
  CHECK(pop(&p) == 1 && p.id == 1 && pop(&p) == 0, "flush on header: A goes out");
}

/* BP TRACE */
static void test_trace(void)
{
  static svBitVecVal hd[16], post[160];
  static const char *const rep[] = {"110", "011"};
  char dir[4200];
  snprintf(dir, sizeof(dir), "%s_rep", case_dir);
  CHECK(write_case(dir, "3 2 1 16 4 0", rep, 2, (const int[]){5, 10, 10}, 3) == 0,
        "write trace case");
  lbo_model_init(64, 32);
  CHECK(lbo_model_load_bank(0, dir) == 0, "load trace case");
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  int conv = lbo_model_bp_trace(0, syn_sv, 0, hd, post);
  CHECK(conv == 1 && hd[0] == 0 && post[0] == (5u | 10u << 10 | 10u << 20),
        "trace k 0: conv %d", conv);
  conv = lbo_model_bp_trace(0, syn_sv, 1, hd, post);
  /* P = -5, 15, 20, so column 0 is 0x3fb */
  CHECK(conv == 1 && hd[0] == 1 && post[0] == (0x3fbu | 15u << 10 | 20u << 20),
        "trace k 1: post %08x", post[0]);
}

/* ERASURE MAP */
static svBitVecVal erase_sv[16];

static void set_map(const char *s)
{
  memset(erase_sv, 0, sizeof(erase_sv));
  for (int j = 0; s[j]; j++)
    if (s[j] == '1') erase_sv[j >> 5] |= (svBitVecVal)1 << (j & 31);
}

/* A frame of the wide code captured at t, decided at t + 1, popped. */
static void wide_frame(int id, unsigned long long t, int delay, packet_t *p)
{
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  lbo_model_set_delay(delay);
  lbo_model_set_kind(0, wide_erase);
  CHECK(lbo_model_frame(id, t, t, t + 1, 0, syn_sv) == 0, "erasure job %d admitted", id);
  CHECK(pop(p) == 1, "erasure job %d: no packet", id);
}

static void test_erasure(void)
{
  static const int delays[] = {29, 30, 170, 182, 184, 186, 187, 200, 201, 400};
  static svBitVecVal plain_cor[16];
  packet_t plain, p;

  /* an all-zero map, and map bits at or above N, decode as ERASE clear */
  int differ = 0;
  for (size_t c = 0; c < sizeof(delays) / sizeof(delays[0]); c++) {
    for (int variant = 0; variant < 3; variant++) {
      setup_wide();
      if (variant > 0) set_params2(1, -128, 0);
      set_map("");
      if (variant == 2)
        for (int w = 0; w < 16; w++) erase_sv[w] = w ? 0xffffffffu : 0xfffff000u;
      lbo_model_set_erase(erase_sv);
      wide_frame(40 + variant, 1000, delays[c], variant ? &p : &plain);
      if (!variant) {
        memcpy(plain_cor, cor_sv, sizeof(plain_cor));
      } else if (p.status != plain.status || p.iters != plain.iters || p.rank != plain.rank ||
                 p.scored != plain.scored || memcmp(plain_cor, cor_sv, sizeof(plain_cor))) {
        differ++;
      }
    }
  }
  CHECK(differ == 0, "zero map: %d jobs differ from ERASE clear", differ);

  /* With D 20 the cutoff at 1012 drops C_0, so the job sends the hard decision of ep even
     where ep satisfies the syndrome. A job cannot be cut before S, because the late and
     collision rules keep every cutoff after the BP engine is free. */
  setup_wide();
  set_params2(1, 3, 0);
  set_map("001000100000");
  lbo_model_set_erase(erase_sv);
  wide_frame(50, 1000, 20, &p);
  CHECK(p.status == 4 && p.iters == 0 && sv_is(cor_sv, "110100000000"),
        "cut before C_0, ERASE_LLR 3: status %d", p.status);
  set_params2(1, 0x80, 0);
  set_map("000001000000");
  lbo_model_set_erase(erase_sv);
  wide_frame(51, 2000, 20, &p);
  CHECK(p.status == 4 && sv_is(cor_sv, "111101000000"), "cut before C_0, ERASE_LLR -128");

  /* the map is applied once, and not at all on a bank with ERASE clear */
  wide_frame(52, 3000, 20, &p);
  CHECK(sv_is(cor_sv, "111100000000"), "map emptied by the frame");
  set_params2(0, -128, 0);
  lbo_model_set_erase(erase_sv);
  wide_frame(53, 4000, 20, &p);
  CHECK(sv_is(cor_sv, "111100000000"), "map ignored with ERASE clear");

  /* five negative effective priors satisfy s = 1 at check pass 0 */
  setup_wide();
  set_params2(1, -128, 0);
  set_map("000001000000");
  lbo_model_set_erase(erase_sv);
  wide_frame(54, 1000, 400, &p);
  CHECK(p.status == 0 && p.iters == 0 && sv_is(cor_sv, "111101000000"),
        "convergence at check pass 0: status %d iters %d", p.status, p.iters);

  /* a schedule UE at C_0 sends the hard decision of ep */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(0, 0, 0, 3, 5));
  lbo_model_table_store(11, 0, 0x3000, 4);
  set_params2(1, -1, 0);
  set_map("000000100001");
  lbo_model_set_erase(erase_sv);
  wide_frame(55, 1000, 400, &p);
  CHECK(p.status == 4 && p.iters == 0 && lbo_model_job_mem(&(int){0}) == 1 &&
            sv_is(cor_sv, "111100100001"),
        "schedule UE with a map: status %d", p.status);
  lbo_model_forget_faults();

  /* an ALPHA unit is not a stored RAM write and leaves a dense injection armed */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(1, 0, 0, 0, 1));
  lbo_model_table_store(11, 0, 0x8000, 1);
  CHECK(lbo_model_inject_status(12) == 1, "ALPHA store: injection status %d",
        lbo_model_inject_status(12));
  lbo_model_forget_faults();

  /* an erased column with ERASE_LLR 0 costs nothing */
  setup_wide();
  set_params2(1, 0, 0);
  set_map("000010000000");
  lbo_model_set_erase(erase_sv);
  memset(cor_sv, 0, sizeof(cor_sv));
  cor_sv[0] = 0x10;
  CHECK(lbo_model_cost(0, cor_sv) == 0, "cost of an erased column");
  wide_frame(56, 1000, 400, &p);
  memset(cor_sv, 0, sizeof(cor_sv));
  cor_sv[0] = 0x10;
  CHECK(lbo_model_cost(0, cor_sv) == 20, "cost after the frame emptied the map");
}

/* SCALING SCHEDULE */
static void set_table(const int *alpha)
{
  static svBitVecVal table_sv[8];
  memset(table_sv, 0, sizeof(table_sv));
  for (int k = 0; k < LBO_ITER_LIMIT; k++)
    table_sv[k / 4] |= (svBitVecVal)alpha[k] << (8 * (k % 4));
  lbo_model_set_alpha(0, table_sv);
}

static unsigned post3(int p0, int p1, int p2)
{
  return ((unsigned)p0 & 0x3ffu) | ((unsigned)p1 & 0x3ffu) << 10 | ((unsigned)p2 & 0x3ffu) << 20;
}

static void test_schedule(void)
{
  static svBitVecVal hd[16], post[160];
  static const char *const rep[] = {"110", "011"};
  int table[LBO_ITER_LIMIT];
  char dir[4200];
  snprintf(dir, sizeof(dir), "%s_sched", case_dir);
  CHECK(write_case(dir, "3 2 1 16 8 0", rep, 2, (const int[]){5, 10, 10}, 3) == 0,
        "write schedule case");

  /* alpha 0, 16, 16: nothing moves in pass 0, then the pass-0 messages of alpha 16 */
  lbo_model_init(64, 32);
  CHECK(lbo_model_load_bank(0, dir) == 0, "load schedule case");
  for (int k = 0; k < LBO_ITER_LIMIT; k++) table[k] = k ? 16 : 0;
  set_table(table);
  set_params2(0, 0, 1);
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  int conv = lbo_model_bp_trace(0, syn_sv, 1, hd, post);
  CHECK(conv == 2 && hd[0] == 0 && post[0] == post3(5, 10, 10), "table 0, 16: k 1 conv %d", conv);
  lbo_model_bp_trace(0, syn_sv, 2, hd, post);
  CHECK(hd[0] == 1 && post[0] == post3(-5, 15, 20), "table 0, 16: k 2 post %08x", post[0]);

  /* Syndrome 11 under 16, 0, 16, 8, 16:
     pass 0: m = -10, -5 | -10, -10, so P = -5, -5, 0
     check 1: q = 5, 0 | 5, 10, min1 0 on column 1, pass 1 scales by 0, so P = 5, 10, 10
     check 2 repeats check 0, pass 2 repeats pass 0
     check 3: as check 1, pass 3 by 8: m = 0, -2 | -5, -2, so P = 5, 3, 8
     check 4: q = 5, 5 | 8, 10, pass 4 by 16: m = -5, -5 | -10, -8, so P = 0, -5, 2
     check 5 converges on column 1 */
  static const int steps[] = {16, 0, 16, 8, 16};
  for (int k = 0; k < LBO_ITER_LIMIT; k++) table[k] = k < 5 ? steps[k] : 16;
  set_table(table);
  syn_sv[0] = 3;
  static const int expect[6][3] = {{5, 10, 10}, {-5, -5, 0}, {5, 10, 10},
                                   {-5, -5, 0}, {5, 3, 8},   {0, -5, 2}};
  for (int k = 0; k <= 5; k++) {
    conv = lbo_model_bp_trace(0, syn_sv, k, hd, post);
    CHECK(conv == 5 && post[0] == post3(expect[k][0], expect[k][1], expect[k][2]),
          "table 16, 0, 16, 8, 16: k %d conv %d post %08x", k, conv, post[0]);
  }
  CHECK(hd[0] == 2, "table 16, 0, 16, 8, 16: hard decision 010");

  /* the PARAM alpha of 16 converges at check 2 on the same syndrome */
  set_params2(0, 0, 0);
  conv = lbo_model_bp_trace(0, syn_sv, 2, hd, post);
  CHECK(conv == 2 && hd[0] == 2 && post[0] == post3(5, -5, 5), "ASCHED clear: conv %d", conv);

  /* in the core, with 8 iterations: converged at 5 on column 1 */
  make_code(3, 2, rep, (const int[]){5, 10, 10}, 16, 8, 0);
  code.asched = 1;
  memcpy(code.alpha_sched, table, sizeof(table));
  uint64_t syn[LBO_MW] = {3};
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.status == 0 && res.conv == 5 && res.iters == 5 && cor_is(res.cor, "010"),
        "core schedule: status %d conv %d", res.status, res.conv);
  code.iters = 4;
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.conv == -1 && res.iters == 4, "core schedule, I = 4: conv %d", res.conv);
}

/* GENERATED CASES */
static uint64_t rng_state = 0x243f6a8885a308d3ULL;

static uint64_t rng_next(void)
{
  uint64_t z = (rng_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static void check_case(const char *dir)
{
  uint64_t err[LBO_NW], syn[LBO_MW], check[LBO_MW];
  if (lbo_load_code(&code, dir)) {
    CHECK(0, "cannot load %s", dir);
    return;
  }
  static lbo_result_t plain;
  static int ep[LBO_N_LIMIT];
  uint64_t erase[LBO_NW];
  int bad = 0, sched_differ = 0;
  for (int sample = 0; sample < 200; sample++) {
    memset(err, 0, sizeof(err));
    memset(syn, 0, sizeof(syn));
    for (int j = 0; j < code.n; j++)
      if (rng_next() % 1000 < 60) {
        err[j >> 6] |= (uint64_t)1 << (j & 63);
        for (int t = 0; t < code.col_deg[j]; t++) syn[code.col_row[j][t] >> 6] ^=
            (uint64_t)1 << (code.col_row[j][t] & 63);
      }
    lbo_fx_decode(&code, code.prior, syn, &plain);
    code.asched = 1;
    for (int k = 0; k < LBO_ITER_LIMIT; k++) code.alpha_sched[k] = code.alpha;
    lbo_fx_decode(&code, code.prior, syn, &res);
    code.asched = 0;
    if (memcmp(&plain, &res, sizeof(res))) sched_differ++;

    /* the odd samples erase about one column in eight, with ERASE_LLR 0 */
    memset(erase, 0, sizeof(erase));
    if (sample & 1)
      for (int j = 0; j < code.n; j++)
        if (rng_next() % 8 == 0) erase[j >> 6] |= (uint64_t)1 << (j & 63);
    code.erase = 1;
    code.erase_llr = 0;
    lbo_effective_prior(&code, erase, ep);
    code.erase = 0;
    lbo_fx_decode(&code, ep, syn, &res);
    memset(check, 0, sizeof(check));
    for (int j = 0; j < code.n; j++)
      if (res.cor[j >> 6] >> (j & 63) & 1)
        for (int t = 0; t < code.col_deg[j]; t++) check[code.col_row[j][t] >> 6] ^=
            (uint64_t)1 << (code.col_row[j][t] & 63);
    if (memcmp(check, syn, sizeof(syn)) || res.cost > res.cost_osd0 || res.status == 5 ||
        res.rank > code.m)
      bad++;
  }
  CHECK(bad == 0, "%s: %d of 200 samples break H e = s or the cost rule", dir, bad);
  CHECK(sched_differ == 0, "%s: %d of 200 samples differ under a constant ALPHA table", dir,
        sched_differ);
}

static int walk_cases(const char *root)
{
  int found = 0;
  DIR *builds = opendir(root);
  if (!builds) return 0;
  struct dirent *b;
  while ((b = readdir(builds))) {
    if (b->d_name[0] == '.') continue;
    char build_dir[4200];
    snprintf(build_dir, sizeof(build_dir), "%s/%s", root, b->d_name);
    DIR *codes = opendir(build_dir);
    if (!codes) continue;
    struct dirent *c;
    while ((c = readdir(codes))) {
      if (c->d_name[0] == '.') continue;
      char dir[8400], params[8500];
      struct stat st;
      snprintf(dir, sizeof(dir), "%s/%s", build_dir, c->d_name);
      snprintf(params, sizeof(params), "%s/params.txt", dir);
      if (stat(params, &st) != 0) continue;
      check_case(dir);
      found++;
    }
    closedir(codes);
  }
  closedir(builds);
  return found;
}

int main(int argc, char **argv)
{
  /* case folders go beside the program */
  const char *slash = strrchr(argv[0], '/');
  int len = slash ? (int)(slash - argv[0]) : 1;
  snprintf(case_dir, sizeof(case_dir), "%.*s/selftest_wide", len, slash ? argv[0] : ".");
  if (write_case(case_dir, "12 1 1 0 1 4", wide, 1, wide_prior, 12)) {
    printf("cannot write %s\n", case_dir);
    return 1;
  }

  test_bp();
  test_osd();
  test_sort();
  test_trace();
  test_erasure();
  test_schedule();
  test_cutoff();
  test_engines();
  test_admission();
  test_bank_switch();
  test_step();
  test_memory();
  test_sched_flip();

  if (argc > 1) {
    int found = walk_cases(argv[1]);
    printf("%d generated cases checked in %s\n", found, argv[1]);
    CHECK(found > 0, "no generated cases in %s", argv[1]);
  }

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
