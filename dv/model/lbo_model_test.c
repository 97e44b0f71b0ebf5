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
#define COL_SV (LBO_N_LIMIT / 32)       /* words of a column vector over DPI */
#define POST_SV (10 * LBO_N_LIMIT / 32)  /* words of the posteriors over DPI */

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
  for (int w = 2; w < COL_SV; w++)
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

  /* Alpha 12 scales min2 = 10 of check 0 to 7.5. A bank of N <= N_OSD takes the floor, so
     P0 = 7 - 7 = 0 is no error after one iteration. A wider bank rounds to 8, and P0 = -1. */
  make_code(3, 2, rep, (const int[]){7, 10, 10}, 12, 1, 0);
  syn[0] = bits_from("10");
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.conv == -1, "alpha 12, N <= N_OSD: conv %d", res.conv);
  code.n_osd = 2;
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.conv == 1 && cor_is(res.cor, "100"), "alpha 12, N > N_OSD: conv %d", res.conv);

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

/* RESTRICTED OSD */
/* Two checks, columns 0 and 3 on check 0, columns 1 and 2 on check 1, OSD on the first two
   sorted columns. Worked by hand from the sort and span rules. */
static void test_restricted(void)
{
  static const char *const pairs[] = {"1001", "0110"};
  uint64_t syn[LBO_MW] = {0};
  const struct {
    int post[4];
    const char *syndrome;
    int status, rank, k_count;
    const char *cor;
    const char *what;
  } cases[] = {
      {{4, 4, 4, 4}, "11", 1, 2, 0, "1100", "one bin, OSD columns 0 and 1"},
      {{4, 8, 7, 4}, "11", 1, 2, 0, "1010", "bin 34 pushes column 1 past N_OSD"},
      {{4, 8, 8, 4}, "11", 5, 1, 1, "0000", "s in the span of H, not of columns 0 and 3"},
      {{5, 4, 4, 3}, "11", 5, 1, 1, "0000", "tie across N_OSD keeps column 0, drops 1"},
      {{5, 4, 4, 3}, "10", 1, 1, 1, "0001", "cost tie keeps OSD-0 on column 3"},
      {{-5, 4, 4, -3}, "11", 5, 1, 1, "1001", "status 5 sends the hard decision"},
  };

  make_code(4, 2, pairs, (const int[]){5, 5, 5, 5}, 16, 1, 16);
  code.n_osd = 2;
  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    syn[0] = bits_from(cases[c].syndrome);
    lbo_fx_osd(&code, code.prior, cases[c].post, syn, &res);
    CHECK(res.status == cases[c].status && res.rank == cases[c].rank &&
              res.k_nonpivot == cases[c].k_count && cor_is(res.cor, cases[c].cor),
          "restricted: %s: status %d rank %d K %d", cases[c].what, res.status, res.rank,
          res.k_nonpivot);
  }

  /* a cheaper column outside the OSD columns is never flipped */
  make_code(4, 2, pairs, (const int[]){5, 5, 5, 1}, 16, 1, 16);
  code.n_osd = 2;
  syn[0] = bits_from("10");
  lbo_fx_osd(&code, code.prior, (const int[]){0, 8, 8, 8}, syn, &res);
  CHECK(res.status == 1 && res.rank == 2 && cor_is(res.cor, "1000") && res.cost == 5,
        "restricted: column 3 outside stays 0, cost %g", res.cost);
  code.n_osd = 4;
  lbo_fx_osd(&code, code.prior, (const int[]){0, 8, 8, 8}, syn, &res);
  CHECK(res.status == 1 && cor_is(res.cor, "0001") && res.cost == 1,
        "unrestricted: column 3 wins, cost %g", res.cost);

  /* a flip with prior 3 on column 0 beats OSD-0 on column 3 */
  make_code(4, 2, pairs, (const int[]){3, 5, 5, 5}, 16, 1, 16);
  code.n_osd = 2;
  lbo_fx_osd(&code, code.prior, (const int[]){5, 4, 4, 3}, syn, &res);
  CHECK(res.status == 1 && res.k_nonpivot == 1 && res.scored == 2 && cor_is(res.cor, "1000") &&
            res.cost == 3,
        "restricted: weight-1 flip wins, cost %g", res.cost);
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
static svBitVecVal cor_sv[COL_SV];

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

/* WINDOW BANKS */
static int carry_is(const uint64_t *carry, uint64_t low)
{
  if (carry[0] != low) return 0;
  for (int w = 1; w < LBO_MW; w++)
    if (carry[w]) return 0;
  return 1;
}

static void test_carry_rule(void)
{
  static const char *const rows[] = {"110000", "011000", "001100", "000110"};
  static const int prior[6] = {10, 10, 10, 10, 10, 10};
  uint64_t cor[LBO_NW] = {0};
  uint64_t carry[LBO_MW] = {0};

  make_code(6, 4, rows, prior, 16, 4, 4);
  cor[0] = bits_from("010010");

  lbo_model_carry_update(&code, 6, 0, cor, carry);
  CHECK(carry_is(carry, 0xb), "H e over every column, no shift: %llx",
        (unsigned long long)carry[0]);

  memset(carry, 0, sizeof(carry));
  lbo_model_carry_update(&code, 2, 1, cor, carry);
  CHECK(carry_is(carry, 0x1), "NC 2 takes column 1 alone, SH 1 drops row 0: %llx",
        (unsigned long long)carry[0]);

  memset(carry, 0, sizeof(carry));
  carry[0] = 0x8;
  lbo_model_carry_update(&code, 6, 2, cor, carry);
  CHECK(carry_is(carry, 0x0), "K xor H e_C then SH 2: %llx", (unsigned long long)carry[0]);

  memset(carry, 0, sizeof(carry));
  carry[0] = 0x4;
  lbo_model_carry_update(&code, 6, 1, cor, carry);
  CHECK(carry_is(carry, 0x7), "row i takes row i + 1 and the top row clears: %llx",
        (unsigned long long)carry[0]);

  memset(carry, 0, sizeof(carry));
  lbo_model_carry_update(&code, 100, 0, cor, carry);
  CHECK(carry_is(carry, 0xb), "NC above N reads N: %llx", (unsigned long long)carry[0]);

  for (int sh = 4; sh <= 9; sh += 5) {
    carry[0] = 0xf;
    lbo_model_carry_update(&code, 6, sh, cor, carry);
    CHECK(carry_is(carry, 0x0), "SH %d at or above M clears K", sh);
  }

  memset(carry, 0, sizeof(carry));
  carry[0] = 0x30;
  carry[2] = 1;
  lbo_model_carry_update(&code, 6, 0, cor, carry);
  CHECK(carry_is(carry, 0xb), "rows of K at or above M are dropped: %llx",
        (unsigned long long)carry[0]);

  memset(cor, 0, sizeof(cor));
  memset(carry, 0, sizeof(carry));
  carry[0] = 0x6;
  lbo_model_carry_update(&code, 1, 0, cor, carry);
  CHECK(carry_is(carry, 0x6), "a zero correction with SH 0 keeps K");
}

static void window_bank(int nc, int sh)
{
  CHECK(lbo_model_set_param3_word(0, 8) == 0, "PARAM3 WINDOW taken");
  CHECK(lbo_model_set_param5_word(0, (unsigned long long)sh << 16 | (unsigned)nc) == 0,
        "PARAM5 NC %d SH %d taken", nc, sh);
}

static int window_frame(int id, unsigned long long capture, unsigned long long last, int start,
                        int raw)
{
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = (svBitVecVal)raw;
  lbo_model_set_start(start);
  return lbo_model_frame(id, capture, capture, last, 0, syn_sv);
}

static void test_window_jobs(void)
{
  int reason, id, nb;
  unsigned long long t;
  svBitVecVal syn[8], carry[8];
  packet_t p;

  /* PARAM words */
  setup_wide();
  CHECK(lbo_model_set_param3_word(0, 9) == 1, "PARAM3 with SOFT and WINDOW refused");
  CHECK(lbo_model_set_param5_word(0, 0) == 1, "PARAM5 NC 0 refused");
  CHECK(lbo_model_set_param5_word(0, 65) == 1, "PARAM5 NC above N_MAX refused");
  CHECK(lbo_model_set_param5_word(0, 64 | 33ULL << 16) == 1, "PARAM5 SH above M_MAX refused");
  CHECK(lbo_model_set_param5_word(0, 64 | 32ULL << 16) == 0, "PARAM5 at its limits taken");
  window_bank(4, 0);
  lbo_model_set_params3(0, 1, 0, 0);
  CHECK(window_frame(1, 1000, 1001, 1, 1) == 0, "SOFT not set over WINDOW");

  /* Reason 14 after reset, START on a plain bank */
  setup_wide();
  CHECK(window_frame(1, 1000, 1001, 1, 1) == 3, "START on a plain bank is framing");
  window_bank(4, 0);
  CHECK(window_frame(2, 1010, 1011, 0, 1) == 14, "chain broken after reset");
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 3 && id == 1, "record 3");
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 14 && id == 2 && t == 1011,
        "record 14");

  /* START, its commit of columns 0 to 3, and a successor cut off before its BP starts.
     Job 1: A 1003, R 1201, check 1202 .. 1210, sweep complete with columns 0, 1 and 2 */
  lbo_model_set_delay(201);
  CHECK(window_frame(3, 1000, 1001, 1, 1) == 0 && lbo_model_chain() == 1, "START admitted");

  /* Job 2: A 1013, T_K 1211, S 1212 after its cutoff 1203 */
  CHECK(window_frame(4, 1010, 1011, 0, 1) == 0, "successor admitted");

  lbo_model_set_delay(400);
  CHECK(window_frame(5, 1200, 1201, 0, 1) == 5, "both slots busy at 1203");
  CHECK(lbo_model_chain() == 0, "a rejected window frame breaks the chain");
  CHECK(window_frame(6, 1230, 1231, 0, 1) == 14, "reason 14 after the rejection");
  CHECK(window_frame(7, 1240, 1241, 1, 0) == 0, "START mends the chain");

  CHECK(pop(&p) == 1 && p.id == 3 && p.status == 1 && sv_is(cor_sv, "111000000000"),
        "START job: status %d", p.status);
  CHECK(lbo_model_job_window(&nb, syn, carry) == 1 && nb == 1 && syn[0] == 1 && carry[0] == 0,
        "START job decodes raw: syndrome %x carry %x", syn[0], carry[0]);
  CHECK(pop(&p) == 1 && p.id == 4 && p.status == 4 && p.iters == 0 &&
            sv_is(cor_sv, "111100000000"),
        "successor cut off before BP: status %d iters %d", p.status, p.iters);
  CHECK(lbo_model_job_window(&nb, syn, carry) == 1 && syn[0] == 0 && carry[0] == 1,
        "successor takes K = 1: syndrome %x carry %x", syn[0], carry[0]);
  CHECK(pop(&p) == 1 && p.id == 7, "START after the break");
  CHECK(lbo_model_job_window(&nb, syn, carry) == 1 && syn[0] == 0 && carry[0] == 0,
        "START decodes raw 0");

  /* A waiting successor whose BP starts at T_K + 1 and converges on s = raw xor K = 0 */
  setup_wide();
  window_bank(4, 0);
  lbo_model_set_delay(201);
  CHECK(window_frame(10, 1000, 1001, 1, 1) == 0, "START");
  lbo_model_set_delay(400);
  CHECK(window_frame(11, 1010, 1011, 0, 1) == 0, "waiting successor");
  CHECK(pop(&p) == 1 && pop(&p) == 1 && p.id == 11 && p.status == 0 && p.iters == 0 &&
            p.release == 1410,
        "successor converges at C_0: status %d", p.status);

  /* A window frame admitted in the flush cycle of a software flush: 14 without START */
  setup_wide();
  window_bank(12, 0);
  lbo_model_set_delay(300);
  CHECK(window_frame(20, 1000, 1001, 1, 1) == 0, "START before the flush");
  CHECK(window_frame(21, 1100, 1101, 0, 1) == 0, "successor before the flush");
  lbo_model_flush(1103, 9);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 14 && id == 21,
        "the rejection of the admission cycle comes first: reason %d job %d", reason, id);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 1 && reason == 9 && id == 20,
        "then the flush record of slot 0");
  CHECK(pop(&p) == 0, "nothing left");
  CHECK(window_frame(22, 1200, 1201, 1, 1) == 0, "START after the flush");
  lbo_model_flush(1203, 9);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 0, "START in the flush cycle survives");
  CHECK(pop(&p) == 1 && p.id == 22, "START survivor sent");
  CHECK(lbo_model_chain() == 1, "the START admission wins over the flush");

  /* PB of a window job is NB = ceil(NC'/64), 1 here, in the collision rule */
  setup_wide();
  window_bank(4, 0);
  lbo_model_set_delay(300);
  CHECK(window_frame(30, 1000, 1001, 1, 1) == 0, "START");
  CHECK(window_frame(31, 1001, 1003, 0, 1) == 7, "R one later collides");
  CHECK(window_frame(32, 1002, 1005, 1, 1) == 0, "R two later is apart");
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

/* N = 100 on the small build, five checks on blocks of 20 columns, all priors 10 and alpha 0,
   so perm is the identity and the OSD columns 0 to 63 leave out block 4 and hold rank 4.
   L = 20: BP starts at 1004, C_1 = 1087, H = 1088, E0 = H + 104 / 4 + 64 + 64 + 40 = 1282,
   merge x at 1295 + x, K = 60, G = 8 + 15 = 23, C = 1 + 60 + 28, every pair scored by group
   11. Check 4 is outside the OSD span. */
static void test_restricted_job(void)
{
  static char rows_text[5][101];
  static const char *rows[5];
  static int prior[100];
  char dir[4200];
  const struct {
    const char *syndrome;
    int delay, status, rank, scored;
    const char *cor;
  } cases[] = {
      {"10000", 290, 4, 0, 0, ""},      {"10000", 291, 3, 4, 1, "1"},
      {"10000", 325, 2, 4, 89, "1"},    {"10000", 326, 1, 4, 89, "1"},
      {"00001", 290, 4, 0, 0, ""},      {"00001", 291, 5, 4, 0, ""},
  };
  packet_t p;

  for (int i = 0; i < 5; i++) {
    for (int j = 0; j < 100; j++) rows_text[i][j] = j / 20 == i ? '1' : '0';
    rows_text[i][100] = 0;
    rows[i] = rows_text[i];
  }
  for (int j = 0; j < 100; j++) prior[j] = 10;
  snprintf(dir, sizeof(dir), "%s_restricted", case_dir);
  if (write_case(dir, "100 5 20 0 1 8", rows, 5, prior, 100)) {
    CHECK(0, "cannot write %s", dir);
    return;
  }
  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    lbo_model_init(128, 32);
    CHECK(lbo_model_load_bank(0, dir) == 0, "restricted job: load");
    lbo_model_set_bank_valid(0, 1);
    lbo_model_set_enable(1);
    lbo_model_set_delay(cases[c].delay);
    memset(syn_sv, 0, sizeof(syn_sv));
    syn_sv[0] = (svBitVecVal)bits_from(cases[c].syndrome);
    CHECK(lbo_model_frame(3, 1000, 1000, 1001, 0, syn_sv) == 0 && pop(&p) == 1 &&
              p.status == cases[c].status && p.iters == 1 && p.rank == cases[c].rank &&
              p.scored == cases[c].scored && sv_is(cor_sv, cases[c].cor),
          "restricted job s %s D %d: status %d rank %d scored %d", cases[c].syndrome,
          cases[c].delay, p.status, p.rank, p.scored);
  }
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

  /* DELAY takes its whole 16-bit field, and a value past it is not a register value */
  setup_wide();
  lbo_model_set_delay(65535);
  CHECK(lbo_model_frame(20, 1000, 1000, 1001, 0, syn_sv) == 0 && pop(&p) == 1 &&
            p.release == 1000ULL + 65535 && p.status == 1,
        "D 65535: release %llu status %d", p.release, p.status);
  setup_wide();
  lbo_model_set_delay(65536);
  CHECK(lbo_model_frame(21, 1000, 1000, 1001, 0, syn_sv) == 0 && pop(&p) == 1 &&
            p.release == 1000ULL + 3072,
        "D 65536 ignored: release %llu", p.release);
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

/* COLLISION REFERENCE ACROSS A FLUSH */
/* A hard bank of 2,048 columns and one check, so PB = 32. Job A has D = 41 and its header
   at 1041, and the reference after it is 1041 + 1 + 32 = 1074. */
static char long_dir[4200];

static void setup_long(int window)
{
  lbo_model_init(4096, 256);
  CHECK(lbo_model_load_bank(0, long_dir) == 0, "load the long case");
  lbo_model_set_bank_valid(0, 1);
  lbo_model_set_enable(1);
  if (window) {
    CHECK(lbo_model_set_param3_word(0, 8) == 0, "long case: WINDOW taken");
    CHECK(lbo_model_set_param5_word(0, 64) == 0, "long case: NC 64 taken");
  }
  memset(syn_sv, 0, sizeof(syn_sv));
}

static int long_frame(int id, unsigned long long capture, int delay)
{
  lbo_model_set_delay(delay);
  return lbo_model_frame(id, capture, capture, capture + 1, 0, syn_sv);
}

static void long_job_a(void)
{
  setup_long(0);
  CHECK(long_frame(1, 1000, 41) == 0, "job A admitted");
}

static int pop_is(int id, unsigned long long release)
{
  packet_t p;
  return pop(&p) == 1 && p.id == id && p.release == release;
}

