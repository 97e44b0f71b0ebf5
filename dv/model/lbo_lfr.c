#include "lbo_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define OTHER_ROWS_MAX 1024

static lbo_code_t code;
static uint64_t other[OTHER_ROWS_MAX][LBO_NW];  /* echelon basis of the other sector */
static int other_pivot[OTHER_ROWS_MAX];
static int other_rank;

static uint64_t rng_state;

static uint64_t rng_next(void)
{
  uint64_t z = (rng_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static double rng_uniform(void) { return (double)(rng_next() >> 11) * (1.0 / 9007199254740992.0); }

/* Reduces v by the basis, leaving zero exactly when v is in its span. */
static int reduce_other(uint64_t *v)
{
  for (int b = 0; b < other_rank; b++)
    if (v[other_pivot[b] >> 6] >> (other_pivot[b] & 63) & 1)
      for (int w = 0; w < LBO_NW; w++) v[w] ^= other[b][w];
  for (int w = 0; w < LBO_NW; w++)
    if (v[w]) return 0;
  return 1;
}

static int load_other(const char *dir)
{
  char path[4200], line[8192];
  snprintf(path, sizeof(path), "%s/hother.txt", dir);
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "lbo_lfr: cannot open %s\n", path);
    return 1;
  }
  while (fgets(line, sizeof(line), f)) {
    size_t len = strcspn(line, "\r\n");
    line[len] = 0;
    if (line[0] == '#' || len == 0) continue;
    if ((int)len != code.n || other_rank >= OTHER_ROWS_MAX) {
      fprintf(stderr, "lbo_lfr: bad row in %s\n", path);
      fclose(f);
      return 1;
    }
    uint64_t *row = other[other_rank];
    memset(row, 0, sizeof(other[0]));
    for (int j = 0; j < code.n; j++)
      if (line[j] == '1') row[j >> 6] |= (uint64_t)1 << (j & 63);
    if (reduce_other(row)) continue;
    int pivot = 0;
    while (!(row[pivot >> 6] >> (pivot & 63) & 1)) pivot++;
    other_pivot[other_rank++] = pivot;
  }
  fclose(f);
  return 0;
}

static void syndrome_of(const uint64_t *v, uint64_t *syn)
{
  memset(syn, 0, sizeof(uint64_t) * LBO_MW);
  for (int j = 0; j < code.n; j++)
    if (v[j >> 6] >> (j & 63) & 1)
      for (int t = 0; t < code.col_deg[j]; t++)
        syn[code.col_row[j][t] >> 6] ^= (uint64_t)1 << (code.col_row[j][t] & 63);
}

static int logical_failure(const uint64_t *err, const uint64_t *cor)
{
  uint64_t residual[LBO_NW], syn[LBO_MW];
  for (int w = 0; w < LBO_NW; w++) residual[w] = err[w] ^ cor[w];
  syndrome_of(residual, syn);
  for (int w = 0; w < LBO_MW; w++)
    if (syn[w]) return 1;
  return !reduce_other(residual);
}

int main(int argc, char **argv)
{
  if (argc < 3) {
    fprintf(stderr, "usage: lbo_lfr CASE_DIR P [SAMPLES [SEED]]\n");
    return 2;
  }
  const char *dir = argv[1];
  double p = atof(argv[2]);
  long samples = argc > 3 ? atol(argv[3]) : 20000;
  unsigned long long seed = argc > 4 ? strtoull(argv[4], NULL, 0) : 1;
  if (!(p > 0 && p < 0.5) || samples < 1) {
    fprintf(stderr, "lbo_lfr: P must lie in (0, 0.5) and SAMPLES be positive\n");
    return 2;
  }
  if (lbo_load_code(&code, dir) || load_other(dir)) return 2;

  /* one prior for every column */
  static int prior_fixed[LBO_N_LIMIT];
  static double prior_double[LBO_N_LIMIT];
  double llr = log((1 - p) / p);
  long quantized = lround(4 * llr);
  if (quantized > 127) quantized = 127;
  if (quantized < -128) quantized = -128;
  for (int j = 0; j < code.n; j++) {
    prior_fixed[j] = (int)quantized;
    prior_double[j] = llr;
    code.prior[j] = (int)quantized;
  }

  long fail_fixed = 0, fail_double = 0, weight = 0;
  lbo_result_t res;
  rng_state = seed;
  for (long s = 0; s < samples; s++) {
    uint64_t err[LBO_NW] = {0}, syn[LBO_MW];
    for (int j = 0; j < code.n; j++)
      if (rng_uniform() < p) {
        err[j >> 6] |= (uint64_t)1 << (j & 63);
        weight++;
      }
    syndrome_of(err, syn);
    lbo_fx_decode(&code, prior_fixed, syn, &res);
    fail_fixed += logical_failure(err, res.cor);
    lbo_dbl_decode(&code, prior_double, syn, &res);
    fail_double += logical_failure(err, res.cor);
  }

  printf("case %s N %d M %d iterations %d alpha %d lambda %d\n", dir, code.n, code.m,
         code.iters, code.alpha, code.lambda);
  printf("p %g prior %ld samples %ld seed %llu mean weight %.3f\n", p, quantized, samples, seed,
         (double)weight / (double)samples);
  printf("logical failures fixed %ld double %ld ratio ", fail_fixed, fail_double);
  if (fail_double > 0)
    printf("%.3f\n", (double)fail_fixed / (double)fail_double);
  else
    printf("%s\n", fail_fixed ? "inf" : "n/a");

  /* Compared in integers, so a count exactly on a band edge passes. */
  int below = 10 * fail_fixed < 9 * fail_double;
  int above = 10 * fail_fixed > 11 * fail_double;
  if (below)
    printf("FAIL fixed more than 10%% below double\n");
  else if (above)
    printf("FAIL fixed more than 10%% above double\n");
  else
    printf("PASS fixed within 10%% of double\n");
  return below || above;
}
