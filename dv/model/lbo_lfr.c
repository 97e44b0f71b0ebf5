#include "lbo_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#define OTHER_ROWS_MAX 2048
#define EXHAUSTIVE_LAMBDA 16
#define LAYERED_ITERS 32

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

/* The path is kept for the messages of the caller. */
static FILE *open_case_file(const char *dir, const char *name, char *path, size_t size)
{
  snprintf(path, size, "%s/%s", dir, name);
  FILE *f = fopen(path, "r");
  if (!f) fprintf(stderr, "lbo_lfr: cannot open %s\n", path);
  return f;
}

/* Rows are strings of N zeros and ones, or, after a line "sparse", lists of column indices. */
static int load_other(const char *dir)
{
  char path[4200], line[8192];
  int sparse = 0;
  FILE *f = open_case_file(dir, "hother.txt", path, sizeof(path));
  if (!f) return 1;
  while (fgets(line, sizeof(line), f)) {
    size_t len = strcspn(line, "\r\n");
    line[len] = 0;
    if (line[0] == '#' || len == 0) continue;
    if (!sparse && !strcmp(line, "sparse")) {
      sparse = 1;
      continue;
    }
    if ((!sparse && (int)len != code.n) || other_rank >= OTHER_ROWS_MAX) {
      fprintf(stderr, "lbo_lfr: bad row in %s\n", path);
      fclose(f);
      return 1;
    }
    uint64_t *row = other[other_rank];
    memset(row, 0, sizeof(other[0]));
    if (sparse) {
      int column, used;
      for (char *at = line; sscanf(at, "%d%n", &column, &used) == 1; at += used) {
        if (column < 0 || column >= code.n) {
          fprintf(stderr, "lbo_lfr: column %d out of range in %s\n", column, path);
          fclose(f);
          return 1;
        }
        row[column >> 6] ^= (uint64_t)1 << (column & 63);
      }
    } else {
      for (int j = 0; j < code.n; j++)
        if (line[j] == '1') row[j >> 6] |= (uint64_t)1 << (j & 63);
    }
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

/* Prior of p on every column, in both builds. */
static long prior_of(double p, int *prior_fixed, double *prior_double)
{
  double llr = log((1 - p) / p);
  long quantized = lround(4 * llr);
  if (quantized > 127) quantized = 127;
  if (quantized < -128) quantized = -128;
  for (int j = 0; j < code.n; j++) {
    prior_fixed[j] = (int)quantized;
    prior_double[j] = llr;
    code.prior[j] = (int)quantized;
  }
  return quantized;
}

static void print_case(const char *dir)
{
  printf("case %s N %d M %d iterations %d alpha %d lambda %d\n", dir, code.n, code.m,
         code.iters, code.alpha, code.lambda);
}

/* Compared in integers, so a count exactly on a band edge passes. */
static int verdict_band(long fail_fixed, long fail_double)
{
  printf("logical failures fixed %ld double %ld ratio ", fail_fixed, fail_double);
  if (fail_double > 0)
    printf("%.3f\n", (double)fail_fixed / (double)fail_double);
  else
    printf("%s\n", fail_fixed ? "inf" : "n/a");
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

/* An order of 0 keeps the case's OSD-CS sweep, and 1 to 4 selects the exhaustive sweep of that
   order over lambda 16. */
static int run_flat(const char *dir, double p, long samples, unsigned long long seed, int order)
{
  static int prior_fixed[LBO_N_LIMIT];
  static double prior_double[LBO_N_LIMIT];
  long quantized = prior_of(p, prior_fixed, prior_double);
  if (order) {
    code.osd_e = 1;
    code.order = order;
    code.lambda = EXHAUSTIVE_LAMBDA;
  }

  /* On a code above N_OSD the double build also runs OSD over every column, as a diagnostic */
  static lbo_code_t whole;
  int restricted = code.n > code.n_osd;
  whole = code;
  whole.n_osd = LBO_N_LIMIT;

  long fail_fixed = 0, fail_double = 0, fail_whole = 0, weight = 0;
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
    if (restricted && res.status != LBO_ST_BP_CONVERGED) {
      lbo_dbl_decode(&whole, prior_double, syn, &res);
      fail_whole += logical_failure(err, res.cor);
    } else if (restricted) {
      fail_whole += logical_failure(err, res.cor);
    }
  }

  print_case(dir);
  printf("p %g prior %ld samples %ld seed %llu mean weight %.3f\n", p, quantized, samples, seed,
         (double)weight / (double)samples);
  if (order) printf("exhaustive sweep of order %d\n", order);
  if (restricted)
    printf("OSD on the first %d of %d sorted columns; double over all %d columns fails %ld\n",
           code.n_osd, code.n, code.n, fail_whole);
  return verdict_band(fail_fixed, fail_double);
}

/* LAYERED AND CLUSTER RUNS */
enum { FEATURE_NONE, FEATURE_LAYERS, FEATURE_CLUSTER };

/* A layered folder's params.txt has a second line, LAYERS and B1 to B7, which the code loader
   leaves alone because a bank takes them from its PARAM3 and PARAM4 words. */
static int load_layers(const char *dir)
{
  char path[4200], line[512];
  FILE *f = open_case_file(dir, "params.txt", path, sizeof(path));
  if (!f) return 1;
  int seen = 0, got = 0;
  while (!got && fgets(line, sizeof(line), f))
    if (line[0] != '#' && line[strspn(line, " \t")] != '\n' && ++seen == 2) {
      int *b = code.bounds;
      got = sscanf(line, "%d %d %d %d %d %d %d %d", &code.layers, &b[0], &b[1], &b[2], &b[3],
                   &b[4], &b[5], &b[6]) == 8;
    }
  fclose(f);
  for (int g = 0; g < 7; g++)
    if (code.bounds[g] < (g ? code.bounds[g - 1] : 0) || code.bounds[g] > 511) got = 0;
  if (!got || code.layers < 1 || code.layers > 7) {
    fprintf(stderr, "lbo_lfr: %s has no line LAYERS B1 .. B7 with 1 to 7 and rising boundaries\n",
            path);
    return 1;
  }
  return 0;
}

/* Each flat sample is decoded with the feature on and off, in both builds, and the band
   applies to the feature on. A layered run takes LAYERED_ITERS passes, and its flooding
   decode as many iterations. */
static int run_paired(const char *dir, int feature, double p, long samples,
                      unsigned long long seed)
{
  static int prior_fixed[LBO_N_LIMIT];
  static double prior_double[LBO_N_LIMIT];
  long quantized = prior_of(p, prior_fixed, prior_double);
  if (feature == FEATURE_LAYERS) {
    if (load_layers(dir)) return 2;
    code.iters = LAYERED_ITERS;
  }
  int layers = code.layers;

  long fail[2][2] = {{0}}, weight = 0, differ = 0;
  long swept = 0, region = 0, clusters = 0, split = 0, combined = 0;  /* fixed cluster mode */
  lbo_result_t fixed[2], res;
  rng_state = seed;
  for (long s = 0; s < samples; s++) {
    uint64_t err[LBO_NW] = {0}, syn[LBO_MW];
    for (int j = 0; j < code.n; j++)
      if (rng_uniform() < p) {
        err[j >> 6] |= (uint64_t)1 << (j & 63);
        weight++;
      }
    syndrome_of(err, syn);
    for (int on = 0; on < 2; on++) {
      if (feature == FEATURE_LAYERS) code.layers = on ? layers : 0;
      if (feature == FEATURE_CLUSTER) code.cluster = on;
      lbo_fx_decode(&code, prior_fixed, syn, &fixed[on]);
      fail[on][0] += logical_failure(err, fixed[on].cor);
      lbo_dbl_decode(&code, prior_double, syn, &res);
      fail[on][1] += logical_failure(err, res.cor);
    }
    differ += memcmp(fixed[0].cor, fixed[1].cor, sizeof(fixed[0].cor)) != 0;
    if (fixed[1].region >= 0) {
      swept++;
      region += fixed[1].region;
      clusters += fixed[1].clusters;
      split += fixed[1].clusters > 1;
      combined += fixed[1].combined;
    }
  }

  print_case(dir);
  printf("p %g prior %ld samples %ld seed %llu mean weight %.3f\n", p, quantized, samples, seed,
         (double)weight / (double)samples);
  if (feature == FEATURE_LAYERS) {
    printf("%d layers, boundaries", layers + 1);
    for (int g = 0; g < 7; g++) printf(" %d", code.bounds[g]);
    printf(", %d passes\n", code.iters);
    printf("flooding at %d iterations: logical failures fixed %ld double %ld\n", code.iters,
           fail[0][0], fail[0][1]);
    printf("fixed corrections that differ from flooding %ld\n", differ);
  } else {
    printf("cluster-local OSD on the OSD-CS candidates\n");
    printf("fixed sweeps %ld: mean region %.1f columns and %.2f clusters, more than one cluster "
           "on %ld, combination released on %ld\n",
           swept, swept ? (double)region / swept : 0.0, swept ? (double)clusters / swept : 0.0,
           split, combined);
    printf("OSD-CS: logical failures fixed %ld double %ld\n", fail[0][0], fail[0][1]);
    printf("fixed corrections that differ from OSD-CS %ld\n", differ);
  }
  return verdict_band(fail[1][0], fail[1][1]);
}

/* ERASURE SAMPLES */
enum { RUN_MAP, RUN_WITHHELD, RUN_SCHEDULE };

#define ERASE_LLR 0

/* The schedule of the schedule runs, the same for every code. */
static int schedule_alpha(int k) { return 8 + k < 16 ? 8 + k : 16; }

static int read_erasure(const char *dir, double *p, double *p_erase, unsigned long long *seed,
                        long *samples)
{
  char path[4200], line[512];
  FILE *f = open_case_file(dir, "erasure.txt", path, sizeof(path));
  if (!f) return 1;
  int got = 0;
  while (!got && fgets(line, sizeof(line), f))
    if (line[0] != '#' && line[strspn(line, " \t")] != '\n')
      got = sscanf(line, "%lf %lf %llu %ld", p, p_erase, seed, samples) == 4;
  fclose(f);
  if (!got || !(*p > 0 && *p < 0.5) || !(*p_erase >= 0 && *p_erase <= 1) || *samples < 1) {
    fprintf(stderr, "lbo_lfr: bad line in %s\n", path);
    return 1;
  }
  return 0;
}

/* Every column takes two draws: erased when the first is below p_e, in error when the second
   is below one half on an erased column and below p on any other. */
static void erasure_sample(double p, double p_erase, uint64_t *err, uint64_t *erased,
                           long *weight, long *erased_count)
{
  memset(err, 0, sizeof(uint64_t) * LBO_NW);
  memset(erased, 0, sizeof(uint64_t) * LBO_NW);
  for (int j = 0; j < code.n; j++) {
    int is_erased = rng_uniform() < p_erase;
    int is_error = rng_uniform() < (is_erased ? 0.5 : p);
    if (is_erased) {
      erased[j >> 6] |= (uint64_t)1 << (j & 63);
      (*erased_count)++;
    }
    if (is_error) {
      err[j >> 6] |= (uint64_t)1 << (j & 63);
      (*weight)++;
    }
  }
}

static int run_erasure(const char *dir, int mode)
{
  static int prior_fixed[LBO_N_LIMIT], ep_fixed[LBO_N_LIMIT];
  static double prior_double[LBO_N_LIMIT], ep_double[LBO_N_LIMIT];
  double p, p_erase;
  unsigned long long seed;
  long samples;
  if (read_erasure(dir, &p, &p_erase, &seed, &samples)) return 2;
  long quantized = prior_of(p, prior_fixed, prior_double);
  code.erase = 1;
  code.erase_llr = ERASE_LLR;
  code.asched = mode == RUN_SCHEDULE;
  for (int k = 0; k < LBO_ITER_LIMIT; k++) code.alpha_sched[k] = schedule_alpha(k);

  long fail_fixed = 0, fail_other = 0, weight = 0, erased_count = 0;
  lbo_result_t res;
  rng_state = seed;
  for (long s = 0; s < samples; s++) {
    uint64_t err[LBO_NW], erased[LBO_NW], syn[LBO_MW];
    erasure_sample(p, p_erase, err, erased, &weight, &erased_count);
    syndrome_of(err, syn);
    lbo_effective_prior(&code, erased, ep_fixed);
    for (int j = 0; j < code.n; j++)
      ep_double[j] = erased[j >> 6] >> (j & 63) & 1 ? ERASE_LLR / 4.0 : prior_double[j];
    lbo_fx_decode(&code, ep_fixed, syn, &res);
    fail_fixed += logical_failure(err, res.cor);
    if (mode == RUN_WITHHELD)
      lbo_fx_decode(&code, prior_fixed, syn, &res);
    else
      lbo_dbl_decode(&code, ep_double, syn, &res);
    fail_other += logical_failure(err, res.cor);
  }

  print_case(dir);
  printf("erasure samples p %g p_e %g prior %ld ERASE_LLR %d samples %ld seed %llu "
         "mean weight %.3f mean erased %.3f\n",
         p, p_erase, quantized, ERASE_LLR, samples, seed, (double)weight / (double)samples,
         (double)erased_count / (double)samples);
  if (mode == RUN_SCHEDULE) {
    printf("scaling schedule");
    for (int k = 0; k < code.iters; k++) printf(" %d", code.alpha_sched[k]);
    printf("\n");
  }
  if (mode != RUN_WITHHELD) return verdict_band(fail_fixed, fail_other);

  printf("logical failures fixed with the map %ld, map withheld %ld\n", fail_fixed, fail_other);
  if (fail_fixed < fail_other) {
    printf("PASS fewer failures with the map\n");
    return 0;
  }
  printf("FAIL no fewer failures with the map\n");
  return 1;
}

/* SOFT SAMPLES */
typedef struct {
  int8_t values[LBO_M_LIMIT];
  uint64_t err[LBO_NW];
} soft_sample_t;

static int hex_digit(int c)
{
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

/* One sample a line: M bytes of v in hex, then the columns in error in ascending order. */
static int parse_soft_line(char *line, soft_sample_t *sample)
{
  memset(sample, 0, sizeof(*sample));
  for (int i = 0; i < code.m; i++) {
    int high = hex_digit(line[2 * i]);
    int low = high < 0 ? -1 : hex_digit(line[2 * i + 1]);
    if (low < 0) return 1;
    sample->values[i] = (int8_t)(uint8_t)(high << 4 | low);
  }
  char *rest = line + 2 * code.m;
  int last = -1;
  while (*rest) {
    if (*rest != ' ') return 1;
    char *end;
    long column = strtol(rest + 1, &end, 10);
    if (end == rest + 1 || column <= last || column >= code.n) return 1;
    sample->err[column >> 6] |= (uint64_t)1 << (column & 63);
    last = (int)column;
    rest = end;
  }
  return 0;
}

static soft_sample_t *read_soft(const char *path, double *p, double *sigma,
                                unsigned long long *seed, long *samples)
{
  static char line[8192];
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "lbo_lfr: cannot open %s\n", path);
    return NULL;
  }
  int got = 0;
  while (!got && fgets(line, sizeof(line), f))
    if (line[0] != '#' && line[strspn(line, " \t")] != '\n')
      got = sscanf(line, "%lf %lf %llu %ld", p, sigma, seed, samples) == 4;
  if (!got || !(*p > 0 && *p < 0.5) || !(*sigma > 0) || *samples < 1) {
    fprintf(stderr, "lbo_lfr: bad parameter line in %s\n", path);
    fclose(f);
    return NULL;
  }

  soft_sample_t *set = malloc(sizeof(soft_sample_t) * (size_t)*samples);
  long count = 0;
  int bad = !set;
  while (!bad && fgets(line, sizeof(line), f)) {
    size_t len = strcspn(line, "\r\n");
    if (line[0] == '#') continue;
    line[len] = 0;
    bad = count >= *samples || len < 2 * (size_t)code.m || parse_soft_line(line, &set[count]);
    count++;
  }
  fclose(f);
  if (bad || count != *samples) {
    fprintf(stderr, "lbo_lfr: %s: sample %ld is bad or the file does not hold %ld samples\n",
            path, count, *samples);
    free(set);
    return NULL;
  }
  return set;
}

/* A soft decode fails on flips that differ from the measurement errors (returns 2) and on a
   residual that leaves a syndrome or is a nontrivial logical (returns 1). */
static int soft_failure(const uint64_t *err, const uint64_t *wrong, const lbo_result_t *res)
{
  for (int w = 0; w < LBO_MW; w++)
    if (res->flips[w] != wrong[w]) return 2;
  return logical_failure(err, res->cor);
}

static int run_soft(const char *dir, const char *path)
{
  static int prior_fixed[LBO_N_LIMIT], mu[LBO_M_LIMIT], mu_base[LBO_M_LIMIT];
  static double prior_double[LBO_N_LIMIT], mu_double[LBO_M_LIMIT];
  double p, sigma;
  unsigned long long seed;
  long samples;
  soft_sample_t *set = read_soft(path, &p, &sigma, &seed, &samples);
  if (!set) return 2;
  long quantized = prior_of(p, prior_fixed, prior_double);
  code.soft = 1;

  /* Baseline mu from the measurement-error rate of the whole set */
  long wrong_count = 0, saturated = 0, weight = 0;
  for (long s = 0; s < samples; s++) {
    uint64_t truth[LBO_MW], syn[LBO_MW];
    syndrome_of(set[s].err, truth);
    lbo_soft_split(code.m, set[s].values, syn, mu);
    for (int i = 0; i < code.m; i++) {
      wrong_count += (int)((syn[i >> 6] ^ truth[i >> 6]) >> (i & 63) & 1);
      saturated += mu[i] == 63;
    }
    for (int w = 0; w < LBO_NW; w++) weight += __builtin_popcountll(set[s].err[w]);
  }
  double checks = (double)samples * code.m;
  double rate = (double)wrong_count / checks;
  long base = rate > 0 ? lround(4 * log((1 - rate) / rate)) : 63;
  if (base > 63) base = 63;
  if (base < 0) base = 0;
  for (int i = 0; i < code.m; i++) mu_base[i] = (int)base;

  long fail_fixed = 0, fail_double = 0, fail_base = 0, flips_wrong = 0;
  double diff_sum = 0, diff_square = 0;
  lbo_result_t res;
  for (long s = 0; s < samples; s++) {
    uint64_t truth[LBO_MW], syn[LBO_MW], wrong[LBO_MW];
    syndrome_of(set[s].err, truth);
    lbo_soft_split(code.m, set[s].values, syn, mu);
    for (int w = 0; w < LBO_MW; w++) wrong[w] = syn[w] ^ truth[w];
    /* The double build takes the LLR that the readout byte stands for, without the limit of
       63 that the fixed-point reliability has. */
    for (int i = 0; i < code.m; i++) mu_double[i] = abs(set[s].values[i]) / 4.0;

    lbo_fx_decode_soft(&code, prior_fixed, syn, mu, &res);
    int kind = soft_failure(set[s].err, wrong, &res);
    fail_fixed += kind != 0;
    flips_wrong += kind == 2;
    lbo_dbl_decode_soft(&code, prior_double, syn, mu_double, &res);
    fail_double += soft_failure(set[s].err, wrong, &res) != 0;
    lbo_fx_decode_soft(&code, prior_fixed, syn, mu_base, &res);
    int failed_base = soft_failure(set[s].err, wrong, &res) != 0;
    fail_base += failed_base;

    double diff = failed_base - (kind != 0);
    diff_sum += diff;
    diff_square += diff * diff;
  }
  free(set);

  print_case(dir);
  printf("soft samples %s\n", path);
  printf("soft samples p %g sigma %g prior %ld samples %ld seed %llu mean weight %.3f\n", p, sigma,
         quantized, samples, seed, (double)weight / (double)samples);
  printf("measurement errors %.5f of checks (%.3f a sample), mu = 63 on %.4f of checks\n", rate,
         (double)wrong_count / (double)samples, (double)saturated / checks);
  printf("fixed failures with flips that differ from the measurement errors %ld of %ld\n",
         flips_wrong, fail_fixed);
  int failed = verdict_band(fail_fixed, fail_double);

  /* Paired difference, baseline failure minus soft failure, summed over the samples */
  double variance = 0;
  if (samples > 1) variance = (diff_square - diff_sum * diff_sum / samples) / (samples - 1);
  double deviation = sqrt(variance * samples);
  printf("baseline mu %ld: failures soft %ld baseline %ld difference %ld standard deviation %.1f "
         "(%.1f deviations)\n",
         base, fail_fixed, fail_base, fail_base - fail_fixed, deviation,
         deviation > 0 ? (fail_base - fail_fixed) / deviation : 0.0);
  if (rate > 0 && fail_base - fail_fixed > 3 * deviation) {
    printf("PASS soft below baseline by more than three deviations\n");
  } else {
    printf("FAIL soft not below baseline by more than three deviations\n");
    failed = 1;
  }
  return failed;
}

static double elapsed(const struct timespec *start)
{
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (double)(now.tv_sec - start->tv_sec) + 1e-9 * (double)(now.tv_nsec - start->tv_nsec);
}

/* WINDOW RUNS */
enum { WINDOW_FIRST, WINDOW_STEADY, WINDOW_LAST, WINDOW_KINDS };
enum { CHAIN_FIXED, CHAIN_DOUBLE, CHAIN_WHOLE, CHAINS };

#define OBSERVABLES_MAX 64
#define WINDOWS_MAX 64

typedef struct {
  lbo_code_t code;
  lbo_code_t whole;                /* the same code with OSD over every column */
  int rounds, commit, committed, shift;
  int shot_rounds, shot_windows, checks, observables;
  double noise;
  char siblings[WINDOW_KINDS][256];
  uint64_t flips[LBO_N_LIMIT];     /* observables that column j flips, bit o */
  double prior[LBO_N_LIMIT];       /* ln((1 - p) / p) of the column's faults */
} window_t;

static window_t windows[WINDOW_KINDS];
static const char *const window_kinds[WINDOW_KINDS] = {"first", "steady", "last"};

/* Lines of window.txt: KIND W C NC SH, the three folder names, ROUNDS WINDOWS CHECKS
   OBSERVABLES P, the observable rows, the column probabilities and "end". A kind below 0
   takes the kind that the file names. */
static int load_window(window_t *w, const char *dir, int *kind)
{
  static char line[8192];
  char path[4200], name[32] = "";
  FILE *f = open_case_file(dir, "window.txt", path, sizeof(path));
  if (!f) return 1;
  int stage = 0, row = 0, column = 0, bad = 0;
  while (!bad && stage < 5 && fgets(line, sizeof(line), f)) {
    size_t len = strcspn(line, "\r\n");
    line[len] = 0;
    if (line[0] == '#' || len == 0) continue;
    switch (stage) {
      case 0:
        bad = sscanf(line, "%31s %d %d %d %d", name, &w->rounds, &w->commit, &w->committed,
                     &w->shift) != 5;
        for (int k = 0; k < WINDOW_KINDS && *kind < 0; k++)
          if (!strcmp(name, window_kinds[k])) *kind = k;
        bad |= *kind < 0 || strcmp(name, window_kinds[*kind]);
        stage = 1;
        break;
      case 1:
        bad = sscanf(line, "%255s %255s %255s", w->siblings[0], w->siblings[1],
                     w->siblings[2]) != 3;
        stage = 2;
        break;
      case 2:
        bad = sscanf(line, "%d %d %d %d %lf", &w->shot_rounds, &w->shot_windows, &w->checks,
                     &w->observables, &w->noise) != 5 ||
              w->observables < 1 || w->observables > OBSERVABLES_MAX;
        stage = 3;
        break;
      case 3:
        bad = (int)len != w->code.n;
        for (int j = 0; j < w->code.n && !bad; j++) {
          bad = line[j] != '0' && line[j] != '1';
          if (line[j] == '1') w->flips[j] |= (uint64_t)1 << row;
        }
        if (++row == w->observables) stage = 4;
        break;
      default:
        if (!strcmp(line, "end")) {
          stage = 5;
          break;
        }
        for (char *at = line; !bad && *at;) {
          char *end;
          double p = strtod(at, &end);
          if (end == at) break;
          bad = column >= w->code.n || !(p > 0 && p < 0.5);
          if (!bad) w->prior[column++] = log((1 - p) / p);
          at = end;
        }
        break;
    }
  }
  fclose(f);
  if (bad || stage != 5 || column != w->code.n) {
    fprintf(stderr, "lbo_lfr: %s is bad or short\n", path);
    return 1;
  }
  return 0;
}

/* The folder given is one of the three, and window.txt names the others beside it. */
static int load_windows(const char *dir)
{
  char parent[4096];
  snprintf(parent, sizeof(parent), "%s", dir);
  size_t len = strlen(parent);
  while (len > 1 && parent[len - 1] == '/') parent[--len] = 0;
  char *slash = strrchr(parent, '/');
  if (slash)
    *slash = 0;
  else
    snprintf(parent, sizeof(parent), ".");

  static window_t probe;
  int kind = -1;
  if (lbo_load_code(&probe.code, dir) || load_window(&probe, dir, &kind)) return 1;

  for (int k = 0; k < WINDOW_KINDS; k++) {
    char path[4400];
    window_t *w = &windows[k];
    snprintf(path, sizeof(path), "%s/%s", parent, probe.siblings[k]);
    int want = k;
    memset(w->flips, 0, sizeof(w->flips));
    if (lbo_load_code(&w->code, path) || load_window(w, path, &want)) return 1;
    w->whole = w->code;
    w->whole.n_osd = LBO_N_LIMIT;
    const window_t *f = &windows[0];
    int mismatch = w->code.m != f->code.m || w->rounds != f->rounds ||
                   w->commit != f->commit || w->shift != f->shift ||
                   w->observables != f->observables || w->shot_windows != f->shot_windows ||
                   w->shift != w->commit * w->checks || w->code.m != w->rounds * w->checks ||
                   w->shift >= w->code.m || w->committed < 1 || w->committed > w->code.n ||
                   (k == WINDOW_LAST && w->committed != w->code.n);
    if (mismatch) {
      fprintf(stderr, "lbo_lfr: window.txt of %s does not match the first window\n", path);
      return 1;
    }
  }
  return 0;
}

typedef struct {
  uint64_t raw[WINDOWS_MAX][LBO_MW];
  uint64_t flips;
} shot_t;

/* One shot a line: the raw detectors of each window in hex, digit d holding rows 4d to
   4d + 3 with row 4d in its least significant bit, then the observable flips. */
static int parse_shot(char *line, int count, int rows, int observables, shot_t *shot)
{
  memset(shot, 0, sizeof(*shot));
  int digits = (rows + 3) / 4;
  char *at = line;
  for (int t = 0; t < count; t++) {
    for (int d = 0; d < digits; d++) {
      int value = hex_digit(at[d]);
      if (value < 0 || (4 * d + 4 > rows && value >> (rows - 4 * d))) return 1;
      for (int b = 0; b < 4; b++)
        if (value >> b & 1) shot->raw[t][(4 * d + b) >> 6] |= (uint64_t)1 << ((4 * d + b) & 63);
    }
    at += digits;
    if (*at++ != ' ') return 1;
  }
  for (int o = 0; o < observables; o++) {
    if (at[o] != '0' && at[o] != '1') return 1;
    if (at[o] == '1') shot->flips |= (uint64_t)1 << o;
  }
  return at[observables] != 0;
}

typedef struct {
  uint64_t carry[LBO_MW];
  uint64_t flips;
} chain_t;

static void chain_commit(chain_t *chain, const window_t *w, const uint64_t *cor, int last)
{
  for (int j = 0; j < w->committed; j++)
    if (cor[j >> 6] >> (j & 63) & 1) chain->flips ^= w->flips[j];
  if (!last)
    lbo_model_carry_update(&w->code, w->committed, w->shift, cor, chain->carry);
}

static int run_window(const char *dir, const char *path)
{
  static char line[65536];
  if (load_windows(dir)) return 2;
  const window_t *steady = &windows[WINDOW_STEADY];
  int m = steady->code.m, restricted = 0;
  for (int k = 0; k < WINDOW_KINDS; k++) restricted |= windows[k].code.n > windows[k].code.n_osd;

  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "lbo_lfr: cannot open %s\n", path);
    return 2;
  }
  long shots = 0;
  int count = 0, rows = 0, shift = 0, observables = 0, got = 0;
  unsigned long long seed = 0;
  while (!got && fgets(line, sizeof(line), f))
    if (line[0] != '#' && line[strspn(line, " \t")] != '\n')
      got = sscanf(line, "%ld %d %d %d %d %llu", &shots, &count, &rows, &shift, &observables,
                   &seed) == 6;
  if (!got || shots < 1 || count < 2 || count > WINDOWS_MAX || count != steady->shot_windows ||
      rows != m || shift != steady->shift || observables != steady->observables) {
    fprintf(stderr, "lbo_lfr: %s does not match the windows of %s\n", path, dir);
    fclose(f);
    return 2;
  }

  long fail[CHAINS] = {0}, read = 0, events = 0, reused = 0;
  struct timespec start;
  clock_gettime(CLOCK_MONOTONIC, &start);
  static shot_t shot;
  lbo_result_t fixed, dbl, whole;
  while (fgets(line, sizeof(line), f)) {
    size_t len = strcspn(line, "\r\n");
    if (line[0] == '#') continue;
    line[len] = 0;
    if (read >= shots || parse_shot(line, count, rows, observables, &shot)) {
      fprintf(stderr, "lbo_lfr: %s: shot %ld is bad or more than %ld\n", path, read, shots);
      fclose(f);
      return 2;
    }
    read++;

    chain_t chain[CHAINS];
    memset(chain, 0, sizeof(chain));
    for (int t = 0; t < count; t++) {
      int kind = t == 0 ? WINDOW_FIRST : t == count - 1 ? WINDOW_LAST : WINDOW_STEADY;
      const window_t *w = &windows[kind];
      uint64_t syn[CHAINS][LBO_MW];
      for (int c = 0; c < CHAINS; c++)
        for (int x = 0; x < LBO_MW; x++) syn[c][x] = shot.raw[t][x] ^ chain[c].carry[x];
      for (int x = 0; x < LBO_MW; x++) events += __builtin_popcountll(shot.raw[t][x]);

      lbo_fx_decode(&w->code, w->code.prior, syn[CHAIN_FIXED], &fixed);
      lbo_dbl_decode(&w->code, w->prior, syn[CHAIN_DOUBLE], &dbl);
      /* OSD over every column changes nothing on a syndrome that BP solves */
      if (!memcmp(syn[CHAIN_WHOLE], syn[CHAIN_DOUBLE], sizeof(syn[0])) &&
          (dbl.status == LBO_ST_BP_CONVERGED || !restricted)) {
        whole = dbl;
        reused++;
      } else {
        lbo_dbl_decode(&w->whole, w->prior, syn[CHAIN_WHOLE], &whole);
      }
      chain_commit(&chain[CHAIN_FIXED], w, fixed.cor, kind == WINDOW_LAST);
      chain_commit(&chain[CHAIN_DOUBLE], w, dbl.cor, kind == WINDOW_LAST);
      chain_commit(&chain[CHAIN_WHOLE], w, whole.cor, kind == WINDOW_LAST);
    }
    for (int c = 0; c < CHAINS; c++) fail[c] += chain[c].flips != shot.flips;
  }
  fclose(f);
  if (read != shots) {
    fprintf(stderr, "lbo_lfr: %s holds %ld of %ld shots\n", path, read, shots);
    return 2;
  }
  double seconds = elapsed(&start);

  for (int k = 0; k < WINDOW_KINDS; k++) {
    const window_t *w = &windows[k];
    printf("%s window N %d NC %d M %d L %d\n", window_kinds[k], w->code.n, w->committed,
           w->code.m, w->code.sched_len);
  }
  printf("case %s iterations %d alpha %d lambda %d\n", dir, steady->code.iters,
         steady->code.alpha, steady->code.lambda);
  printf("windows of W %d rounds, C %d committed, SH %d rows; shot of %d rounds in %d windows, "
         "%d observables\n",
         steady->rounds, steady->commit, steady->shift, steady->shot_rounds, count, observables);
  printf("shots %s\n", path);
  printf("circuit noise p %g shots %ld seed %llu mean raw detection events %.3f a window\n",
         steady->noise, shots, seed, (double)events / ((double)shots * count));
  if (restricted)
    printf("OSD on the first %d sorted columns; double over all N columns fails %ld\n",
           steady->code.n_osd, fail[CHAIN_WHOLE]);
  else
    printf("OSD over all N columns in both builds; double over all N columns fails %ld\n",
           fail[CHAIN_WHOLE]);
  printf("time per shot %.2f ms for the three decodes of %d windows (%ld whole-column decodes "
         "taken from double)\n",
         1e3 * seconds / (double)shots, count, reused);
  return verdict_band(fail[CHAIN_FIXED], fail[CHAIN_DOUBLE]);
}