static void test_spared_packet(void)
{
  packet_t p;
  int reason, id;
  unsigned long long t;

  /* software flush in h + 1 and B decided there with R = T_L + 16 */
  long_job_a();
  lbo_model_flush(1042, 9);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 0, "flush in h + 1: A spared");
  CHECK(long_frame(2, 1041, 17) == 7 && record_is(7, 2, 1042), "flush in h + 1: B collides");
  CHECK(pop_is(1, 1041) && pop(&p) == 0, "flush in h + 1: A alone");

  /* a frame released exactly at the reference is apart */
  long_job_a();
  lbo_model_flush(1042, 9);
  CHECK(long_frame(2, 1041, 32) == 7, "flush in h + 1: R 1073 collides");
  CHECK(long_frame(3, 1043, 31) == 0, "flush in h + 1: R 1074 is apart");
  CHECK(pop_is(1, 1041) && pop_is(3, 1074), "flush in h + 1: A, then the frame at 1074");

  /* flush in a later beat, the last beat and after the packet */
  long_job_a();
  lbo_model_flush(1072, 9);
  CHECK(long_frame(2, 1056, 17) == 7, "flush in beat 31: R 1073 collides");
  long_job_a();
  lbo_model_flush(1073, 9);
  CHECK(long_frame(2, 1073, 17) == 0 && lbo_model_next_record(&reason, &id, &t) == 0,
        "flush in the last beat: no reference");
  CHECK(pop_is(1, 1041) && pop_is(2, 1090), "flush in the last beat: both packets");

  /* step in the header cycle: the reference moves with the cycle, to 6033 */
  long_job_a();
  lbo_model_time_step(1040, 6000);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 0, "step in h: A spared");
  CHECK(long_frame(2, 6001, 17) == 7 && record_is(7, 2, 6002), "step in h: B collides");
  CHECK(long_frame(3, 6003, 29) == 7, "step in h: R 6032 collides");
  CHECK(long_frame(4, 6005, 28) == 0, "step in h: R 6033 is apart");
  CHECK(pop_is(1, 1041) && pop_is(4, 6033), "step in h: A, then the frame at 6033");

  /* backward step in the third data beat, cycle h + 3 at 400, reference 430 */
  long_job_a();
  lbo_model_time_step(1043, 400);
  CHECK(lbo_model_next_record(&reason, &id, &t) == 0, "step in a data beat: A spared");
  CHECK(long_frame(2, 401, 17) == 7 && record_is(7, 2, 402), "step in a data beat: B collides");
  CHECK(long_frame(3, 405, 25) == 0, "step in a data beat: R 430 is apart");

  /* backward step after the packet ended: the old reference would reject B */
  long_job_a();
  lbo_model_time_step(1080, 500);
  CHECK(long_frame(2, 501, 17) == 0, "step after the packet: no reference");
  CHECK(pop_is(1, 1041) && pop_is(2, 518), "step after the packet: both packets");

  /* the reference of a flushed job is dropped: X (R 1210, reference 1243) goes, A stays */
  long_job_a();
  CHECK(long_frame(5, 1010, 200) == 0, "job X admitted behind A");
  lbo_model_flush(1042, 9);
  CHECK(record_is(9, 5, 1041), "X flushed");
  CHECK(long_frame(7, 1043, 100) == 0, "R 1143 would collide only with X");
  CHECK(pop_is(1, 1041) && pop_is(7, 1143) && pop(&p) == 0, "A, then the frame at 1143");

  /* the same under a step in the header cycle */
  long_job_a();
  CHECK(long_frame(5, 1010, 200) == 0, "step: job X admitted behind A");
  lbo_model_time_step(1040, 6000);
  CHECK(record_is(8, 5, 6000), "step: X flushed");
  CHECK(long_frame(7, 6001, 100) == 0, "step: a frame past 6033 is admitted");

  /* a window job sends NB = 1 beat but gathers 32 words, so a flush in h + 5 still sets
     the reference to 1074 */
  setup_long(1);
  lbo_model_set_start(1);
  CHECK(long_frame(10, 1000, 41) == 0, "window job A admitted");
  lbo_model_flush(1046, 9);
  lbo_model_set_start(1);
  CHECK(long_frame(11, 1047, 17) == 7 && record_is(7, 11, 1048),
        "window gather: B collides after the packet");
  lbo_model_set_start(1);
  CHECK(long_frame(12, 1049, 25) == 0, "window gather: R 1074 is apart");
  CHECK(pop_is(10, 1041) && pop_is(12, 1074), "window gather: both packets");

  /* a frame admitted in f sets the reference afterwards: X (R 1050) is flushed and S
     (R 1099, reference 1132) survives */
  setup_long(0);
  CHECK(long_frame(5, 1000, 50) == 0, "flush with a survivor: job X");
  CHECK(long_frame(20, 1039, 60) == 0, "flush with a survivor: job S");
  lbo_model_flush(1042, 9);
  CHECK(record_is(9, 5, 1041) && lbo_model_next_record(&reason, &id, &t) == 0,
        "flush with a survivor: X flushed, S survives");
  CHECK(long_frame(21, 1043, 88) == 7 && record_is(7, 21, 1044),
        "flush with a survivor: R 1131 collides with S");
  CHECK(long_frame(22, 1045, 87) == 0, "flush with a survivor: R 1132 is apart");
  CHECK(pop_is(20, 1099) && pop_is(22, 1132), "flush with a survivor: S, then the frame");

  /* Later tests that do not load a bank expect the wide case in bank 0 */
  setup_wide();
}

/* BP TRACE */
static void test_trace(void)
{
  static svBitVecVal hd[COL_SV], post[POST_SV];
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
static svBitVecVal erase_sv[COL_SV];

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
  static svBitVecVal plain_cor[COL_SV];
  packet_t plain, p;

  /* an all-zero map, and map bits at or above N, decode as ERASE clear */
  int differ = 0;
  for (size_t c = 0; c < sizeof(delays) / sizeof(delays[0]); c++) {
    for (int variant = 0; variant < 3; variant++) {
      setup_wide();
      if (variant > 0) set_params2(1, -128, 0);
      set_map("");
      if (variant == 2)
        for (int w = 0; w < COL_SV; w++) erase_sv[w] = w ? 0xffffffffu : 0xfffff000u;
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
  static svBitVecVal hd[COL_SV], post[POST_SV];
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
  int bad = 0, sched_differ = 0, restricted_inconsistent = 0;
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
    /* Status 5 is only possible when OSD is restricted, and then sends the BP decision */
    if (res.status == 5 && code.n > code.n_osd) {
      restricted_inconsistent++;
      continue;
    }
    if (memcmp(check, syn, sizeof(syn)) || res.cost > res.cost_osd0 || res.status == 5 ||
        res.rank > code.m)
      bad++;
  }
  if (restricted_inconsistent)
    printf("%s: %d of 200 samples outside the span of the OSD columns\n", dir,
           restricted_inconsistent);
  CHECK(bad == 0, "%s: %d of 200 samples break H e = s or the cost rule", dir, bad);
  CHECK(sched_differ == 0, "%s: %d of 200 samples differ under a constant ALPHA table", dir,
        sched_differ);
}

/* SOFT SYNDROMES */
static svBitVecVal soft_sv[64];
static svBitVecVal flips_sv[8];

static void set_soft(const int *values, int m)
{
  memset(soft_sv, 0, sizeof(soft_sv));
  for (int i = 0; i < m; i++) soft_sv[i / 4] |= (svBitVecVal)(uint8_t)values[i] << (8 * (i % 4));
  lbo_model_set_soft(soft_sv);
}

/* Parity of H e, bit i for check i. */
static void parity_of(const lbo_code_t *c, const uint64_t *e, uint64_t *out)
{
  memset(out, 0, sizeof(uint64_t) * LBO_MW);
  for (int j = 0; j < c->n; j++)
    if (e[j >> 6] >> (j & 63) & 1)
      for (int t = 0; t < c->col_deg[j]; t++)
        out[c->col_row[j][t] >> 6] ^= (uint64_t)1 << (c->col_row[j][t] & 63);
}

static void test_soft_split(void)
{
  static const int8_t values[6] = {0, 1, -1, 63, 127, -128};
  static const int want_mu[6] = {0, 1, 1, 63, 63, 63};
  uint64_t syn[LBO_MW];
  int mu[LBO_M_LIMIT];
  lbo_soft_split(6, values, syn, mu);
  CHECK(syn[0] == 0x24 && syn[1] == 0, "soft split: syndrome %llx", (unsigned long long)syn[0]);
  for (int i = 0; i < 6; i++)
    CHECK(mu[i] == want_mu[i], "soft split: v %d gives mu %d", values[i], mu[i]);
}

static void test_soft_bp(void)
{
  static const char *const rep[] = {"110", "011"};
  uint64_t syn[LBO_MW] = {0};
  lbo_result_t hard;

  /* mu 0 on check 0: it sends zero messages and flips itself after one pass */
  make_code(3, 2, rep, (const int[]){5, 10, 10}, 16, 4, 0);
  code.soft = 1;
  syn[0] = bits_from("10");
  lbo_fx_decode_soft(&code, code.prior, syn, (const int[]){0, 63}, &res);
  CHECK(res.status == 0 && res.conv == 1 && cor_is(res.cor, "000") && res.flips[0] == 1,
        "mu 0: status %d conv %d flips %llx", res.status, res.conv,
        (unsigned long long)res.flips[0]);
  lbo_fx_decode(&code, code.prior, syn, &hard);
  CHECK(hard.status == 0 && cor_is(hard.cor, "100") && hard.flips[0] == 0,
        "mu 0: the hard job corrects column 0");

  /* a small mu is the cheaper explanation, so the job converges only through its flip */
  make_code(3, 2, rep, (const int[]){20, 20, 20}, 16, 4, 0);
  code.soft = 1;
  lbo_fx_decode_soft(&code, code.prior, syn, (const int[]){3, 40}, &res);
  CHECK(res.status == 0 && res.conv == 1 && cor_is(res.cor, "000") && res.flips[0] == 1,
        "flip only: status %d conv %d", res.status, res.conv);
  uint64_t parity[LBO_MW];
  parity_of(&code, res.cor, parity);
  CHECK((parity[0] ^ res.flips[0]) == syn[0], "flip only: H e xor f = s");

  /* soft clear, or mu NULL, decodes as hard */
  code.soft = 0;
  lbo_fx_decode_soft(&code, code.prior, syn, (const int[]){3, 40}, &res);
  lbo_fx_decode(&code, code.prior, syn, &hard);
  CHECK(!memcmp(&res, &hard, sizeof(res)), "soft clear decodes as hard");
  code.soft = 1;
  lbo_fx_decode_soft(&code, code.prior, syn, NULL, &res);
  CHECK(!memcmp(&res, &hard, sizeof(res)), "mu NULL decodes as hard");

  /* a check with no edges: s 1 is a measurement error, found at iteration 1 */
  static const char *const gap[] = {"110", "000"};
  make_code(3, 2, gap, (const int[]){5, 10, 10}, 16, 4, 0);
  code.soft = 1;
  syn[0] = bits_from("01");
  lbo_fx_decode_soft(&code, code.prior, syn, (const int[]){40, 10}, &res);
  CHECK(res.status == 0 && res.conv == 1 && res.flips[0] == 2 && cor_is(res.cor, "000"),
        "no edges: status %d conv %d flips %llx", res.status, res.conv,
        (unsigned long long)res.flips[0]);
  code.soft = 0;
  lbo_fx_decode(&code, code.prior, syn, &res);
  CHECK(res.status == 5, "no edges, hard: status %d", res.status);

  /* ASCHED: alpha_0 of 0 gives m_s 0, so the flip waits for iteration 2 */
  code.soft = 1;
  code.asched = 1;
  for (int k = 0; k < LBO_ITER_LIMIT; k++) code.alpha_sched[k] = k == 0 ? 0 : 16;
  lbo_fx_decode_soft(&code, code.prior, syn, (const int[]){40, 10}, &res);
  CHECK(res.status == 0 && res.conv == 2 && res.flips[0] == 2, "ASCHED soft: conv %d", res.conv);
  /* alpha_1 = 4: m_s = -floor(4 x 63 / 16) = -15 against mu 10 */
  for (int k = 0; k < LBO_ITER_LIMIT; k++) code.alpha_sched[k] = k == 1 ? 4 : 0;
  lbo_fx_decode_soft(&code, code.prior, syn, (const int[]){40, 10}, &res);
  CHECK(res.status == 0 && res.conv == 2, "ASCHED soft, alpha_1 4: conv %d", res.conv);
  lbo_fx_decode_soft(&code, code.prior, syn, (const int[]){40, 16}, &res);
  CHECK(res.conv == -1 && res.flips[0] == 0 && res.status == 5,
        "ASCHED soft, alpha_1 4, mu 16: conv %d status %d", res.conv, res.status);
  code.asched = 0;

  /* unconverged soft job: OSD takes s xor f_I, which is consistent where s is not */
  static const char *const gap3[] = {"110", "011", "000"};
  make_code(3, 3, gap3, (const int[]){5, 10, 10}, 8, 1, 4);
  code.soft = 1;
  syn[0] = bits_from("101");
  lbo_fx_decode_soft(&code, code.prior, syn, (const int[]){63, 63, 10}, &res);
  parity_of(&code, res.cor, parity);
  CHECK(res.conv == -1 && res.status == 1 && res.flips[0] == 4 && parity[0] == 1 &&
            cor_is(res.cor, "100"),
        "OSD on s': status %d flips %llx", res.status, (unsigned long long)res.flips[0]);
}

/* The soft BP against plain BP on H with one more column per check, the syndrome node of
   that check with prior mu. The trace of both banks must agree at every k. Returns 0 for a
   code that has no room for the extra columns. */
static int soft_vs_augmented(const char *dir)
{
  static lbo_code_t base;
  static const char *rows[LBO_M_LIMIT];
  static char row_text[LBO_M_LIMIT][LBO_N_LIMIT + 1];
  static int aug_prior[LBO_N_LIMIT];
  static int table[LBO_ITER_LIMIT];
  static svBitVecVal hd_s[COL_SV], post_s[POST_SV], hd_a[COL_SV], post_a[POST_SV], alpha_sv[8];
  char aug_dir[8600], params[200];
  int values[LBO_M_LIMIT], mu[LBO_M_LIMIT];
  int differ = 0, flips_seen = 0, converged = 0;

  if (lbo_load_code(&base, dir)) {
    CHECK(0, "%s: cannot load", dir);
    return 0;
  }
  int n = base.n, m = base.m;
  /* Kept to the 512 columns of release 1.4 for run time */
  if (n + m > 512) return 0;
  for (int i = 0; i < m; i++) {
    if (base.row_deg[i] >= LBO_ROW_WEIGHT) return 0;
    for (int j = 0; j < n + m; j++) row_text[i][j] = '0';
    for (int t = 0; t < base.row_deg[i]; t++) row_text[i][base.row_col[i][t]] = '1';
    row_text[i][n + i] = '1';
    row_text[i][n + m] = 0;
    rows[i] = row_text[i];
  }
  snprintf(aug_dir, sizeof(aug_dir), "%s_augmented", case_dir);
  snprintf(params, sizeof(params), "%d %d %d %d %d %d", n + m, m, base.sched_len, base.alpha,
           base.iters, base.lambda);

  lbo_model_init(LBO_N_LIMIT, LBO_M_LIMIT);
  CHECK(lbo_model_load_bank(0, dir) == 0, "%s: load", dir);
  lbo_model_set_params3(0, 1, 0, 0);
  for (int sample = 0; sample < 60; sample++) {
    uint64_t e[LBO_NW] = {0};
    uint64_t s[LBO_MW];
    int asched = sample % 3 == 2;

    /* data errors, measurement errors and readout values */
    for (int j = 0; j < n; j++)
      if (rng_next() % 100 < 4) e[j >> 6] |= (uint64_t)1 << (j & 63);
    parity_of(&base, e, s);
    for (int i = 0; i < m; i++) {
      int bit = (int)(s[i >> 6] >> (i & 63) & 1);
      int wrong = rng_next() % 100 < 8;
      int mag = (int)(rng_next() % 8 == 0 ? 128 : (wrong ? rng_next() % 12 : rng_next() % 80));
      int v = (bit ^ wrong) ? -mag : (mag > 127 ? 127 : mag);
      values[i] = v;
      mu[i] = v < 0 ? (-v > 63 ? 63 : -v) : (v > 63 ? 63 : v);
    }
    for (int k = 0; k < LBO_ITER_LIMIT; k++) table[k] = (int)(rng_next() % 17);
    memset(alpha_sv, 0, sizeof(alpha_sv));
    for (int k = 0; k < LBO_ITER_LIMIT; k++) alpha_sv[k / 4] |= (svBitVecVal)table[k] << (8 * (k % 4));

    for (int j = 0; j < n; j++) aug_prior[j] = base.prior[j];
    for (int i = 0; i < m; i++) aug_prior[n + i] = mu[i];
    if (write_case(aug_dir, params, rows, m, aug_prior, n + m) ||
        lbo_model_load_bank(1, aug_dir)) {
      CHECK(0, "%s: augmented case", dir);
      return 0;
    }
    for (int b = 0; b < 2; b++) {
      lbo_model_set_params2(b, 0, 0, asched);
      lbo_model_set_alpha(b, alpha_sv);
    }
    set_soft(values, m);
    memset(syn_sv, 0, sizeof(syn_sv));
    for (int i = 0; i < m; i++)
      if (values[i] < 0) syn_sv[i >> 5] |= (svBitVecVal)1 << (i & 31);

    for (int k = 0; k <= base.iters; k++) {
      int conv_s = lbo_model_bp_trace(0, syn_sv, k, hd_s, post_s);
      lbo_model_trace_flips(flips_sv);
      int conv_a = lbo_model_bp_trace(1, syn_sv, k, hd_a, post_a);
      int bad = conv_s != conv_a;
      for (int j = 0; j < n && !bad; j++) {
        int bs = hd_s[j >> 5] >> (j & 31) & 1, ba = hd_a[j >> 5] >> (j & 31) & 1;
        unsigned ps = 0, pa = 0;
        for (int b = 0; b < 10; b++) {
          ps |= (post_s[(10 * j + b) >> 5] >> ((10 * j + b) & 31) & 1u) << b;
          pa |= (post_a[(10 * j + b) >> 5] >> ((10 * j + b) & 31) & 1u) << b;
        }
        bad = bs != ba || ps != pa;
      }
      for (int i = 0; i < m && !bad; i++) {
        int f = flips_sv[i >> 5] >> (i & 31) & 1;
        int c = n + i;
        bad = f != (int)(hd_a[c >> 5] >> (c & 31) & 1);
        flips_seen += f;
      }
      if (bad) differ++;
      if (k == 0 && conv_s >= 0) converged++;
    }
  }
  CHECK(differ == 0, "%s: %d soft traces differ from the syndrome-node graph", dir, differ);
  CHECK(flips_seen > 0 && converged > 0, "%s: soft traces with no flip (%d) or no convergence",
        dir, flips_seen);
  return 1;
}

/* Soft decodes to completion: H e xor f = s where BP converged, H e = s xor f_I where OSD
   ran, and every check of mu 63 keeps f = 0. */
static void soft_cross_check(const char *dir)
{
  static lbo_code_t c;
  static int8_t values[LBO_M_LIMIT];
  int mu[LBO_M_LIMIT];
  int bad = 0, osd = 0, conv = 0, inconsistent = 0, hard_differ = 0;
  if (lbo_load_code(&c, dir)) return;
  c.soft = 1;
  for (int sample = 0; sample < 150; sample++) {
    uint64_t e[LBO_NW] = {0}, s[LBO_MW], parity[LBO_MW];
    int all63 = sample % 5 == 4;
    /* about 3 data errors and 2 measurement errors, a wrong reading has a small mu */
    for (int j = 0; j < c.n; j++)
      if (rng_next() % (uint64_t)c.n < 3) e[j >> 6] |= (uint64_t)1 << (j & 63);
    parity_of(&c, e, s);
    for (int i = 0; i < c.m; i++) {
      int wrong = rng_next() % (uint64_t)c.m < 2;
      int bit = (int)(s[i >> 6] >> (i & 63) & 1) ^ wrong;
      int mag = (int)(wrong ? rng_next() % 24 : 16 + rng_next() % 48);
      if (all63) mag = 63 + (int)(rng_next() % 66);
      values[i] = (int8_t)(bit ? -mag : (mag > 127 ? 127 : mag));
    }
    lbo_soft_split(c.m, values, s, mu);
    c.lambda = sample % 17;
    c.osd_e = sample & 1;
    c.order = sample % 5;
    lbo_fx_decode_soft(&c, c.prior, s, mu, &res);
    parity_of(&c, res.cor, parity);
    for (int x = 0; x < LBO_MW; x++) parity[x] ^= res.flips[x];
    if (res.status == 0 || res.status == 1) {
      if (memcmp(parity, s, sizeof(parity))) bad++;
    } else if (res.status == 5) {
      inconsistent++;
    } else {
      bad++;
    }
    if (res.cost > res.cost_osd0) bad++;
    osd += res.status == 1;
    conv += res.status == 0;
    if (all63) {
      lbo_result_t hard;
      lbo_fx_decode(&c, c.prior, s, &hard);
      if (memcmp(&hard, &res, sizeof(res))) hard_differ++;
    }
  }
  CHECK(bad == 0, "%s: %d soft decodes break H e xor f = s or the cost rule", dir, bad);
  CHECK(hard_differ == 0, "%s: %d jobs with every mu 63 differ from hard", dir, hard_differ);
  CHECK(osd > 0 && conv > 0, "%s: soft samples reach OSD %d times, converge %d times", dir, osd,
        conv);
  if (inconsistent) printf("%s: %d of 150 soft samples have s xor f_I outside the span\n", dir,
                           inconsistent);
}

/* EXHAUSTIVE SWEEP, AGAINST A PLAIN ENUMERATION */
/* The test's own lists: every k-set of 0 to 15, sorted by the highest position at which
   two sets differ. */
static int ref_sets[5][1820][4];
static int ref_count[5];

static int colex_less(const int *a, const int *b, int k)
{
  for (int p = k - 1; p >= 0; p--)
    if (a[p] != b[p]) return a[p] < b[p];
  return 0;
}

static void ref_lists(void)
{
  for (int k = 1; k <= 4; k++) {
    int idx[4];
    ref_count[k] = 0;
    for (int p = 0; p < k; p++) idx[p] = p;
    for (;;) {
      memcpy(ref_sets[k][ref_count[k]++], idx, sizeof(idx));
      int p = k - 1;
      while (p >= 0 && idx[p] == 16 - k + p) p--;
      if (p < 0) break;
      idx[p]++;
      for (int q = p + 1; q < k; q++) idx[q] = idx[q - 1] + 1;
    }
    /* insertion sort by the colexicographic rule */
    for (int x = 1; x < ref_count[k]; x++)
      for (int y = x; y > 0 && colex_less(ref_sets[k][y], ref_sets[k][y - 1], k); y--) {
        int tmp[4];
        memcpy(tmp, ref_sets[k][y], sizeof(tmp));
        memcpy(ref_sets[k][y], ref_sets[k][y - 1], sizeof(tmp));
        memcpy(ref_sets[k][y - 1], tmp, sizeof(tmp));
      }
  }
}

static int choose(int n, int k)
{
  if (k < 0 || k > n) return 0;
  long r = 1;
  for (int i = 0; i < k; i++) r = r * (n - i) / (i + 1);
  return (int)r;
}

static void test_colex(void)
{
  static const int sizes[5] = {1, 16, 120, 560, 1820};
  ref_lists();
  for (int k = 1; k <= 4; k++) {
    CHECK(ref_count[k] == sizes[k], "L_%d has %d sets", k, ref_count[k]);
    int inside = 1;
    for (int lam = 0; lam <= 16; lam++)
      for (int t = 0; t < ref_count[k]; t++)
        if ((ref_sets[k][t][k - 1] < lam) != (t < choose(lam, k))) inside = 0;
    CHECK(inside, "L_%d: the sets inside lambda' are its first C(lambda', %d)", k, k);
  }
  CHECK(ref_sets[2][0][0] == 0 && ref_sets[2][0][1] == 1 && ref_sets[2][1][0] == 0 &&
            ref_sets[2][1][1] == 2 && ref_sets[2][2][0] == 1 && ref_sets[2][2][1] == 2 &&
            ref_sets[2][3][0] == 0 && ref_sets[2][3][1] == 3,
        "L_2 starts {0,1}, {0,2}, {1,2}, {0,3}");
}

/* Plain OSD on a code of at most 64 columns and 64 checks: sort, pivots by the span test,
   then every candidate in the fixed order, each solved for its pivot columns. Returns -1 for
   an inconsistent syndrome, else the candidate count, with the winner, its weight and index,
   and whether a later candidate of another weight has the winning cost. */
typedef struct {
  uint64_t cor;
  int cost, cost0, weight, index, cross_tie, rank, k_count;
} plain_t;

static int plain_bin(int p)
{
  int q = p >= 0 ? p / 4 : -((-p + 3) / 4);
  return (q < -32 ? -32 : (q > 31 ? 31 : q)) + 32;
}

/* Columns in ascending bin order, ties by index */
static void plain_sort(int n, const int *post, int *perm)
{
  int sorted = 0;
  for (int bin = 0; bin < 64; bin++)
    for (int j = 0; j < n; j++)
      if (plain_bin(post[j]) == bin) perm[sorted++] = j;
}

/* Reduces v by the rows so far and returns the pivot combination it took */
static uint64_t plain_reduce(uint64_t *v, const uint64_t *basis, const uint64_t *lead,
                             const uint64_t *comb, int rank)
{
  uint64_t mix = 0;
  for (int r = 0; r < rank; r++)
    if (*v & lead[r]) {
      *v ^= basis[r];
      mix ^= comb[r];
    }
  return mix;
}

/* Pair t of the weight-2 flips in lexicographic order */
static void plain_pair(int t, int *set)
{
  int a = 0, rest = t;
  while (rest >= 15 - a) {
    rest -= 15 - a;
    a++;
  }
  set[0] = a;
  set[1] = a + 1 + rest;
}

/* Error vector of the w flips in set and the pivots that solve the rest. What the pivots
   leave of the syndrome goes to left, nonzero when it is outside the column space. */
static uint64_t plain_vector(const lbo_code_t *c, uint64_t s, const int *u, const int *set, int w,
                             const uint64_t *basis, const uint64_t *lead, const uint64_t *comb,
                             const int *pivots, int rank, uint64_t *left)
{
  uint64_t target = s, e = 0, mix;
  for (int f = 0; f < w; f++) {
    target ^= c->col_bits[u[set[f]]][0];
    e |= (uint64_t)1 << u[set[f]];
  }
  mix = plain_reduce(&target, basis, lead, comb, rank);
  for (int r = 0; r < rank; r++)
    if (mix >> r & 1) e |= (uint64_t)1 << pivots[r];
  *left = target;
  return e;
}

static int plain_cost(const lbo_code_t *c, uint64_t e)
{
  int cost = 0;
  for (int j = 0; j < c->n; j++)
    if (e >> j & 1) cost += c->prior[j];
  return cost;
}

static int plain_osd(const lbo_code_t *c, const int *post, uint64_t s, int osd_e, int order,
                     plain_t *out)
{
  int perm[64], u[64], pivots[64];
  uint64_t basis[64], comb[64], lead[64];
  int rank = 0, k_count = 0, n = c->n;

  plain_sort(n, post, perm);

  for (int p = 0; p < n; p++) {
    int col = perm[p];
    uint64_t v = c->col_bits[col][0];
    uint64_t mix = plain_reduce(&v, basis, lead, comb, rank);
    if (!v) {
      u[k_count++] = col;
      continue;
    }
    basis[rank] = v;
    lead[rank] = v & -v;
    comb[rank] = mix | (uint64_t)1 << rank;
    pivots[rank++] = col;
  }
  out->rank = rank;
  out->k_count = k_count;

  int lam = c->lambda < k_count ? c->lambda : k_count;
  int best = 0, index = 0, have = 0;
  for (int w = 0; w <= 4; w++) {
    int count;
    if (!osd_e) count = w == 0 ? 1 : (w == 1 ? k_count : (w == 2 ? ref_count[2] : 0));
    else count = w == 0 ? 1 : (w <= order ? ref_count[w] : 0);
    for (int t = 0; t < count; t++) {
      int set[4];
      if (w == 1 && !osd_e) {
        set[0] = t;
      } else if (w == 2 && !osd_e) {
        plain_pair(t, set);
        if (set[1] >= lam) continue;
      } else if (w > 0) {
        memcpy(set, ref_sets[w][t], sizeof(set));
        if (set[w - 1] >= lam) continue;
      }
      uint64_t target;
      uint64_t e = plain_vector(c, s, u, set, w, basis, lead, comb, pivots, rank, &target);
      if (target) return -1;
      int cost = plain_cost(c, e);
      if (!have || cost < best) {
        best = cost;
        out->cor = e;
        out->weight = w;
        out->index = index;
        out->cross_tie = 0;
        have = 1;
      } else if (cost == best && w != out->weight) {
        out->cross_tie = 1;
      }
      if (index == 0) out->cost0 = cost;
      index++;
    }
  }
  out->cost = best;
  return index;
}

static void test_sweep_enumeration(void)
{
  int bad = 0, samples = 0, inconsistent = 0, cross_ties = 0, empty = 0;
  int by_weight[5] = {0};
  plain_t want;

  memset(&want, 0, sizeof(want));
  for (int sample = 0; sample < 3000; sample++) {
    int n = 5 + (int)(rng_next() % 20);
    int m = 2 + (int)(rng_next() % 8);
    static char text[LBO_M_LIMIT][LBO_N_LIMIT + 1];
    static const char *rows[LBO_M_LIMIT];
    int prior[LBO_N_LIMIT], post[LBO_N_LIMIT];
    for (int i = 0; i < m; i++) {
      memset(text[i], '0', (size_t)n);
      text[i][n] = 0;
      rows[i] = text[i];
    }
    int row_weight[LBO_M_LIMIT] = {0};
    for (int j = 0; j < n; j++) {
      int w = 1 + (int)(rng_next() % 3);
      for (int x = 0; x < w; x++) {
        int i = (int)(rng_next() % (uint64_t)m);
        if (text[i][j] == '1' || row_weight[i] == LBO_ROW_WEIGHT) continue;
        text[i][j] = '1';
        row_weight[i]++;
      }
    }
    int spread = sample % 3 == 0 ? 1 : 6;
    for (int j = 0; j < n; j++) {
      prior[j] = (int)(rng_next() % (uint64_t)(spread + 4)) - 2;
      post[j] = (int)(rng_next() % 61) - 20;
    }
    int lambda = (int)(rng_next() % 17);
    make_code(n, m, rows, prior, 16, 4, lambda);
    code.osd_e = sample % 4 != 3;
    code.order = (int)(rng_next() % 5);
    uint64_t s = rng_next() & (((uint64_t)1 << m) - 1);
    uint64_t syn[LBO_MW] = {s};
    lbo_fx_osd(&code, code.prior, post, syn, &res);
    int count = plain_osd(&code, post, s, code.osd_e, code.order, &want);
    samples++;
    if (count < 0) {
      inconsistent++;
      if (res.status != 5 || res.rank != want.rank) bad++;
      continue;
    }
    int groups = 0;
    int lam = lambda < want.k_count ? lambda : want.k_count;
    if (code.osd_e)
      for (int w = 1; w <= code.order; w++) groups += (choose(lam, w) + 7) / 8;
    else
      groups = (want.k_count + 7) / 8 + 15;
    empty += groups == 0;
    if (res.status != 1 || res.rank != want.rank || res.k_nonpivot != want.k_count ||
        res.candidates != count || res.scored != count || res.groups != groups ||
        res.cost != want.cost || res.cost_osd0 != want.cost0 || res.cor[0] != want.cor) {
      bad++;
      if (bad <= 3)
        printf("sweep sample %d: status %d K %d/%d C %d/%d G %d/%d cost %g/%d cor %llx/%llx\n",
               sample, res.status, res.k_nonpivot, want.k_count, res.candidates, count,
               res.groups, groups, res.cost, want.cost, (unsigned long long)res.cor[0],
               (unsigned long long)want.cor);
    }
    by_weight[want.weight]++;
    cross_ties += want.cross_tie;
  }
  CHECK(bad == 0, "sweep: %d of %d samples differ from the plain enumeration", bad, samples);
  CHECK(by_weight[3] > 0 && by_weight[4] > 0 && cross_ties > 0 && empty > 0 && inconsistent > 0,
        "sweep samples: weight-3 winners %d, weight-4 %d, ties across weights %d, empty %d, "
        "inconsistent %d",
        by_weight[3], by_weight[4], cross_ties, empty, inconsistent);
}

static void test_sweep_counts(void)
{
  static const char *const row20[] = {"11111111110000000000", "00000000001111111111"};
  static const int flat[20] = {5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5};
  static const int full_groups[5] = {0, 2, 17, 87, 315};
  static const int full_count[5] = {1, 17, 137, 697, 2517};
  int post[20] = {0};
  uint64_t syn[LBO_MW] = {1};

  /* K = 18 at every lambda, so lambda' = lambda */
  for (int w = 0; w <= 4; w++) {
    make_code(20, 2, row20, flat, 16, 1, 16);
    code.osd_e = 1;
    code.order = w;
    lbo_fx_osd(&code, code.prior, post, syn, &res);
    CHECK(res.k_nonpivot == 18 && res.groups == full_groups[w] &&
              res.candidates == full_count[w] && res.scored == full_count[w],
          "lambda 16, w %d: G %d C %d scored %d", w, res.groups, res.candidates, res.scored);
  }
  int formula_bad = 0;
  for (int lambda = 0; lambda <= 16; lambda++)
    for (int w = 0; w <= 4; w++) {
      make_code(20, 2, row20, flat, 16, 1, lambda);
      code.osd_e = 1;
      code.order = w;
      lbo_fx_osd(&code, code.prior, post, syn, &res);
      int count = 1, groups = 0;
      for (int k = 1; k <= w; k++) {
        count += choose(lambda, k);
        groups += (choose(lambda, k) + 7) / 8;
      }
      if (res.candidates != count || res.groups != groups || res.scored != count ||
          res.status != 1)
        formula_bad++;
    }
  CHECK(formula_bad == 0, "candidate and group counts: %d of 85 differ", formula_bad);

  /* lambda' = K below lambda: K = 2 */
  static const char *const row3[] = {"111"};
  make_code(3, 1, row3, flat, 16, 1, 16);
  code.osd_e = 1;
  code.order = 4;
  lbo_fx_osd(&code, code.prior, post, syn, &res);
  CHECK(res.k_nonpivot == 2 && res.candidates == 4 && res.groups == 2 && res.scored == 4,
        "lambda' 2: C %d G %d", res.candidates, res.groups);

  /* full rank: lambda' = 0 is an empty sweep with OSD-0 */
  static const char *const eye[] = {"10", "01"};
  make_code(2, 2, eye, flat, 16, 1, 16);
  code.osd_e = 1;
  code.order = 4;
  syn[0] = 3;
  lbo_fx_osd(&code, code.prior, post, syn, &res);
  CHECK(res.status == 1 && res.k_nonpivot == 0 && res.groups == 0 && res.scored == 1 &&
            res.candidates == 1 && cor_is(res.cor, "11"),
        "lambda' 0: status %d G %d scored %d", res.status, res.groups, res.scored);

  /* ties across weights: on one check of four columns with pivot column 0, {u2} gives
     {3} and {u1, u2} gives {0, 2, 3}, both at cost -3, and the weight-1 candidate wins */
  static const char *const row4[] = {"1111"};
  int post4[4] = {0, 0, 0, 0};
  make_code(4, 1, row4, (const int[]){2, 5, -2, -3}, 16, 1, 16);
  code.osd_e = 1;
  code.order = 3;
  syn[0] = 1;
  lbo_fx_osd(&code, code.prior, post4, syn, &res);
  CHECK(res.cost == -3 && cor_is(res.cor, "0001"), "tie across weights: cost %g", res.cost);
}

/* TIMING OF SOFT JOBS AND OF THE EXHAUSTIVE SWEEP */
static char soft_dir[4200];
static const char *const wide2[] = {"111111111111", "000000000000"};

static void setup_soft(int delay)
{
  lbo_model_init(64, 32);
  CHECK(lbo_model_load_bank(0, soft_dir) == 0, "load soft case");
  lbo_model_set_params3(0, 1, 0, 0);
  lbo_model_set_bank_valid(0, 1);
  lbo_model_set_enable(1);
  lbo_model_set_delay(delay);
  set_soft((const int[]){40, -10}, 2);
  memset(syn_sv, 0, sizeof(syn_sv));
}

static int soft_frame(int id, unsigned long long capture, unsigned long long t_last)
{
  lbo_model_set_kind(1, 0);
  return lbo_model_frame(id, capture, capture, t_last, 0, syn_sv);
}

static void test_soft_jobs(void)
{
  packet_t p;
  snprintf(soft_dir, sizeof(soft_dir), "%s_soft", case_dir);
  CHECK(write_case(soft_dir, "12 2 1 16 4 4", wide2, 2, wide_prior, 12) == 0,
        "write soft case");

  /* S 1004, V_0 1021, C_1 1030: converged with f_1 = 01, cut after V_0 with the same
     flips, cut before V_0 with none */
  static const struct {
    int delay, status, iters, flips;
  } cuts[] = {{29, 4, 0, 0}, {30, 4, 1, 2}, {38, 4, 1, 2}, {39, 0, 1, 2}, {400, 0, 1, 2}};
  for (size_t c = 0; c < sizeof(cuts) / sizeof(cuts[0]); c++) {
    setup_soft(cuts[c].delay);
    CHECK(soft_frame(1, 1000, 1001) == 0, "soft D %d admitted", cuts[c].delay);
    int fb = -1;
    CHECK(pop(&p) == 1 && (fb = lbo_model_job_flips(flips_sv)) == 1 &&
              p.status == cuts[c].status && p.iters == cuts[c].iters &&
              flips_sv[0] == (svBitVecVal)cuts[c].flips && sv_is(cor_sv, "111100000000"),
          "soft D %d: status %d iters %d FB %d flips %x", cuts[c].delay, p.status, p.iters, fb,
          flips_sv[0]);
  }

  /* the same bank hard: FB 0 and the syndrome argument decides */
  setup_soft(400);
  lbo_model_set_params3(0, 0, 0, 0);
  syn_sv[0] = 2;
  lbo_model_set_kind(0, 0);
  CHECK(lbo_model_frame(2, 1000, 1000, 1001, 0, syn_sv) == 0, "hard job on the soft case");
  CHECK(pop(&p) == 1 && lbo_model_job_flips(flips_sv) == 0 && flips_sv[0] == 0 &&
            p.status == 5,
        "hard job: status %d", p.status);

  /* kind bits against the bound bank, after disabled and bank invalid */
  int kind_bad = 0;
  for (int bank_kind = 0; bank_kind < 4; bank_kind++)
    for (int frame_kind = 0; frame_kind < 4; frame_kind++) {
      setup_soft(400);
      lbo_model_set_params3(0, bank_kind & 1, 0, 0);
      lbo_model_set_params2(0, bank_kind >> 1, 0, 0);
      lbo_model_set_kind(frame_kind & 1, frame_kind >> 1);
      int reason = lbo_model_frame(3, 1000, 1000, 1001, 0, syn_sv);
      if (reason != (bank_kind == frame_kind ? 0 : 3)) kind_bad++;
    }
  CHECK(kind_bad == 0, "kind bits: %d of 16 pairings decided wrongly", kind_bad);
  setup_soft(400);
  lbo_model_set_enable(0);
  lbo_model_set_kind(0, 1);
  CHECK(lbo_model_frame(4, 1000, 1000, 1001, 0, syn_sv) == 1, "kind: disabled first");
  lbo_model_set_enable(1);
  lbo_model_set_bank_valid(0, 0);
  lbo_model_set_kind(0, 1);
  CHECK(lbo_model_frame(5, 1000, 1000, 1001, 0, syn_sv) == 2, "kind: bank invalid first");
  lbo_model_set_bank_valid(0, 1);
  CHECK(lbo_model_frame(6, 1000, 1000, 1001, 0, syn_sv) == 3, "kind bits reset by the frame");

  /* collision with PB 2: R + 2 collides, R + 3 is apart */
  setup_soft(3000);
  CHECK(soft_frame(10, 1000, 1001) == 0, "soft collision: first job");
  CHECK(soft_frame(11, 1002, 1003) == 7, "soft: R + 2 collides");
  CHECK(soft_frame(12, 1003, 1005) == 0, "soft: R + 3 is apart");

  /* H.e checks: A R 1200, Q 1203, E 1211. B R 1203, Q = E_A + 1 = 1212, E 1220 */
  setup_soft(200);
  CHECK(soft_frame(20, 1000, 1001) == 0 && soft_frame(21, 1003, 1011) == 0, "soft: A and B");
  CHECK(lbo_model_phases(1202) >> LBO_PH_PACKET & 1, "soft: flip beat at R + 2");
  CHECK(!(lbo_model_phases(1202) >> LBO_PH_CHECK & 1) && (lbo_model_phases(1203) >> LBO_PH_CHECK & 1),
        "soft: check starts at R + PB + 1");
  CHECK(soft_frame(22, 1100, 1209) == 5, "soft: slot 0 busy at 1211");
  CHECK(soft_frame(23, 1101, 1210) == 0, "soft: slot 0 free at 1212");
  CHECK(soft_frame(24, 1110, 1218) == 5, "soft: slot 1 busy at 1220");
  CHECK(soft_frame(25, 1113, 1219) == 0, "soft: slot 1 free at 1221");

  /* hard: the same check has PB 1 */
  setup_wide();
  lbo_model_set_delay(200);
  syn_sv[0] = 1;
  CHECK(lbo_model_frame(30, 1000, 1000, 1001, 0, syn_sv) == 0, "hard job for PB");
  CHECK(!(lbo_model_phases(1202) >> LBO_PH_PACKET & 1) && (lbo_model_phases(1202) >> LBO_PH_CHECK & 1),
        "hard: check starts at R + 2");
}

static void test_sweep_jobs(void)
{
  packet_t p;

  /* wide code, K 11, lambda 4: w 4 has G 4, merges 1176 .. 1179, candidates 16 */
  static const char *const osd0 = "100000000000";
  static const char *const pair = "111000000000";
  static const struct {
    int order, lambda, delay, status, scored;
    const char *cor;
  } cuts[] = {
      {4, 4, 184, 3, 1, osd0},     {4, 4, 185, 2, 5, osd0},     {4, 4, 186, 2, 11, pair},
      {4, 4, 187, 2, 15, pair},    {4, 4, 188, 1, 16, pair},    {4, 4, 400, 1, 16, pair},
      {0, 4, 184, 3, 1, osd0},     {0, 4, 185, 1, 1, osd0},     {4, 0, 184, 3, 1, osd0},
      {4, 0, 185, 1, 1, osd0},     {4, 16, 255, 2, 560, pair},  {4, 16, 256, 1, 562, pair},
      {3, 16, 400, 1, 232, pair},  {1, 4, 185, 1, 5, osd0},     {2, 4, 171, 4, 0, "111100000000"},
  };
  for (size_t c = 0; c < sizeof(cuts) / sizeof(cuts[0]); c++) {
    setup_wide();
    lbo_model_set_params(0, 0, 1, cuts[c].lambda);
    lbo_model_set_params3(0, 0, 1, cuts[c].order);
    lbo_model_set_delay(cuts[c].delay);
    memset(syn_sv, 0, sizeof(syn_sv));
    syn_sv[0] = 1;
    CHECK(lbo_model_frame(1, 1000, 1000, 1001, 0, syn_sv) == 0, "E job admitted");
    CHECK(pop(&p) == 1 && p.status == cuts[c].status && p.scored == cuts[c].scored &&
              sv_is(cor_sv, cuts[c].cor),
          "E w %d lambda %d D %d: status %d scored %d", cuts[c].order, cuts[c].lambda,
          cuts[c].delay, p.status, p.scored);
  }

  /* ORDER 5 is refused, and the bank keeps its PARAM3 */
  setup_wide();
  lbo_model_set_params3(0, 0, 1, 0);
  lbo_model_set_params3(0, 0, 1, 5);
  lbo_model_set_delay(400);
  syn_sv[0] = 1;
  CHECK(lbo_model_frame(2, 1000, 1000, 1001, 0, syn_sv) == 0 && pop(&p) == 1 && p.scored == 1,
        "ORDER 5 refused: scored %d", p.scored);

  /* PARAM3 survives a table load and is cleared by init */
  lbo_model_set_params3(0, 0, 1, 2);
  CHECK(lbo_model_load_bank(0, case_dir) == 0, "reload");
  syn_sv[0] = 1;
  CHECK(lbo_model_frame(3, 3000, 3000, 3001, 0, syn_sv) == 0 && pop(&p) == 1 && p.scored == 11,
        "PARAM3 kept by a load: scored %d", p.scored);
  setup_wide();
  lbo_model_set_delay(400);
  CHECK(lbo_model_frame(4, 1000, 1000, 1001, 0, syn_sv) == 0 && pop(&p) == 1 && p.scored == 18,
        "PARAM3 cleared by init: scored %d", p.scored);

  /* the OSD engine after a sweep: A frees it at 1180 (w 4), 1177 (empty) or 1193 (OSD-CS).
     B's BP ends at C_1 = 1058, so its handover waits for A. */
  static const struct {
    int osd_e, order;
    unsigned long long free_from;
  } engines[] = {{1, 4, 1180}, {1, 0, 1177}, {0, 0, 1193}};
  for (size_t c = 0; c < 3; c++) {
    setup_wide();
    lbo_model_set_params3(0, 0, engines[c].osd_e, engines[c].order);
    lbo_model_set_delay(400);
    syn_sv[0] = 1;
    CHECK(lbo_model_frame(1, 1000, 1000, 1001, 0, syn_sv) == 0 &&
              lbo_model_frame(2, 1010, 1010, 1011, 0, syn_sv) == 0,
          "engine case %zu admitted", c);
    unsigned long long f = engines[c].free_from;
    int before = lbo_model_phases(f - 1), at = lbo_model_phases(f);
    CHECK((before >> LBO_PH_WAIT & 1) && !(before >> LBO_PH_ELIM & 1) && (at >> LBO_PH_ELIM & 1) &&
              !(at >> LBO_PH_WAIT & 1),
          "engine case %zu: B waits until %llu (phases %x, %x)", c, f, before, at);
  }

  /* the exhaustive sweep reads no column store, so an injected UE has no act */
  setup_wide();
  lbo_model_forget_faults();
  lbo_model_set_params3(0, 0, 1, 2);
  lbo_model_inject(10, inject_word(3, 0, 0, 0, 1));
  lbo_model_set_delay(400);
  syn_sv[0] = 1;
  int adj_void = 0;
  CHECK(lbo_model_frame(5, 1000, 1000, 1001, 0, syn_sv) == 0 && pop(&p) == 1 && p.status == 1 &&
            lbo_model_job_mem(&adj_void) == 0 && lbo_model_mem_count(5000, 1) == 0 &&
            lbo_model_inject_status(5000) == 2,
        "E mode: column-store UE written, never read: status %d", p.status);
  lbo_model_forget_faults();
}

/* lbo_model_probe against the plain enumeration on the wide code */
static void test_probe(void)
{
  int index, weight, k_count, count, tie;
  setup_wide();
  lbo_model_set_params(0, 0, 1, 16);
  lbo_model_set_params3(0, 0, 1, 4);
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  int status = lbo_model_probe(0, syn_sv, &index, &weight, &k_count, &count, &tie);
  /* the winner {u0, u1} is the first weight-2 entry, candidate 1 + K */
  CHECK(status == 1 && index == 12 && weight == 2 && k_count == 11 && count == 562 && tie == 0,
        "probe: status %d index %d weight %d K %d C %d tie %d", status, index, weight, k_count,
        count, tie);
  lbo_model_set_params3(0, 0, 0, 0);
  status = lbo_model_probe(0, syn_sv, &index, &weight, &k_count, &count, &tie);
  CHECK(status == 1 && index == 12 && weight == 2 && count == 1 + 11 + 55,
        "probe OSD-CS: index %d C %d", index, count);

  /* soft bank: a converged job is candidate 0 */
  lbo_model_init(64, 32);
  CHECK(lbo_model_load_bank(0, soft_dir) == 0, "probe: soft case");
  lbo_model_set_params3(0, 1, 0, 0);
  set_soft((const int[]){40, -10}, 2);
  status = lbo_model_probe(0, syn_sv, &index, &weight, &k_count, &count, &tie);
  CHECK(status == 0 && index == 0 && weight == 0 && count == 0, "probe soft: status %d", status);
}

/* Soft and exhaustive jobs through the transaction level, each decoded to completion, against
   the core decode of the same values. */
static void test_soft_transactions(const char *dir)
{
  static lbo_code_t c;
  static int8_t values[LBO_M_LIMIT];
  int mu[LBO_M_LIMIT];
  int differ = 0, jobs = 0, inconsistent = 0;
  packet_t p;
  if (lbo_load_code(&c, dir) || c.n > 64 || c.m > 32) return;
  lbo_model_init(64, 32);
  CHECK(lbo_model_load_bank(0, dir) == 0, "%s: load", dir);
  lbo_model_set_bank_valid(0, 1);
  lbo_model_set_enable(1);
  lbo_model_set_delay(3072);
  for (int job = 0; job < 40; job++) {
    uint64_t e[LBO_NW] = {0}, s[LBO_MW];
    c.soft = job % 4 != 3;
    c.osd_e = job & 1;
    c.order = job % 5;
    lbo_model_set_params3(0, c.soft, c.osd_e, c.order);
    for (int j = 0; j < c.n; j++)
      if (rng_next() % (uint64_t)c.n < 2) e[j >> 6] |= (uint64_t)1 << (j & 63);
    parity_of(&c, e, s);
    memset(soft_sv, 0, sizeof(soft_sv));
    for (int i = 0; i < c.m; i++) {
      int wrong = rng_next() % (uint64_t)c.m < 1;
      int bit = (int)(s[i >> 6] >> (i & 63) & 1) ^ wrong;
      int mag = (int)(wrong ? rng_next() % 24 : 16 + rng_next() % 112);
      values[i] = (int8_t)(bit ? -mag : (mag > 127 ? 127 : mag));
      soft_sv[i / 4] |= (svBitVecVal)(uint8_t)values[i] << (8 * (i % 4));
    }
    lbo_model_set_soft(soft_sv);
    lbo_soft_split(c.m, values, s, mu);
    memset(syn_sv, 0, sizeof(syn_sv));
    for (int i = 0; i < c.m; i++)
      if (s[i >> 6] >> (i & 63) & 1) syn_sv[i >> 5] |= (svBitVecVal)1 << (i & 31);
    lbo_fx_decode_soft(&c, c.prior, s, mu, &res);

    unsigned long long t = 10000 + 4000 * (unsigned long long)job;
    lbo_model_set_kind(c.soft, 0);
    if (lbo_model_frame(job, t, t, t + 10, 0, syn_sv) != 0 || pop(&p) != 1) {
      differ++;
      continue;
    }
    int fb = lbo_model_job_flips(flips_sv);
    uint64_t flips = (uint64_t)flips_sv[0] | (uint64_t)flips_sv[1] << 32;
    uint64_t cor = (uint64_t)cor_sv[0] | (uint64_t)cor_sv[1] << 32;
    if (p.status != res.status || p.iters != res.iters || p.scored != res.scored ||
        cor != res.cor[0] || flips != res.flips[0] || fb != (c.soft ? (c.m + 63) / 64 : 0) ||
        p.rank != (res.status == 0 ? 0 : res.rank))
      differ++;

    /* OSD inconsistent only where s xor f_I is outside the span */
    static const int level[64];
    plain_t plain;
    if (res.status != 0 &&
        (plain_osd(&c, level, s[0] ^ res.flips[0], 0, 0, &plain) < 0) != (res.status == 5))
      differ++;
    inconsistent += res.status == 5;
    jobs++;
  }
  CHECK(differ == 0 && jobs == 40, "%s: %d of 40 soft and exhaustive jobs differ from the core",
        dir, differ);
  if (inconsistent) printf("%s: %d of 40 jobs end OSD inconsistent\n", dir, inconsistent);
}

/* The exhaustive sweep of order 4 on a generated case, decided at T_L = 5000: the last merge
   is at T_L + 2 + BP + S / 4 + N_OSD + N' + 40 + 13 + G (G 1 for an empty sweep), so
   R = last merge + 9 completes and R = last merge + 8 does not. At N = 512 on the full build
   with lambda' 16 that merge is T_L + 2,822. */
/* A job whose R is one cycle short of, or exactly at, the budget's last merge plus the
   cutoff lead, in the exhaustive mode at order 4 and in cluster mode, where merges start two
   cycles later. */
static void test_budget(const char *dir, int n_max, int m_max)
{
  static lbo_code_t c;
  packet_t p;
  uint64_t s[LBO_MW];
  if (lbo_load_code(&c, dir) || c.n > n_max || c.m > m_max) return;

  for (int cluster = 0; cluster < 2; cluster++) {
    int found = 0;
    c.osd_e = !cluster;
    c.order = cluster ? 0 : 4;
    c.cluster = cluster;
    for (int attempt = 0; attempt < 200 && !found; attempt++) {
      uint64_t e[LBO_NW] = {0};
      for (int x = 0; x < 2 + attempt / 4; x++) {
        int j = (int)(rng_next() % (uint64_t)c.n);
        e[j >> 6] |= (uint64_t)1 << (j & 63);
      }
      parity_of(&c, e, s);
      lbo_fx_decode(&c, c.prior, s, &res);
      found = res.status == 1;
    }
    CHECK(found, "%s: no syndrome reaches the sweep", dir);
    if (!found) return;

    unsigned long long t_l = 5000;
    unsigned long long bp =
        (unsigned long long)c.iters * (2 * c.sched_len + 16) + c.sched_len + 8;
    int n_osd = n_max < 2 * m_max ? n_max : 2 * m_max;
    int span = ((c.n > n_osd ? c.n : n_osd) + 7) / 8 * 8;
    int osd_n = c.n < n_osd ? c.n : n_osd;
    unsigned long long last = t_l + 2 + bp + (unsigned long long)(span / 4 + n_osd + osd_n) +
                              40 + (cluster ? 15 : 13) + (res.groups ? res.groups : 1);
    int lam = c.lambda < res.k_nonpivot ? c.lambda : res.k_nonpivot;
    if (!cluster && n_osd == 512 && lam == 16 && c.iters == 32 && c.sched_len == 12 &&
        c.n == 512)
      CHECK(last - t_l == 2822, "%s: last merge at T_L + %llu", dir, last - t_l);
    if (!cluster && n_osd == 512 && c.iters == 32 && c.sched_len == 96 && c.n == 4096)
      CHECK(last - t_l - (unsigned long long)(13 + res.groups) + 92 == 8942,
            "%s: OSD-CS at G 79 would end at T_L + %llu", dir,
            last - t_l - (unsigned long long)(13 + res.groups) + 92);
    if (cluster && n_osd == 512 && c.iters == 32 && c.sched_len == 12 && c.n == 512)
      CHECK(last - t_l - (unsigned long long)res.groups + 79 == 2588,
            "%s: cluster sweep with G 79 ends at T_L + %llu", dir,
            last - t_l - (unsigned long long)res.groups + 79);
    memset(syn_sv, 0, sizeof(syn_sv));
    for (int i = 0; i < c.m; i++)
      if (s[i >> 6] >> (i & 63) & 1) syn_sv[i >> 5] |= (svBitVecVal)1 << (i & 31);
    for (int lead = 8; lead <= 9; lead++) {
      unsigned long long capture = t_l - 4;
      lbo_model_init(n_max, m_max);
      CHECK(lbo_model_load_bank(0, dir) == 0, "%s: load", dir);
      CHECK(lbo_model_set_param3_word(0, cluster ? 4 : 2 | 4 << 8) == 0, "%s: PARAM3", dir);
      lbo_model_set_bank_valid(0, 1);
      lbo_model_set_enable(1);
      lbo_model_set_delay((int)(last + (unsigned long long)lead - capture));
      int want = lead == 9 ? 1 : (res.groups ? 2 : 3);
      CHECK(lbo_model_frame(1, capture, capture, t_l, 0, syn_sv) == 0 && pop(&p) == 1 &&
                p.status == want && (lead == 8 || p.scored == res.scored) &&
                (lead == 8 || !memcmp(cor_sv, res.cor, (size_t)(n_max / 8))),
            "%s: cluster %d, R = last merge + %d gives status %d scored %d, G %d", dir, cluster,
            lead, p.status, p.scored, res.groups);
    }
  }
}

/* LAYERED SCHEDULE */
/* Layered min-sum written from the pass rules with one message per edge and the extrinsic
   minimum taken directly, so it shares no state layout with the model. Runs until
   convergence or the given number of passes and leaves the posteriors, hard decision and
   flips as they stand. Returns the convergence pass or -1. */
static int ref_layered(const lbo_code_t *c, const int *ep, const int *mu, const uint64_t *s,
                       int layer_count, const int *bounds, const int *alpha_k, int passes,
                       int *post, uint64_t *hd, uint64_t *flips)
{
  static int msg[LBO_M_LIMIT][64];
  int edge[LBO_M_LIMIT][64];
  int layer[LBO_M_LIMIT];
  int start[9];

  start[0] = 0;
  for (int g = 1; g < layer_count; g++) start[g] = bounds[g - 1];
  start[layer_count] = 512;
  for (int i = 0; i < c->m; i++)
    for (int g = 0; g < layer_count; g++)
      if (start[g] <= i && i < start[g + 1]) layer[i] = g;
  memset(msg, 0, sizeof(msg));
  memset(flips, 0, sizeof(uint64_t) * LBO_MW);
  for (int i = 0; i < c->m; i++)
    for (int j = 0; j < c->n; j++) edge[i][j] = (int)(c->col_bits[j][0] >> i & 1);
  for (int j = 0; j < c->n; j++) post[j] = ep[j];

  for (int k = 0;; k++) {
    int ok = 1;
    memset(hd, 0, sizeof(uint64_t) * LBO_NW);
    for (int j = 0; j < c->n; j++)
      if (post[j] < 0) hd[0] |= (uint64_t)1 << j;
    for (int i = 0; i < c->m; i++) {
      int parity = (int)(flips[0] >> i & 1);
      for (int j = 0; j < c->n; j++) parity ^= edge[i][j] & (int)(hd[0] >> j & 1);
      if (parity != (int)(s[0] >> i & 1)) ok = 0;
    }
    if (ok) return k;
    if (k == c->iters || k == passes) return -1;

    int alpha = alpha_k[k];
    static int next[LBO_M_LIMIT][64];
    memcpy(next, msg, sizeof(next));
    for (int i = 0; i < c->m; i++) {
      if (layer[i] != k % layer_count) continue;
      int q[64];
      for (int j = 0; j < c->n; j++) {
        int x = post[j] - msg[i][j];
        q[j] = x > 63 ? 63 : (x < -63 ? -63 : x);
      }
      for (int j = 0; j < c->n; j++) {
        if (!edge[i][j]) continue;
        int mag = mu ? mu[i] : 63;
        int sign = (int)(s[0] >> i & 1);
        for (int o = 0; o < c->n; o++) {
          if (o == j || !edge[i][o]) continue;
          int a = q[o] < 0 ? -q[o] : q[o];
          if (a < mag) mag = a;
          sign ^= q[o] < 0;
        }
        int v = alpha * mag / 16;
        next[i][j] = sign ? -v : v;
      }
      if (mu) {
        int mag = 63;
        int sign = (int)(s[0] >> i & 1);
        for (int o = 0; o < c->n; o++) {
          if (!edge[i][o]) continue;
          int a = q[o] < 0 ? -q[o] : q[o];
          if (a < mag) mag = a;
          sign ^= q[o] < 0;
        }
        int v = alpha * mag / 16;
        if (mu[i] + (sign ? -v : v) < 0)
          flips[0] |= (uint64_t)1 << i;
        else
          flips[0] &= ~((uint64_t)1 << i);
      }
    }
    memcpy(msg, next, sizeof(msg));
    for (int j = 0; j < c->n; j++) {
      post[j] = ep[j];
      for (int i = 0; i < c->m; i++)
        if (edge[i][j]) post[j] += msg[i][j];
    }
  }
}

static unsigned long long param4_word(const int *bounds)
{
  unsigned long long word = 0;
  for (int b = 0; b < 7; b++) word |= (unsigned long long)bounds[b] << (9 * b);
  return word;
}

/* A random code of n columns and m checks, each column on up to max_weight checks and no
   row over twelve. */
static void random_rows(int n, int m, int max_weight, char rows[][65])
{
  for (int i = 0; i < m; i++) {
    memset(rows[i], '0', (size_t)n);
    rows[i][n] = 0;
  }
  int row_weight[32] = {0};
  for (int j = 0; j < n; j++) {
    int weight = 1 + (int)(rng_next() % (uint64_t)max_weight);
    for (int w = 0; w < weight; w++) {
      int i = (int)(rng_next() % (uint64_t)m);
      if (rows[i][j] == '1' || row_weight[i] == 12) continue;
      rows[i][j] = '1';
      row_weight[i]++;
    }
  }
}

/* Random layered banks through the DPI, traced pass by pass against ref_layered. */
static void test_layered_trace(void)
{
  static svBitVecVal hd_sv[COL_SV], post_sv[POST_SV];
  static char row_text[32][65];
  const char *rows[32];
  char dir[4200];
  int bad = 0, runs = 0, converged = 0, empty_layers = 0;
  snprintf(dir, sizeof(dir), "%s_layered", case_dir);

  for (int run = 0; run < 300; run++) {
    int n = 6 + (int)(rng_next() % 19);
    int m = 3 + (int)(rng_next() % 10);
    int iters = 1 + (int)(rng_next() % 16);
    int alpha = (int)(rng_next() % 17);
    int layer_count = 1 + (int)(rng_next() % 8);
    int soft = (int)(rng_next() % 2);
    int asched = (int)(rng_next() % 3) == 0;
    int prior[64], bounds[7], alpha_k[LBO_ITER_LIMIT], values[32], mu[32];
    uint64_t s[LBO_MW] = {0};

    random_rows(n, m, 3, row_text);
    for (int i = 0; i < m; i++) rows[i] = row_text[i];
    for (int j = 0; j < n; j++) prior[j] = (int)(rng_next() % 61) - 12;
    for (int b = 0; b < 7; b++) bounds[b] = (int)(rng_next() % (uint64_t)(m + 3));
    for (int b = 1; b < 7; b++)
      for (int x = b; x > 0 && bounds[x] < bounds[x - 1]; x--) {
        int tmp = bounds[x];
        bounds[x] = bounds[x - 1];
        bounds[x - 1] = tmp;
      }
    for (int k = 0; k < LBO_ITER_LIMIT; k++)
      alpha_k[k] = asched ? (int)(rng_next() % 17) : alpha;
    for (int i = 0; i < m; i++) {
      values[i] = (int)(rng_next() % 256) - 128;
      if (!soft) values[i] = rng_next() % 3 == 0 ? -1 : 1;
      int mag = values[i] < 0 ? -values[i] : values[i];
      mu[i] = mag > 63 ? 63 : mag;
      if (values[i] < 0) s[0] |= (uint64_t)1 << i;
    }

    char params[64];
    snprintf(params, sizeof(params), "%d %d 1 %d %d 4", n, m, alpha, iters);
    if (write_case(dir, params, rows, m, prior, n)) {
      CHECK(0, "cannot write %s", dir);
      return;
    }
    lbo_model_init(64, 32);
    if (lbo_model_load_bank(0, dir)) {
      CHECK(0, "layered run %d: load", run);
      continue;
    }
    lbo_model_set_params2(0, 0, 0, asched);
    set_table(alpha_k);
    CHECK(lbo_model_set_param4_word(0, param4_word(bounds)) == 0, "layered run %d: PARAM4",
          run);
    CHECK(lbo_model_set_param3_word(0, (unsigned long long)soft |
                                           (unsigned long long)(layer_count - 1) << 12) == 0,
          "layered run %d: PARAM3", run);
    if (soft) set_soft(values, m);
    memset(syn_sv, 0, sizeof(syn_sv));
    syn_sv[0] = (svBitVecVal)s[0];

    int post[64], full_post[64];
    uint64_t hd[LBO_NW], flips[LBO_MW], full_hd[LBO_NW], full_flips[LBO_MW];
    make_code(n, m, rows, prior, alpha, iters, 4);
    int full = ref_layered(&code, prior, soft ? mu : NULL, s, layer_count, bounds, alpha_k,
                           LBO_ITER_LIMIT, full_post, full_hd, full_flips);
    if (full >= 0) converged++;
    for (int k = 0; k <= iters; k++) {
      ref_layered(&code, prior, soft ? mu : NULL, s, layer_count, bounds, alpha_k, k, post, hd,
                  flips);
      int got = lbo_model_bp_trace(0, syn_sv, k, hd_sv, post_sv);
      lbo_model_trace_flips(flips_sv);
      int same = got == full && flips_sv[0] == (svBitVecVal)flips[0] && flips_sv[1] == 0;
      for (int j = 0; j < n && same; j++) {
        int v = 0;
        for (int b = 0; b < 10; b++)
          v |= (int)(post_sv[(10 * j + b) >> 5] >> ((10 * j + b) & 31) & 1) << b;
        if (v >= 512) v -= 1024;
        same = v == post[j] && (int)(hd_sv[0] >> j & 1) == (post[j] < 0);
      }
      if (!same && bad++ < 4)
        printf("layered run %d pass %d: n %d m %d G %d soft %d conv %d against %d\n", run, k, n,
               m, layer_count, soft, got, full);
    }

    /* the core decode agrees on convergence and iterations */
    make_code(n, m, rows, prior, alpha, iters, 4);
    code.soft = soft;
    code.asched = asched;
    code.layers = layer_count - 1;
    memcpy(code.bounds, bounds, sizeof(bounds));
    memcpy(code.alpha_sched, alpha_k, sizeof(alpha_k));
    lbo_fx_decode_soft(&code, code.prior, s, soft ? mu : NULL, &res);
    if (res.conv != full || res.flips[0] != full_flips[0] ||
        (full >= 0 && (res.iters != full || res.cor[0] != full_hd[0])))
      bad++;
    if (layer_count > 1 && bounds[layer_count - 2] >= m) empty_layers++;
    runs++;
  }
  CHECK(bad == 0, "layered trace: %d of %d runs differ from the pass rules", bad, runs);
  CHECK(converged > 10 && empty_layers > 10,
        "layered trace: only %d runs converged and %d had an empty last layer", converged,
        empty_layers);
}

/* CLUSTER-LOCAL OSD */
/* A code given column by column, each a list of checks ending in -1. */
static void make_columns(int n, int m, const int (*cols)[7], const int *prior, int lambda)
{
  static char row_text[LBO_M_LIMIT][65];
  static const char *rows[LBO_M_LIMIT];
  for (int i = 0; i < m; i++) {
    memset(row_text[i], '0', (size_t)n);
    row_text[i][n] = 0;
    rows[i] = row_text[i];
  }
  for (int j = 0; j < n; j++)
    for (int t = 0; cols[j][t] >= 0; t++) row_text[cols[j][t]][j] = '1';
  make_code(n, m, rows, prior, 16, 1, lambda);
  code.cluster = 1;
}

/* OSD alone on posteriors 4 j, so the sorted order is the column order. */
static void cluster_osd(uint64_t syndrome)
{
  int post[64];
  uint64_t s[LBO_MW] = {syndrome};
  for (int j = 0; j < code.n; j++) post[j] = 4 * j;
  lbo_fx_osd(&code, code.prior, post, s, &res);
}

static int cor_bits(const int *cols)
{
  uint64_t v = 0;
  for (int t = 0; cols[t] >= 0; t++) v |= (uint64_t)1 << cols[t];
  return res.cor[0] == v;
}

static void test_cluster_cases(void)
{
  /* Region and clusters that a column after the region would join: k* = 5, clusters
     {c0, c1}, {c2, c3}, {c4}, and the combination flips c1 and c3 */
  static const int split[6][7] = {{0, 1, -1}, {0, 1, -1}, {2, 3, -1},
                                  {2, 3, -1}, {4, 5, -1}, {1, 2, -1}};
  make_columns(6, 6, split, (const int[]){10, 2, 10, 3, 1, 20}, 0);
  cluster_osd(0x3f);
  CHECK(res.status == 1 && res.region == 5 && res.region_nonpivot == 2 && res.clusters == 3 &&
            res.combined == 1 && res.cost == 6 && cor_bits((const int[]){1, 3, 4, -1}),
        "split: k* %d K* %d clusters %d combined %d cost %g", res.region, res.region_nonpivot,
        res.clusters, res.combined, res.cost);
  code.cluster = 0;
  cluster_osd(0x3f);
  CHECK(res.cost == 13 && cor_bits((const int[]){1, 2, 4, -1}), "split, OSD-CS: cost %g",
        res.cost);

  /* the pair across the two clusters is scored by OSD-CS only, and equals the combination,
     which is then not strictly lower */
  code.cluster = 1;
  code.lambda = 2;
  cluster_osd(0x3f);
  CHECK(res.combined == 0 && res.cost == 6 && cor_bits((const int[]){1, 3, 4, -1}),
        "split, lambda 2: combined %d cost %g", res.combined, res.cost);

  /* Ids freed by merges: c0 to c7 open 0 to 7, c8 merges 1 to 5 into 0, c9 merges 6 and 7
     into 0, the isolated c10 opens id 1 and its copy c11 joins it, c12 (a copy of c1) and
     c13 join 0 */
  static const int reuse[14][7] = {
      {0, 1, -1},   {2, 3, -1},   {4, 5, -1},   {6, 7, -1},   {8, 9, -1},
      {10, 11, -1}, {12, 13, -1}, {14, 15, -1}, {1, 3, 5, 7, 9, 11, -1},
      {0, 13, 15, -1}, {16, 17, -1}, {16, 17, -1}, {2, 3, -1}, {0, 18, -1}};
  int reuse_prior[14];
  for (int j = 0; j < 14; j++) reuse_prior[j] = 20;
  reuse_prior[1] = 10;
  reuse_prior[10] = 10;
  reuse_prior[11] = 4;
  reuse_prior[12] = 3;
  reuse_prior[13] = 5;
  make_columns(14, 19, reuse, reuse_prior, 0);
  uint64_t s = 1u << 16 | 1u << 17 | 1u << 2 | 1u << 3 | 1u << 0 | 1u << 18;
  cluster_osd(s);
  CHECK(res.region == 14 && res.region_nonpivot == 2 && res.clusters == 2 && res.combined == 1 &&
            res.cost == 12 && cor_bits((const int[]){11, 12, 13, -1}),
        "id reuse: k* %d clusters %d combined %d cost %g", res.region, res.clusters,
        res.combined, res.cost);

  /* Nine components: c8 finds every id live and joins cluster 7, so the copies c9 of c7
     and c10 of c8 share one best */
  static const int nine[12][7] = {
      {0, 1, -1},   {2, 3, -1},   {4, 5, -1},   {6, 7, -1},   {8, 9, -1},   {10, 11, -1},
      {12, 13, -1}, {14, 15, -1}, {16, 17, -1}, {14, 15, -1}, {16, 17, -1}, {0, 18, -1}};
  int nine_prior[12];
  for (int j = 0; j < 12; j++) nine_prior[j] = 20;
  nine_prior[7] = 10;
  nine_prior[8] = 10;
  nine_prior[9] = 3;
  nine_prior[10] = 4;
  nine_prior[11] = 5;
  make_columns(12, 19, nine, nine_prior, 0);
  s = 0xfu << 14 | 1u << 0 | 1u << 18;
  cluster_osd(s);
  CHECK(res.region == 12 && res.clusters == 8 && res.combined == 0 && res.cost == 18 &&
            cor_bits((const int[]){8, 9, 11, -1}),
        "shared id 7: clusters %d combined %d cost %g", res.clusters, res.combined, res.cost);
  code.lambda = 2;
  cluster_osd(s);
  CHECK(res.combined == 0 && res.cost == 12 && cor_bits((const int[]){9, 10, 11, -1}),
        "shared id 7, lambda 2: combined %d cost %g", res.combined, res.cost);

  /* A weight-1 flip past the region beats the combination, so the OSD-CS best stays:
     k* = 3 with c1 its only non-pivot, and c3 lies after it */
  static const int past[4][7] = {{0, 1, -1}, {0, 1, -1}, {2, 3, -1}, {2, 3, -1}};
  make_columns(4, 4, past, (const int[]){10, 8, 10, 2}, 0);
  cluster_osd(0xf);
  CHECK(res.region == 3 && res.region_nonpivot == 1 && res.clusters == 2 && res.combined == 0 &&
            res.cost == 12 && cor_bits((const int[]){0, 3, -1}),
        "past the region: k* %d combined %d cost %g", res.region, res.combined, res.cost);

  /* k* = 0: s' = 0 has an empty region, and the OSD-CS best is released */
  static const int zero[2][7] = {{0, -1}, {0, -1}};
  make_columns(2, 1, zero, (const int[]){-5, -3}, 0);
  cluster_osd(0);
  CHECK(res.region == 0 && res.clusters == 0 && res.combined == 0 && res.cost == -8 &&
            cor_bits((const int[]){0, 1, -1}),
        "empty region: k* %d cost %g", res.region, res.cost);

  /* inconsistent: no region */
  make_columns(2, 2, zero, (const int[]){5, 3}, 0);
  cluster_osd(2);
  CHECK(res.status == 5 && res.region == -1 && res.clusters == 0, "inconsistent: k* %d",
        res.region);
}

/* Plain cluster-local OSD for codes of up to 64 columns and checks: prefix ranks for k*,
   components by repeated relabelling, and every candidate solved on its own. Returns 0
   when more than eight components were open at once, where the id cap applies. */
static int plain_cluster(const lbo_code_t *c, const int *post, uint64_t s, int *region,
                         int *region_np, int *components, int *cost, int *combined,
                         uint64_t *vector)
{
  int perm[64], u[64], u_pos[64], pivots[64], comp[64];
  uint64_t basis[64], mix_of[64], lead[64];
  int rank = 0, k_count = 0, n = c->n;

  plain_sort(n, post, perm);

  *region = s ? -1 : 0;
  for (int p = 0; p < n; p++) {
    uint64_t v = c->col_bits[perm[p]][0];
    uint64_t mix = plain_reduce(&v, basis, lead, mix_of, rank);
    if (v) {
      basis[rank] = v;
      lead[rank] = v & -v;
      mix_of[rank] = mix | (uint64_t)1 << rank;
      pivots[rank++] = perm[p];
    } else {
      u_pos[k_count] = p;
      u[k_count++] = perm[p];
    }
    uint64_t t = s;
    for (int r = 0; r < rank; r++)
      if (t & lead[r]) t ^= basis[r];
    if (!t && *region < 0) *region = p + 1;
  }
  if (*region < 0) return 0;

  /* components of the region, and the most open at once */
  int open_most = 0;
  for (int p = 0; p < *region; p++) {
    comp[p] = p;
    for (int q = 0; q < p; q++)
      if (c->col_bits[perm[p]][0] & c->col_bits[perm[q]][0] && comp[q] != comp[p]) {
        int old = comp[q];
        for (int x = 0; x < p; x++)
          if (comp[x] == old) comp[x] = comp[p];
      }
    int open = 0;
    for (int x = 0; x <= p; x++) {
      int first = 1;
      for (int y = 0; y < x; y++)
        if (comp[y] == comp[x]) first = 0;
      open += first;
    }
    if (open > open_most) open_most = open;
    if (p == *region - 1) *components = open;
  }
  if (*region == 0) *components = 0;
  *region_np = 0;
  while (*region_np < k_count && u_pos[*region_np] < *region) (*region_np)++;

  int lam = c->lambda < k_count ? c->lambda : k_count;
  int cost0 = 0, cs = 0, best[64];
  uint64_t e0 = 0, cs_vector = 0, best_vector[64];
  for (int x = 0; x < 64; x++) best[x] = 0;
  for (int w = 0; w <= 2; w++) {
    int count = w == 0 ? 1 : (w == 1 ? k_count : 120);
    for (int t = 0; t < count; t++) {
      int set[2] = {t, 0};
      if (w == 2) {
        plain_pair(t, set);
        if (set[1] >= lam) continue;
      }
      uint64_t target;
      uint64_t e = plain_vector(c, s, u, set, w, basis, lead, mix_of, pivots, rank, &target);
      int value = plain_cost(c, e);
      if (w == 0) {
        cost0 = cs = value;
        e0 = cs_vector = e;
        continue;
      }
      if (value < cs) {
        cs = value;
        cs_vector = e;
      }
      int home = comp[u_pos[set[0]]];
      int inside = set[w - 1] < *region_np && (w == 1 || comp[u_pos[set[1]]] == home);
      if (inside && set[0] < *region_np && value - cost0 < best[home]) {
        best[home] = value - cost0;
        best_vector[home] = e;
      }
    }
  }
  int comb = cost0;
  uint64_t comb_vector = e0;
  for (int x = 0; x < 64; x++)
    if (best[x] < 0) {
      comb += best[x];
      comb_vector ^= best_vector[x] ^ e0;
    }
  *combined = comb < cs;
  *cost = *combined ? comb : cs;
  *vector = *combined ? comb_vector : cs_vector;
  return open_most <= 8;
}

/* Random small codes in cluster mode against plain_cluster, with the released vector's
   own cost and syndrome. */
static void test_cluster_random(void)
{
  static char row_text[32][65];
  const char *rows[32];
  int checked = 0, bad = 0, combined_count = 0, capped = 0;
  for (int run = 0; run < 3000; run++) {
    int m = 12 + (int)(rng_next() % 20);
    int n = m + (int)(rng_next() % 20);
    int prior[64], post[64];
    random_rows(n, m, 2, row_text);
    for (int i = 0; i < m; i++) rows[i] = row_text[i];
    uint64_t e = 0, s[LBO_MW] = {0};
    for (int j = 0; j < n; j++) {
      int error = rng_next() % 6 == 0;
      if (error) e |= (uint64_t)1 << j;
      prior[j] = (int)(rng_next() % 50) - 8;
      post[j] = (int)(rng_next() % 120) - (run & 1 && error ? 60 : 30);
    }
    make_code(n, m, rows, prior, 16, 1, run % 3 ? 0 : (int)(rng_next() % 17));
    uint64_t ev[LBO_NW] = {e};
    parity_of(&code, ev, s);
    code.cluster = 1;
    lbo_fx_osd(&code, code.prior, post, s, &res);
    int region = 0, region_np = 0, components = 0, cost = 0, combined = 0;
    uint64_t parity[LBO_MW];
    parity_of(&code, res.cor, parity);
    int own = 0;
    for (int j = 0; j < n; j++)
      if (res.cor[0] >> j & 1) own += prior[j];
    uint64_t vector = 0;
    if (!plain_cluster(&code, post, s[0], &region, &region_np, &components, &cost, &combined,
                       &vector)) {
      /* past the cap only the cost rules are checked */
      lbo_result_t plain;
      code.cluster = 0;
      lbo_fx_osd(&code, code.prior, post, s, &plain);
      if (own != res.cost || res.cost > plain.cost || parity[0] != s[0]) bad++;
      capped++;
      continue;
    }
    if (res.region != region || res.region_nonpivot != region_np ||
        res.clusters != components || res.combined != combined || res.cost != cost ||
        own != cost || parity[0] != s[0] || res.cor[0] != vector) {
      if (bad++ < 4)
        printf("cluster run %d: k* %d/%d K* %d/%d clusters %d/%d combined %d/%d cost %g/%d own %d\n",
               run, res.region, region, res.region_nonpivot, region_np, res.clusters, components,
               res.combined, combined, res.cost, cost, own);
    }
    checked++;
    combined_count += combined;
  }
  CHECK(bad == 0, "cluster random: %d of %d runs differ", bad, checked);
  CHECK(combined_count > 50, "cluster random: only %d runs released the combination",
        combined_count);
  printf("cluster random: %d runs, %d released the combination, %d skipped for the id cap\n",
         checked, combined_count, capped);
}

/* DOUBLE BUILD AGAINST THE FIXED BUILD */
/* Inputs on which both builds must agree bit for bit: priors, ERASE_LLR and mu are
   multiples of 4 with priors and ERASE_LLR within 8, alpha is 16, every check has no edge or
   at least two, columns have at most two checks, and I is 1 or 2. Then no message or q
   reaches the saturation limit, scaling takes no floor, posteriors stay multiples of 4
   below 64, so the bins sort as the exact values do, and every cost is an integer. */
static int same_result(const lbo_result_t *a, const lbo_result_t *b)
{
  return a->status == b->status && a->conv == b->conv && a->iters == b->iters &&
         a->rank == b->rank && a->k_nonpivot == b->k_nonpivot &&
         a->candidates == b->candidates && a->scored == b->scored && a->groups == b->groups &&
         a->cost == b->cost && a->cost_osd0 == b->cost_osd0 &&
         !memcmp(a->cor, b->cor, sizeof(a->cor)) && !memcmp(a->flips, b->flips, sizeof(a->flips)) &&
         a->region == b->region && a->region_nonpivot == b->region_nonpivot &&
         a->clusters == b->clusters && a->combined == b->combined;
}

static void test_double_build(void)
{
  static char row_text[32][65];
  const char *rows[32];
  static lbo_result_t fixed, real;
  int bad = 0, runs = 0, modes[4] = {0, 0, 0, 0}, swept = 0, soft_runs = 0, layered = 0;

  for (int run = 0; run < 4000; run++) {
    int m = 6 + (int)(rng_next() % 20);
    int n = 8 + (int)(rng_next() % 33);
    int ok = 0;
    while (!ok) {
      random_rows(n, m, 2, row_text);
      ok = 1;
      for (int i = 0; i < m; i++) {
        int weight = 0;
        for (int j = 0; j < n; j++) weight += row_text[i][j] == '1';
        if (weight == 1) ok = 0;
      }
    }
    for (int i = 0; i < m; i++) rows[i] = row_text[i];
    int prior[64];
    for (int j = 0; j < n; j++) prior[j] = 4 * (int)(rng_next() % 5) - 8;
    make_code(n, m, rows, prior, 16, 1 + (int)(rng_next() % 2), (int)(rng_next() % 17));

    /* sweep mode, schedule, layers, erasures and soft checks at random */
    int mode = (int)(rng_next() % 4);
    code.osd_e = mode == 1 || mode == 2;
    code.order = mode == 1 ? 1 + (int)(rng_next() % 2) : (mode == 2 ? 3 + (int)(rng_next() % 2) : 0);
    code.cluster = mode == 3;
    code.asched = (int)(rng_next() % 2);
    for (int k = 0; k < LBO_ITER_LIMIT; k++) code.alpha_sched[k] = 16;
    code.layers = rng_next() % 2 ? (int)(rng_next() % 8) : 0;
    for (int b = 0; b < 7; b++) code.bounds[b] = b == 0 ? 0 : code.bounds[b - 1] + (int)(rng_next() % 6);
    code.erase = (int)(rng_next() % 2);
    code.erase_llr = 4 * (int)(rng_next() % 5) - 8;
    code.soft = (int)(rng_next() % 2);
    uint64_t erase[LBO_NW] = {rng_next()};
    int ep[LBO_N_LIMIT], mu[LBO_M_LIMIT];
    double ep_real[LBO_N_LIMIT], mu_real[LBO_M_LIMIT];
    lbo_effective_prior(&code, erase, ep);
    for (int j = 0; j < n; j++) ep_real[j] = ep[j];
    for (int i = 0; i < m; i++) {
      mu[i] = 4 * (int)(rng_next() % 16);
      mu_real[i] = mu[i];
    }
    uint64_t e[LBO_NW] = {0}, s[LBO_MW] = {0};
    for (int j = 0; j < n; j++)
      if (rng_next() % 6 == 0) e[0] |= (uint64_t)1 << j;
    parity_of(&code, e, s);
    if (code.soft) s[0] ^= rng_next() & rng_next() & (((uint64_t)1 << m) - 1);

    lbo_fx_decode_soft(&code, ep, s, code.soft ? mu : NULL, &fixed);
    lbo_dbl_decode_soft(&code, ep_real, s, code.soft ? mu_real : NULL, &real);
    if (!same_result(&fixed, &real) && bad++ < 4)
      printf("double run %d: mode %d soft %d layers %d status %d/%d cost %g/%g\n", run, mode,
             code.soft, code.layers, fixed.status, real.status, fixed.cost, real.cost);
    runs++;
    if (fixed.status == 1) {
      swept++;
      modes[mode]++;
    }
    soft_runs += code.soft;
    layered += code.layers > 0;
  }
  CHECK(bad == 0, "double build: %d of %d runs differ from the fixed build", bad, runs);
  CHECK(modes[0] > 100 && modes[1] > 100 && modes[2] > 100 && modes[3] > 100 &&
            soft_runs > 1000 && layered > 1000,
        "double build: too few sweeps (%d %d %d %d), soft or layered runs", modes[0], modes[1],
        modes[2], modes[3]);
  printf("double build: %d runs agree, %d complete sweeps, %d soft, %d layered\n", runs - bad,
         swept, soft_runs, layered);
}

/* LAYERED AND CLUSTER BANKS THROUGH THE TESTBENCH INTERFACE */
static void cluster_job(int delay, packet_t *p)
{
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 1;
  lbo_model_set_delay(delay);
  CHECK(lbo_model_frame(9, 1000, 1000, 1001, 0, syn_sv) == 0, "cluster job D %d admitted",
        delay);
  CHECK(pop(p) == 1, "cluster job D %d: no packet", delay);
}

/* PARAM3 and PARAM4 words: refusals keep the bank's word, reset clears both, a table load
   keeps them. CLUSTER shows in the merge cycles of the wide code, E0 + 15 + x. */
static void test_param_words(void)
{
  packet_t p;
  const unsigned long long cluster = 4, osd_e = 2;

  /* S = 1004, E0 = 1163, merge x at 1178 + x, G = 17 */
  const struct {
    int delay, status, scored;
  } merges[] = {{186, 3, 1}, {187, 2, 9}, {188, 2, 12}, {202, 2, 18}, {203, 1, 18}};
  setup_wide();
  CHECK(lbo_model_set_param3_word(0, cluster) == 0, "CLUSTER word stored");
  for (size_t c = 0; c < sizeof(merges) / sizeof(merges[0]); c++) {
    setup_wide();
    lbo_model_set_param3_word(0, cluster);
    cluster_job(merges[c].delay, &p);
    CHECK(p.status == merges[c].status && p.scored == merges[c].scored && p.rank == 1,
          "cluster merges, D %d: status %d scored %d", merges[c].delay, p.status, p.scored);
  }

  /* refused words, and the old PARAM3 call that would set OSD_E beside CLUSTER */
  setup_wide();
  lbo_model_set_param3_word(0, cluster);
  CHECK(lbo_model_set_param3_word(0, osd_e | cluster) == 1, "OSD_E with CLUSTER refused");
  CHECK(lbo_model_set_param3_word(0, 5ull << 8) == 1, "ORDER 5 refused");
  CHECK(lbo_model_set_param3_word(0, 7ull << 8 | 7ull << 12) == 1, "ORDER 7 refused");
  lbo_model_set_params3(0, 0, 1, 2);
  cluster_job(186, &p);
  CHECK(p.status == 3 && p.scored == 1, "refused words keep CLUSTER: status %d", p.status);

  /* bits outside the fields are ignored, and clearing CLUSTER restores E0 + 13 */
  setup_wide();
  lbo_model_set_param3_word(0, cluster);
  CHECK(lbo_model_set_param3_word(0, 0x8000000000008880ull) == 0, "bits outside PARAM3 fields");
  cluster_job(186, &p);
  CHECK(p.status == 2 && p.scored == 12, "CLUSTER clear: status %d scored %d", p.status,
        p.scored);
  CHECK(lbo_model_set_param3_word(0, osd_e | 4ull << 8 | 7ull << 12) == 0,
        "OSD_E with ORDER 4 and LAYERS 7 stored");

  /* reset clears PARAM3, a table load keeps it */
  setup_wide();
  lbo_model_set_param3_word(0, cluster);
  CHECK(lbo_model_load_bank(0, case_dir) == 0, "reload bank 0");
  cluster_job(186, &p);
  CHECK(p.status == 3, "a table load keeps CLUSTER: status %d", p.status);
  setup_wide();
  cluster_job(186, &p);
  CHECK(p.status == 2, "reset clears CLUSTER: status %d", p.status);

  /* a layered bank keeps the flooding timing, and the iteration field counts passes */
  const struct {
    int delay, status, iters, scored;
  } layered[] = {{29, 4, 0, 0}, {30, 4, 1, 0}, {182, 3, 1, 1}, {186, 2, 1, 12}, {201, 1, 1, 18}};
  for (size_t c = 0; c < sizeof(layered) / sizeof(layered[0]); c++) {
    setup_wide();
    int bounds[7] = {0, 1, 1, 1, 1, 1, 1};
    lbo_model_set_param4_word(0, param4_word(bounds));
    lbo_model_set_param3_word(0, 3ull << 12);
    cluster_job(layered[c].delay, &p);
    CHECK(p.status == layered[c].status && p.iters == layered[c].iters &&
              p.scored == layered[c].scored,
          "layered timing, D %d: status %d iters %d scored %d", layered[c].delay, p.status,
          p.iters, p.scored);
  }

  /* with I = 4, V_k = 1021 + 18 k, E0 = 1217 and merge x at 1230 + x, in both schedules */
  for (int layers = 0; layers <= 3; layers += 3) {
    const struct {
      int delay, status, iters, scored;
    } passes[] = {{60, 4, 2, 0}, {254, 2, 4, 18}, {255, 1, 4, 18}};
    for (size_t c = 0; c < sizeof(passes) / sizeof(passes[0]); c++) {
      setup_wide();
      lbo_model_set_params(0, 0, 4, 4);
      lbo_model_set_param3_word(0, (unsigned long long)layers << 12);
      cluster_job(passes[c].delay, &p);
      CHECK(p.status == passes[c].status && p.iters == passes[c].iters &&
                p.scored == passes[c].scored,
            "I 4, LAYERS %d, D %d: status %d iters %d scored %d", layers, passes[c].delay,
            p.status, p.iters, p.scored);
    }
  }

  /* PARAM4: every boundary checked, equal ones stored, bit 63 ignored */
  int bounds[7] = {1, 2, 3, 4, 5, 6, 7};
  CHECK(lbo_model_set_param4_word(0, param4_word(bounds)) == 0, "rising boundaries stored");
  bounds[6] = 5;
  CHECK(lbo_model_set_param4_word(0, param4_word(bounds)) == 1, "B7 below B6 refused");
  bounds[6] = 6;
  bounds[1] = 0;
  CHECK(lbo_model_set_param4_word(0, param4_word(bounds)) == 1, "B2 below B1 refused");
  for (int b = 0; b < 7; b++) bounds[b] = 511;
  CHECK(lbo_model_set_param4_word(0, param4_word(bounds) | 1ull << 63) == 0,
        "equal boundaries with bit 63 stored");
  CHECK(lbo_model_set_param4_word(1, 0) == 0, "reset value stored");
}

/* A layered bank with PARAM4 at reset holds every check in its last layer, so flooding
   iteration t is pass t G + G - 1. With every boundary at or above M every check is in layer
   0, and iteration t is pass t G. LAYERS 0 floods whatever PARAM4 holds. */
static void test_layered_equivalence(void)
{
  static svBitVecVal hd_sv[COL_SV], post_sv[POST_SV], flood_sv[POST_SV];
  static char row_text[32][65];
  const char *rows[32];
  char dir[4200];
  int bad = 0, conv_checked = 0;
  snprintf(dir, sizeof(dir), "%s_stretch", case_dir);

  for (int run = 0; run < 60; run++) {
    int n = 8 + (int)(rng_next() % 17), m = 4 + (int)(rng_next() % 9);
    int layer_count = 2 + (int)(rng_next() % 7);
    int flood_iters = 32 / layer_count - 1;
    int prior[64];
    random_rows(n, m, 3, row_text);
    for (int i = 0; i < m; i++) rows[i] = row_text[i];
    for (int j = 0; j < n; j++) prior[j] = (int)(rng_next() % 50) - 10;
    char params[64];
    snprintf(params, sizeof(params), "%d %d 1 12 32 4", n, m);
    if (write_case(dir, params, rows, m, prior, n)) {
      CHECK(0, "cannot write %s", dir);
      return;
    }
    lbo_model_init(64, 32);
    lbo_model_load_bank(0, dir);
    lbo_model_load_bank(1, dir);
    lbo_model_set_params(1, 12, flood_iters, 4);
    memset(syn_sv, 0, sizeof(syn_sv));
    syn_sv[0] = (svBitVecVal)(rng_next() & ((1u << m) - 1));
    int flood_conv = lbo_model_bp_trace(1, syn_sv, 0, hd_sv, flood_sv);

    for (int side = 0; side < 2; side++) {
      int bounds[7];
      for (int b = 0; b < 7; b++) bounds[b] = side ? m + (int)(rng_next() % 3) : 0;
      for (int b = 1; b < 7; b++)
        if (bounds[b] < bounds[b - 1]) bounds[b] = bounds[b - 1];
      lbo_model_set_param4_word(0, param4_word(bounds));
      lbo_model_set_param3_word(0, (unsigned long long)(layer_count - 1) << 12);
      for (int t = 0; t <= flood_iters; t++) {
        int pass = side ? t * layer_count : t * layer_count + layer_count - 1;
        if (flood_conv >= 0 && t > flood_conv) break;
        lbo_model_bp_trace(1, syn_sv, t, hd_sv, flood_sv);
        int conv = lbo_model_bp_trace(0, syn_sv, t == 0 ? 0 : pass, hd_sv, post_sv);
        if (memcmp(post_sv, flood_sv, sizeof(post_sv))) bad++;
        if (t == 0 && flood_conv >= 0 && flood_conv < flood_iters) {
          int expect = flood_conv == 0 ? 0 : (side ? (flood_conv - 1) * layer_count + 1
                                                    : flood_conv * layer_count);
          if (conv != expect) bad++;
          conv_checked++;
        }
      }
    }

    /* LAYERS 0 ignores PARAM4 */
    lbo_model_set_param3_word(0, 0);
    lbo_model_set_params(0, 12, flood_iters, 4);
    for (int t = 0; t <= flood_iters; t++) {
      int a = lbo_model_bp_trace(1, syn_sv, t, hd_sv, flood_sv);
      int b = lbo_model_bp_trace(0, syn_sv, t, hd_sv, post_sv);
      if (a != b || memcmp(post_sv, flood_sv, sizeof(post_sv))) bad++;
    }
  }
  CHECK(bad == 0 && conv_checked > 20,
        "layered against stretched flooding: %d mismatches, %d convergences checked", bad,
        conv_checked);
}

/* The review's split case through the probe, on a bank with alpha 0 so that the posteriors
   are the priors: bins put the columns in index order, and a copy has the lower prior. */
static void test_cluster_probe(void)
{
  static const char *const split_rows[] = {"110000", "110001", "001101",
                                           "001100", "000010", "000010"};
  char dir[4200];
  int kstar, kstar_np, clusters, improved, combined, weight, delta_cs, delta_comb, found;
  int delta, mask;
  packet_t p;
  snprintf(dir, sizeof(dir), "%s_split", case_dir);
  CHECK(write_case(dir, "6 6 1 0 1 0", split_rows, 6, (const int[]){7, 4, 11, 8, 13, 40}, 6) == 0,
        "write split case");
  lbo_model_init(64, 32);
  CHECK(lbo_model_load_bank(0, dir) == 0, "load split case");
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 0x3f;
  int status = lbo_model_probe_cluster(0, syn_sv, &kstar, &kstar_np, &clusters, &improved,
                                       &combined, &weight, &delta_cs, &delta_comb, &found);
  CHECK(status == 1 && kstar == 5 && kstar_np == 2 && clusters == 3 && improved == 2 &&
            combined == 1 && weight == 2 && delta_cs == -3 && delta_comb == -6 &&
            found == (LBO_CL_PAST_JOIN | LBO_CL_MULTI),
        "split probe: status %d k* %d K* %d clusters %d improved %d combined %d weight %d "
        "deltas %d %d situations %x",
        status, kstar, kstar_np, clusters, improved, combined, weight, delta_cs, delta_comb,
        found);
  CHECK(lbo_model_probe_merge(0, &delta, &mask) == 1 && delta == -6 && mask == 3,
        "split merge 0: delta %d mask %x", delta, mask);
  CHECK(lbo_model_probe_merge(15, &delta, &mask) == 1 && delta == -6 && mask == 0,
        "split merge 15: delta %d mask %x", delta, mask);
  CHECK(lbo_model_probe_merge(16, &delta, &mask) == -1, "split has 16 groups");

  /* the job releases the combination, c1, c3 and c4 */
  lbo_model_set_param3_word(0, 4);
  lbo_model_set_bank_valid(0, 1);
  lbo_model_set_enable(1);
  lbo_model_set_delay(400);
  CHECK(lbo_model_frame(3, 1000, 1000, 1001, 0, syn_sv) == 0, "split job admitted");
  CHECK(pop(&p) == 1 && p.status == 1 && p.rank == 4 && sv_is(cor_sv, "010110"),
        "split job: status %d rank %d", p.status, p.rank);

  /* lambda 2 scores the pair across the clusters, which only OSD-CS may take */
  lbo_model_set_params(0, 0, 1, 2);
  status = lbo_model_probe_cluster(0, syn_sv, &kstar, &kstar_np, &clusters, &improved,
                                   &combined, &weight, &delta_cs, &delta_comb, &found);
  CHECK(status == 1 && combined == 0 && delta_cs == -6 && delta_comb == -6 &&
            found == (LBO_CL_PAST_JOIN | LBO_CL_CS_KEPT | LBO_CL_CROSS_PAIR | LBO_CL_CROSS_BELOW),
        "split probe, lambda 2: combined %d deltas %d %d situations %x", combined, delta_cs,
        delta_comb, found);

  /* a tie within one cluster: c1 and c2 both copy c0 at the same prior */
  static const char *const tie_rows[] = {"1110", "1111", "0001"};
  snprintf(dir, sizeof(dir), "%s_tie", case_dir);
  CHECK(write_case(dir, "4 3 1 0 1 0", tie_rows, 3, (const int[]){11, 8, 8, 14}, 4) == 0,
        "write tie case");
  lbo_model_init(64, 32);
  CHECK(lbo_model_load_bank(0, dir) == 0, "load tie case");
  syn_sv[0] = 5;
  status = lbo_model_probe_cluster(0, syn_sv, &kstar, &kstar_np, &clusters, &improved,
                                   &combined, &weight, &delta_cs, &delta_comb, &found);
  CHECK(status == 1 && kstar == 4 && kstar_np == 2 && clusters == 1 && improved == 1 &&
            combined == 0 && weight == 1 && delta_cs == -3 && delta_comb == -3 &&
            found == (LBO_CL_CS_KEPT | LBO_CL_TIE),
        "tie probe: k* %d clusters %d improved %d combined %d situations %x", kstar, clusters,
        improved, combined, found);

  /* s' = 0 on a soft bank converges, so the probe reports no region */
  syn_sv[0] = 0;
  status = lbo_model_probe_cluster(0, syn_sv, &kstar, &kstar_np, &clusters, &improved,
                                   &combined, &weight, &delta_cs, &delta_comb, &found);
  CHECK(status == 0 && kstar == -1 && found == 0, "converged probe: k* %d", kstar);
}

/* Memory on a cluster bank: the labelling re-reads region columns after the load, and one
   act at E0 reports each kind once. The wide code has k* = 1, its region column 0. */
static void test_cluster_memory(void)
{
  packet_t p;
  int flag, adj_void, reason, id, info, addr;

  /* a double error in region column 0: the load sees it first, so there is no OSD-0 */
  setup_wide();
  lbo_model_set_param3_word(0, 4);
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(1, 0, 0, 0, 1));
  lbo_model_table_store(11, 0, 0x4000, 1);
  wide_job(5, 400, &p, &flag, &adj_void);
  CHECK(p.status == 4 && p.iters == 1 && flag == 1, "cluster dense UE: status %d", p.status);
  CHECK(next_rec(&reason, &id) == 1162 && reason == 11 && lbo_model_mem_count(5000, 1) == 1,
        "cluster dense UE record");
  CHECK(lbo_model_mem_capture(5000, 1, &info, &addr) == 1 && addr == 0, "cluster capture %d",
        addr);

  /* a single error in region column 0 is read twice and counted once */
  setup_wide();
  lbo_model_set_param3_word(0, 4);
  lbo_model_forget_faults();
  lbo_model_inject(10, inject_word(1, 0, 0, 5, -1));
  lbo_model_table_store(11, 0, 0x4000, 1);
  wide_job(6, 400, &p, &flag, &adj_void);
  CHECK(p.status == 1 && flag == 0 && lbo_model_mem_count(5000, 0) == 1,
        "cluster dense CE: status %d count %d", p.status, lbo_model_mem_count(5000, 0));
  lbo_model_forget_faults();

  /* A column-store UE in word 1 stops the sweep before merge 1, and the record keeps the
     result of merge 0, which is already the combination of c1 and c3. Clusters {c0, c1}
     and {c2, c3} take a flip each, and c5 to c12 are costly copies of c0 past the region,
     so u[8] and u[9] fill word 1. */
  static const char *const store_rows[] = {"1100011111111", "1100011111111", "0011000000000",
                                           "0011000000000", "0000100000000", "0000100000000"};
  char dir[4200];
  snprintf(dir, sizeof(dir), "%s_store", case_dir);
  CHECK(write_case(dir, "13 6 1 0 1 0", store_rows, 6,
                   (const int[]){7, 4, 11, 8, 13, 40, 41, 42, 43, 44, 45, 46, 47}, 13) == 0,
        "write store case");
  for (int upset = 0; upset < 2; upset++) {
    lbo_model_init(64, 32);
    CHECK(lbo_model_load_bank(0, dir) == 0, "load store case");
    lbo_model_set_param3_word(0, 4);
    lbo_model_set_bank_valid(0, 1);
    lbo_model_set_enable(1);
    lbo_model_set_delay(400);
    memset(syn_sv, 0, sizeof(syn_sv));
    syn_sv[0] = 0x3f;
    CHECK(lbo_model_frame(20, 1000, 1000, 1001, 0, syn_sv) == 0, "store job");
    unsigned long long first = lbo_model_cstore_write(0), second = lbo_model_cstore_write(1);
    CHECK(first == 1144 && second == 1146, "store writes at %llu and %llu", first, second);
    if (upset) lbo_model_inject(first, inject_word(3, 0, 0, 5, 6));
    CHECK(pop(&p) == 1 && sv_is(cor_sv, "0101100000000") &&
              p.status == (upset ? 2 : 1) && p.scored == (upset ? 9 : 11) &&
              lbo_model_job_mem(&adj_void) == upset,
          "store UE %d: status %d scored %d", upset, p.status, p.scored);
  }
  CHECK(next_rec(&reason, &id) == 1179 && reason == 13, "store record at merge 1 less one");
}