static int run(int argc, char **argv)
{
  static const char *const modes[] = {"map", "withheld", "schedule"};
  const char *dir = argv[1];
  for (int mode = 0; mode < 3; mode++)
    if (!strcmp(argv[2], modes[mode])) {
      if (lbo_load_code(&code, dir) || load_other(dir)) return 2;
      return run_erasure(dir, mode);
    }
  if (!strcmp(argv[2], "window")) {
    if (argc <= 3) {
      fprintf(stderr, "lbo_lfr: the window runs need SHOTS_FILE\n");
      return 2;
    }
    return run_window(argv[1], argv[3]);
  }
  if (!strcmp(argv[2], "soft")) {
    char path[4200];
    if (argc > 3)
      snprintf(path, sizeof(path), "%s", argv[3]);
    else
      snprintf(path, sizeof(path), "%s/soft.txt", dir);
    if (lbo_load_code(&code, dir) || load_other(dir)) return 2;
    return run_soft(dir, path);
  }

  int order = 0, first = 2, feature = FEATURE_NONE;
  if (!strcmp(argv[2], "layered")) feature = FEATURE_LAYERS;
  if (!strcmp(argv[2], "cluster")) feature = FEATURE_CLUSTER;
  if (feature != FEATURE_NONE) first = 3;
  if (feature != FEATURE_NONE && argc <= first) {
    fprintf(stderr, "lbo_lfr: the layered and cluster runs need P\n");
    return 2;
  }
  if (!strcmp(argv[2], "order")) {
    order = argc > 3 ? atoi(argv[3]) : 0;
    first = 4;
    if (order < 1 || order > 4 || argc <= first) {
      fprintf(stderr, "lbo_lfr: the order runs need W from 1 to 4 and P\n");
      return 2;
    }
  }
  double p = atof(argv[first]);
  long samples = argc > first + 1 ? atol(argv[first + 1]) : 20000;
  unsigned long long seed = argc > first + 2 ? strtoull(argv[first + 2], NULL, 0) : 1;
  if (!(p > 0 && p < 0.5) || samples < 1) {
    fprintf(stderr, "lbo_lfr: P must lie in (0, 0.5) and SAMPLES be positive\n");
    return 2;
  }
  if (lbo_load_code(&code, dir) || load_other(dir)) return 2;
  if (feature != FEATURE_NONE) return run_paired(dir, feature, p, samples, seed);
  return run_flat(dir, p, samples, seed, order);
}

int main(int argc, char **argv)
{
  if (argc < 3) {
    fprintf(stderr, "usage: lbo_lfr CASE_DIR P [SAMPLES [SEED]]\n"
                    "       lbo_lfr CASE_DIR order W P [SAMPLES [SEED]]\n"
                    "       lbo_lfr CASE_DIR layered|cluster P [SAMPLES [SEED]]\n"
                    "       lbo_lfr CASE_DIR map|withheld|schedule\n"
                    "       lbo_lfr CASE_DIR soft [SOFT_FILE]\n"
                    "       lbo_lfr WINDOW_DIR window SHOTS_FILE\n");
    return 2;
  }
  struct timespec start;
  clock_gettime(CLOCK_MONOTONIC, &start);
  int failed = run(argc, argv);
  printf("run time %.1f s\n", elapsed(&start));
  return failed;
}