/* Timed dense upsets on the split case of the cluster probe, k* = 5 and perm the identity.
   OSD-0 is ready at E0 = 1157, the load reads sorted position k in 1064 + k and the labelling
   reads region column j in 1135 + j. The combination flips c1, c3 and c4, and the OSD-CS best
   c1, c2 and c4. */
static char split_dir[4200];

static void split_setup(void)
{
  lbo_model_init(64, 32);
  lbo_model_forget_faults();
  CHECK(lbo_model_load_bank(0, split_dir) == 0, "load split case");
  lbo_model_set_param3_word(0, 4);
  lbo_model_set_bank_valid(0, 1);
  lbo_model_set_enable(1);
  lbo_model_set_delay(400);
  memset(syn_sv, 0, sizeof(syn_sv));
  syn_sv[0] = 0x3f;
}

static void test_dense_flip(void)
{
  static const char *const split_rows[] = {"110000", "110001", "001101",
                                           "001100", "000010", "000010"};
  const struct {
    unsigned long long t;
    int column, bit0, bit1, status, flag, record, ce, ue;
    const char *cor;
    int next_status;
  } cases[] = {
      /* label reads alone */
      {1100, 3, 3, 20, 1, 1, 1156, 0, 1, "011010", 4},
      {1067, 3, 3, 20, 1, 1, 1156, 0, 1, "011010", 4},
      {1137, 3, 3, 20, 1, 1, 1156, 0, 1, "011010", 4},
      {1134, 0, 0, 71, 1, 1, 1156, 0, 1, "011010", 4},
      /* the load first */
      {1066, 3, 3, 20, 4, 1, 1156, 0, 1, "000000", 4},
      {900, 3, 3, 20, 4, 1, 1156, 0, 1, "000000", 4},
      /* after the label read, and past the region */
      {1138, 3, 3, 20, 1, 0, -1, 0, 0, "010110", 4},
      {1100, 5, 3, 20, 1, 0, -1, 0, 0, "010110", 4},
      /* single flips are corrected */
      {1100, 3, 9, -1, 1, 0, -1, 1, 0, "010110", 1},
      {1066, 4, 70, -1, 1, 0, -1, 1, 0, "010110", 1},
  };
  packet_t p;
  int reason, id, info, addr;

  snprintf(split_dir, sizeof(split_dir), "%s_split", case_dir);
  CHECK(write_case(split_dir, "6 6 1 0 1 0", split_rows, 6, (const int[]){7, 4, 11, 8, 13, 40},
                   6) == 0,
        "write split case");
  for (size_t c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    split_setup();
    if (cases[c].t < 1000)
      lbo_model_dense_flip(cases[c].t, 0, cases[c].column, 0, cases[c].bit0, cases[c].bit1);
    CHECK(lbo_model_frame(40, 1000, 1000, 1001, 0, syn_sv) == 0, "dense flip %zu: admitted", c);
    if (cases[c].t >= 1000)
      lbo_model_dense_flip(cases[c].t, 0, cases[c].column, 0, cases[c].bit0, cases[c].bit1);
    CHECK(pop(&p) == 1 && p.status == cases[c].status && sv_is(cor_sv, cases[c].cor) &&
              lbo_model_job_mem(&addr) == cases[c].flag,
          "dense flip %zu at %llu: status %d flag %d", c, cases[c].t, p.status,
          lbo_model_job_mem(&addr));
    CHECK(next_rec(&reason, &id) == cases[c].record && (cases[c].record < 0 || reason == 11),
          "dense flip %zu: record", c);
    CHECK(lbo_model_mem_count(1158, 1) == 0 && lbo_model_mem_count(1159, 1) == cases[c].ue &&
              lbo_model_mem_count(1159, 0) == cases[c].ce,
          "dense flip %zu: counts %d %d", c, lbo_model_mem_count(1159, 0),
          lbo_model_mem_count(1159, 1));
    if (cases[c].ue)
      CHECK(lbo_model_mem_capture(5000, 1, &info, &addr) == 1 && info == 3 &&
                addr == cases[c].column,
            "dense flip %zu: UE capture %x %d", c, info, addr);
    if (cases[c].ce)
      CHECK(lbo_model_mem_capture(5000, 0, &info, &addr) == 1 &&
                info == (3 | cases[c].bit0 << 10) && addr == cases[c].column,
            "dense flip %zu: CE capture %x %d", c, info, addr);

    /* the next job on the bank sees the flip from its load on */
    CHECK(lbo_model_frame(41, 1500, 1500, 1501, 0, syn_sv) == 0, "dense flip %zu: next job", c);
    CHECK(pop(&p) == 1 && p.status == cases[c].next_status &&
              lbo_model_job_mem(&addr) == (cases[c].next_status == 4),
          "dense flip %zu: next job status %d", c, p.status);
    CHECK(lbo_model_unpredicted() == 0, "dense flip %zu: predicted", c);
  }

  /* A load CE and a label UE of one chunk: the second flip lands between the two reads */
  split_setup();
  lbo_model_dense_flip(990, 0, 2, 0, 3, -1);
  CHECK(lbo_model_frame(42, 1000, 1000, 1001, 0, syn_sv) == 0, "CE then UE: admitted");
  lbo_model_dense_flip(1080, 0, 2, 0, 17, -1);
  CHECK(pop(&p) == 1 && p.status == 1 && sv_is(cor_sv, "011010") &&
            lbo_model_job_mem(&addr) == 1,
        "CE then UE: status %d", p.status);
  CHECK(lbo_model_mem_count(5000, 0) == 1 && lbo_model_mem_count(5000, 1) == 1,
        "CE then UE: one of each");
  CHECK(lbo_model_mem_capture(5000, 0, &info, &addr) == 1 && info == (3 | 3 << 10) && addr == 2,
        "CE then UE: CE capture %x %d", info, addr);
  CHECK(next_rec(&reason, &id) == 1156 && reason == 11 && id == 42, "CE then UE: record");

  /* A table write of the unit clears the flips, and a flip of a padding bit is not stored */
  lbo_model_table_store(1600, 0, 0x4000 + 2 * 8, 1);
  lbo_model_dense_flip(1601, 0, 2, 0, 40, 50);
  CHECK(lbo_model_frame(43, 2000, 2000, 2001, 0, syn_sv) == 0, "after the rewrite: admitted");
  CHECK(pop(&p) == 1 && p.status == 1 && sv_is(cor_sv, "010110") &&
            lbo_model_job_mem(&addr) == 0,
        "after the rewrite: status %d", p.status);

  /* Two jobs in flight on the bank: the flip lands between the label reads of the first
     and the load of the second, so each sees it once */
  split_setup();
  CHECK(lbo_model_frame(44, 1000, 1000, 1001, 0, syn_sv) == 0, "two jobs: first admitted");
  CHECK(lbo_model_frame(45, 1010, 1010, 1011, 0, syn_sv) == 0, "two jobs: second admitted");
  lbo_model_dense_flip(1137, 0, 3, 0, 3, 20);
  CHECK(pop(&p) == 1 && p.id == 44 && p.status == 1 && sv_is(cor_sv, "011010"),
        "two jobs: first status %d", p.status);
  CHECK(pop(&p) == 1 && p.id == 45 && p.status == 4 && lbo_model_job_mem(&addr) == 1,
        "two jobs: second status %d", p.status);
  CHECK(lbo_model_mem_count(5000, 1) == 2 && lbo_model_unpredicted() == 0, "two jobs: two UEs");
  lbo_model_forget_faults();
}

/* ROWS ABOVE WEIGHT 12 */
/* Flooding min-sum written from the pass rules for a hard job, one message per edge: check
   pass k takes q = sat(P - m), each edge gets the least |q| of the others (from 63) with the
   product of their signs and s, scaled by floor((alpha x + r) / 16) with r = 8 on a bank
   wider than N_OSD and 0 on any other. Returns the convergence pass or -1, with the
   posteriors after min(passes, I) passes. */
static int ref_flooding(const lbo_code_t *c, const uint64_t *s, int passes, int *post)
{
  static int msg[LBO_M_LIMIT][LBO_ROW_WEIGHT], next[LBO_M_LIMIT][LBO_ROW_WEIGHT];
  int r = c->n > c->n_osd ? 8 : 0;
  for (int i = 0; i < c->m; i++)
    for (int t = 0; t < c->row_deg[i]; t++) msg[i][t] = 0;
  for (int j = 0; j < c->n; j++) post[j] = c->prior[j];

  for (int k = 0;; k++) {
    int ok = 1;
    for (int i = 0; i < c->m && ok; i++) {
      int parity = 0;
      for (int t = 0; t < c->row_deg[i]; t++) parity ^= post[c->row_col[i][t]] < 0;
      ok = parity == (int)(s[i >> 6] >> (i & 63) & 1);
    }
    if (ok) return k;
    if (k == c->iters || k == passes) return -1;

    for (int i = 0; i < c->m; i++)
      for (int t = 0; t < c->row_deg[i]; t++) {
        int mag = 63;
        int sign = (int)(s[i >> 6] >> (i & 63) & 1);
        for (int o = 0; o < c->row_deg[i]; o++) {
          if (o == t) continue;
          int x = post[c->row_col[i][o]] - msg[i][o];
          x = x > 63 ? 63 : (x < -63 ? -63 : x);
          if ((x < 0 ? -x : x) < mag) mag = x < 0 ? -x : x;
          sign ^= x < 0;
        }
        int v = (c->alpha * mag + r) / 16;
        next[i][t] = sign ? -v : v;
      }
    for (int j = 0; j < c->n; j++) post[j] = c->prior[j];
    for (int i = 0; i < c->m; i++)
      for (int t = 0; t < c->row_deg[i]; t++) {
        msg[i][t] = next[i][t];
        post[c->row_col[i][t]] += msg[i][t];
      }
  }
}

/* The BP trace of a bank whose rows are heavier than release 1.4 allowed, pass by pass
   against ref_flooding on random errors. */
static void test_wide_rows(const char *dir, int n_max, int m_max)
{
  static lbo_code_t c;
  static int post[LBO_N_LIMIT];
  static svBitVecVal hd_sv[COL_SV], post_sv[POST_SV];
  int heaviest = 0, differ = 0, traced = 0;
  if (lbo_load_code(&c, dir)) return;
  for (int i = 0; i < c.m; i++)
    if (c.row_deg[i] > heaviest) heaviest = c.row_deg[i];
  if (heaviest <= 12) return;

  lbo_model_init(n_max, m_max);
  CHECK(lbo_model_load_bank(0, dir) == 0, "%s: load", dir);
  for (int sample = 0; sample < 3; sample++) {
    uint64_t e[LBO_NW] = {0}, syn[LBO_MW];
    for (int x = 0; x < 4; x++) {
      int j = (int)(rng_next() % (uint64_t)c.n);
      e[j >> 6] |= (uint64_t)1 << (j & 63);
    }
    parity_of(&c, e, syn);
    memset(syn_sv, 0, sizeof(syn_sv));
    for (int i = 0; i < c.m; i++)
      if (syn[i >> 6] >> (i & 63) & 1) syn_sv[i >> 5] |= (svBitVecVal)1 << (i & 31);
    const int passes[] = {0, 1, 2, 5, c.iters};
    int want = ref_flooding(&c, syn, LBO_ITER_LIMIT, post);
    for (int p = 0; p < 5; p++) {
      int conv = lbo_model_bp_trace(0, syn_sv, passes[p], hd_sv, post_sv);
      ref_flooding(&c, syn, passes[p], post);
      int bad = conv != want;
      for (int j = 0; j < c.n && !bad; j++) {
        unsigned v = 0;
        for (int b = 0; b < 10; b++)
          v |= (post_sv[(10 * j + b) >> 5] >> ((10 * j + b) & 31) & 1u) << b;
        int value = v >= 512 ? (int)v - 1024 : (int)v;
        bad = value != post[j] || (int)(hd_sv[j >> 5] >> (j & 31) & 1) != (post[j] < 0);
      }
      differ += bad;
      traced++;
    }
  }
  printf("%s: rows of weight %d, %d traces against the reference\n", dir, heaviest, traced);
  CHECK(differ == 0, "%s: %d of %d traces differ from the reference", dir, differ, traced);
}

/* RESTRICTED OSD VECTORS */
/* OSD alone on the posteriors of each vector in a case's osd_vectors.txt, against the
   outcome that the generator computed with galois. */
static void check_osd_vectors(const char *dir)
{
  static char line[65536];
  static int post[LBO_N_LIMIT];
  char path[8500];
  int vectors = 0, outside = 0;
  snprintf(path, sizeof(path), "%s/osd_vectors.txt", dir);
  FILE *f = fopen(path, "r");
  if (!f) return;
  if (lbo_load_code(&code, dir)) {
    CHECK(0, "%s: cannot load", dir);
    fclose(f);
    return;
  }
  CHECK(code.n > code.n_osd, "%s: vectors on a code without restricted OSD", dir);

  for (;;) {
    uint64_t syn[LBO_MW] = {0}, want[LBO_NW] = {0};
    int status, rank, k_count, cost, used;

    /* posteriors, syndrome, outcome */
    if (!fgets(line, sizeof(line), f)) break;
    if (line[0] == '#') continue;
    if ((int)strcspn(line, "\r\n") != 2 * code.n) {
      CHECK(0, "%s: posterior line %d is short", path, vectors);
      break;
    }
    for (int j = 0; j < code.n; j++) {
      unsigned byte;
      sscanf(line + 2 * j, "%2x", &byte);
      post[j] = (int)(signed char)byte;
    }
    if (!fgets(line, sizeof(line), f) || (int)strcspn(line, "\r\n") != code.m) {
      CHECK(0, "%s: syndrome line %d", path, vectors);
      break;
    }
    for (int i = 0; i < code.m; i++)
      if (line[i] == '1') syn[i >> 6] |= (uint64_t)1 << (i & 63);
    if (!fgets(line, sizeof(line), f) ||
        sscanf(line, "%d %d %d %d%n", &status, &rank, &k_count, &cost, &used) != 4) {
      CHECK(0, "%s: outcome line %d", path, vectors);
      break;
    }
    if (status == 5) {
      for (int j = 0; j < code.n; j++)
        if (post[j] < 0) want[j >> 6] |= (uint64_t)1 << (j & 63);
    } else {
      int column, more;
      for (char *at = line + used; sscanf(at, "%d%n", &column, &more) == 1; at += more)
        want[column >> 6] |= (uint64_t)1 << (column & 63);
    }

    lbo_fx_osd(&code, code.prior, post, syn, &res);
    CHECK(res.status == status && res.rank == rank && res.k_nonpivot == k_count &&
              res.cost == cost && !memcmp(res.cor, want, sizeof(want)),
          "%s: vector %d gives status %d rank %d K %d cost %g, galois %d %d %d %d", dir, vectors,
          res.status, res.rank, res.k_nonpivot, res.cost, status, rank, k_count, cost);
    outside += status == 5;
    vectors++;
  }
  fclose(f);
  printf("%s: %d restricted OSD vectors, %d outside the span of the OSD columns\n", dir, vectors,
         outside);
  CHECK(vectors > 0 && outside > 0, "%s: vectors missing", dir);
}

static int walk_cases(const char *root)
{
  int found = 0, augmented = 0;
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
      check_osd_vectors(dir);
      soft_cross_check(dir);
      augmented += soft_vs_augmented(dir);
      test_soft_transactions(dir);
      if (!strcmp(b->d_name, "full")) test_wide_rows(dir, 4096, 256);
      if (!strcmp(b->d_name, "full")) test_budget(dir, 4096, 256);
      if (!strcmp(b->d_name, "layout")) test_budget(dir, 128, 64);
      if (!strcmp(b->d_name, "small")) test_budget(dir, 128, 32);
      found++;
    }
    closedir(codes);
  }
  closedir(builds);
  printf("%d generated cases traced against the syndrome-node graph\n", augmented);
  CHECK(augmented > 0, "no generated case has room for the syndrome-node graph");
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
  {
    static char row[2049];
    static int prior[2048];
    const char *rows[] = {row};
    memset(row, '0', 2048);
    memset(row, '1', 12);
    for (int j = 0; j < 2048; j++) prior[j] = 20;
    snprintf(long_dir, sizeof(long_dir), "%.*s/selftest_long", len, slash ? argv[0] : ".");
    if (write_case(long_dir, "2048 1 12 0 1 4", rows, 1, prior, 2048)) {
      printf("cannot write %s\n", long_dir);
      return 1;
    }
  }

  test_bp();
  test_osd();
  test_restricted();
  test_sort();
  test_trace();
  test_erasure();
  test_schedule();
  test_cutoff();
  test_restricted_job();
  test_engines();
  test_admission();
  test_bank_switch();
  test_step();
  test_memory();
  test_sched_flip();
  test_soft_split();
  test_soft_bp();
  test_colex();
  test_sweep_enumeration();
  test_sweep_counts();
  test_soft_jobs();
  test_sweep_jobs();
  test_probe();
  test_layered_trace();
  test_cluster_cases();
  test_cluster_random();
  test_double_build();
  test_param_words();
  test_layered_equivalence();
  test_cluster_probe();
  test_cluster_memory();
  test_dense_flip();
  test_carry_rule();
  test_window_jobs();
  test_spared_packet();

  if (argc > 1) {
    int found = walk_cases(argv[1]);
    printf("%d generated cases checked in %s\n", found, argv[1]);
    CHECK(found > 0, "no generated cases in %s", argv[1]);
  }

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

/* DOUBLE-PRECISION CORE */
/* The build links this program with the fixed-point model only, so the double core is
   compiled in here. Its definitions are static apart from the lbo_dbl_ entry points. */
#define LBO_MODEL_DOUBLE
#include "lbo_model.c"
