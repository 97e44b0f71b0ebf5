#include "lbo_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* NUMBER TYPE OF THE BUILD */
#ifdef LBO_MODEL_DOUBLE
typedef double llr_t;
#define CORE(name) lbo_dbl_##name
/* Stand-in for the 63 at which min1 and min2 start, large enough never to win. */
#define MIN_START 1.0e9
#else
typedef int llr_t;
#define CORE(name) lbo_fx_##name
#define MIN_START 63
#endif

#define SW ((LBO_N_LIMIT + 1 + 63) / 64)  /* words of a sorted row with the syndrome column */
#define MSG_MAX 63
#define FLIPS_MAX 4
#define CLUSTERS 8
#define COMB_MAX (2 * CLUSTERS)  /* flipped columns of a cluster combination */
#define GROUPS_MAX 315   /* exhaustive sweep at lambda 16 and w 4, above OSD-CS's N / 8 + 15 */
#define SYN_NODE (-2)    /* idx of a check whose min1 is its syndrome node */

/* OSD COLUMNS */
static int osd_columns(const lbo_code_t *code)
{
  int limit = code->n_osd > 0 ? code->n_osd : LBO_OSD_LIMIT;
  return code->n < limit ? code->n : limit;
}

/* BIT VECTORS */
static inline int bit_get(const uint64_t *v, int i) { return (int)((v[i >> 6] >> (i & 63)) & 1u); }
static inline void bit_set(uint64_t *v, int i) { v[i >> 6] |= (uint64_t)1 << (i & 63); }
static inline void bit_flip(uint64_t *v, int i) { v[i >> 6] ^= (uint64_t)1 << (i & 63); }

/* DECODER STATE OF THE LAST RUN */
typedef struct {
  int conv;
  int passes;                                    /* variable passes run */
  llr_t post[LBO_N_LIMIT];                       /* posteriors after the last pass run */
  uint64_t hd[LBO_ITER_LIMIT + 1][LBO_NW];       /* hard decision after k passes */
  uint64_t flips[LBO_ITER_LIMIT + 1][LBO_MW];    /* syndrome flips of iteration k */
  int perm[LBO_N_LIMIT];
  int rank, k_nonpivot, inconsistent;
  int pivot_col[LBO_M_LIMIT];
  int nonpivot[LBO_N_LIMIT];                     /* u[a], original column */
  int nonpivot_pos[LBO_N_LIMIT];                 /* u[a], sorted position */
  uint64_t reduced[LBO_N_LIMIT][LBO_MW];         /* reduced u[a] over pivot rows */
  uint64_t sol0[LBO_MW];                         /* OSD-0 on pivot rows */
  llr_t cost0;
  int groups;
  int group_set[GROUPS_MAX][FLIPS_MAX];          /* best after each merge */
  int group_weight[GROUPS_MAX];                  /* its flipped columns, 0 for OSD-0 */
  int group_scored[GROUPS_MAX];
  llr_t group_cost[GROUPS_MAX];
  int region, region_np;                         /* k* (-1 for none) and K* */
  int np_cluster[LBO_N_LIMIT];                   /* cluster of u[a], -1 past the region */
  int cluster_live;                              /* ids live after the labelling */
  uint64_t cluster_checks[CLUSTERS][LBO_MW];
  int situations;                                /* LBO_CL_* of the labelling and sweep */
  int cluster_sweep;                             /* the sweep kept cluster bests */
  int res_set[GROUPS_MAX][COMB_MAX];             /* result after each merge */
  int res_weight[GROUPS_MAX];
  int res_comb[GROUPS_MAX];                      /* the result is the combination */
  int res_improved[GROUPS_MAX];                  /* clusters whose best changed there */
  llr_t res_cost[GROUPS_MAX];
  int best_weight[CLUSTERS];                     /* cluster bests after the last merge */
  int best_set[CLUSTERS][2];
  llr_t best_cost[CLUSTERS];
} decoder_t;

static decoder_t dec;
static uint64_t elim_rows[LBO_M_LIMIT][SW];

/* BELIEF PROPAGATION */
static llr_t sat_msg(llr_t x)
{
#ifdef LBO_MODEL_DOUBLE
  return x;
#else
  return x > MSG_MAX ? MSG_MAX : (x < -MSG_MAX ? -MSG_MAX : x);
#endif
}

static int alpha_of(const lbo_code_t *code, int k)
{
  return code->asched ? code->alpha_sched[k] : code->alpha;
}

/* A bank wider than N_OSD rounds the scaled magnitude to nearest, because the floor damps
   BP on its long rows. Smaller banks keep the floor. */
static int rounds_scaling(const lbo_code_t *code)
{
  return code->n > (code->n_osd > 0 ? code->n_osd : LBO_OSD_LIMIT);
}

static llr_t scale_mag(int alpha, llr_t mag, int round)
{
#ifdef LBO_MODEL_DOUBLE
  (void)round;
  return (double)alpha * mag / 16.0;
#else
  return (alpha * mag + (round ? 8 : 0)) >> 4;
#endif
}

/* Layer of check i. Boundaries are non-decreasing, as the block stores them. */
static int layer_of(const lbo_code_t *code, int i)
{
  int layer = 0;
  for (int g = 1; g <= code->layers && g <= 7; g++)
    if (code->bounds[g - 1] <= i) layer = g;
  return layer;
}

/* Runs BP until convergence, the end of check pass I, or after pass_limit
   variable passes, whichever is first. Returns the convergence pass or -1. mu is NULL for
   a hard job. The double build runs soft checks by the same rule in real arithmetic, as it
   does priors: min1 starts at mu and min2 at MIN_START, m_s is scaled without the floor,
   and neither m_s nor F is saturated. On a layered bank pass k rebuilds only the checks of
   layer k mod G_L, and every other check keeps its messages and flip. */
static int bp_run(const lbo_code_t *code, const llr_t *prior, const llr_t *mu,
                  const uint64_t *syndrome, int pass_limit)
{
  static llr_t msg[LBO_M_LIMIT][LBO_ROW_WEIGHT];
  static llr_t q[LBO_M_LIMIT][LBO_ROW_WEIGHT];
  static llr_t min1[LBO_M_LIMIT], min2[LBO_M_LIMIT];
  static int idx[LBO_M_LIMIT], sgn[LBO_M_LIMIT];
  static int layer[LBO_M_LIMIT];
  int n = code->n;
  int m = code->m;
  int iters = code->iters;
  int layer_count = code->layers + 1;
  int round = rounds_scaling(code);

  for (int j = 0; j < n; j++) dec.post[j] = prior[j];
  for (int i = 0; i < m; i++)
    for (int t = 0; t < code->row_deg[i]; t++) msg[i][t] = 0;
  memset(dec.hd, 0, sizeof(dec.hd));
  memset(dec.flips, 0, sizeof(dec.flips));
  for (int j = 0; j < n; j++)
    if (prior[j] < 0) bit_set(dec.hd[0], j);
  dec.conv = -1;
  dec.passes = 0;
  for (int i = 0; i < m; i++) layer[i] = layer_of(code, i);

  for (int k = 0; k <= iters; k++) {
    int ok = 1;
    int active = k % layer_count;

    /* parity of every check */
    for (int i = 0; i < m; i++) {
      int parity = 0;
      for (int t = 0; t < code->row_deg[i]; t++) parity ^= dec.post[code->row_col[i][t]] < 0;
      if ((parity ^ bit_get(dec.flips[k], i)) != bit_get(syndrome, i)) ok = 0;
    }
    if (ok) {
      dec.conv = k;
      return k;
    }
    if (k == iters || dec.passes >= pass_limit) return -1;

    /* check state of the active layer */
    for (int i = 0; i < m; i++) {
      if (layer[i] != active) continue;
      int s = bit_get(syndrome, i);
      llr_t lo1 = MIN_START;
      llr_t lo2 = MIN_START;
      int lo_idx = -1;
      if (mu) {
        lo1 = mu[i];
        lo_idx = SYN_NODE;
      }
      for (int t = 0; t < code->row_deg[i]; t++) {
        llr_t x = sat_msg(dec.post[code->row_col[i][t]] - msg[i][t]);
        llr_t mag = x < 0 ? -x : x;
        q[i][t] = x;
        s ^= x < 0;
        if (mag < lo1) {
          lo2 = lo1;
          lo1 = mag;
          lo_idx = t;
        } else if (mag < lo2) {
          lo2 = mag;
        }
      }
      sgn[i] = s;
      min1[i] = lo1;
      min2[i] = lo2;
      idx[i] = lo_idx;
    }

    /* syndrome flips of iteration k + 1 */
    int alpha = alpha_of(code, k);
    memcpy(dec.flips[k + 1], dec.flips[k], sizeof(dec.flips[k]));
    if (mu)
      for (int i = 0; i < m; i++) {
        if (layer[i] != active) continue;
        llr_t v = scale_mag(alpha, idx[i] == SYN_NODE ? min2[i] : min1[i], round);
        if (sgn[i]) v = -v;
        if (mu[i] + v < 0)
          bit_set(dec.flips[k + 1], i);
        else
          dec.flips[k + 1][i >> 6] &= ~((uint64_t)1 << (i & 63));
      }

    /* variable pass, the other layers send their messages again */
    for (int j = 0; j < n; j++) dec.post[j] = prior[j];
    for (int i = 0; i < m; i++) {
      for (int t = 0; t < code->row_deg[i]; t++) {
        if (layer[i] == active) {
          llr_t v = scale_mag(alpha, t == idx[i] ? min2[i] : min1[i], round);
          if (sgn[i] ^ (q[i][t] < 0)) v = -v;
          msg[i][t] = v;
        }
        dec.post[code->row_col[i][t]] += msg[i][t];
      }
    }
    dec.passes = k + 1;
    for (int j = 0; j < n; j++)
      if (dec.post[j] < 0) bit_set(dec.hd[k + 1], j);
  }
  return -1;
}

/* RELIABILITY SORT */
#ifdef LBO_MODEL_DOUBLE
static const double *sort_key;

static int cmp_post(const void *pa, const void *pb)
{
  int a = *(const int *)pa;
  int b = *(const int *)pb;
  if (sort_key[a] < sort_key[b]) return -1;
  if (sort_key[a] > sort_key[b]) return 1;
  return a - b;
}

static void sort_columns(int n, const double *post)
{
  for (int j = 0; j < n; j++) dec.perm[j] = j;
  sort_key = post;
  qsort(dec.perm, (size_t)n, sizeof(int), cmp_post);
}
#else
static int sort_bin(int post)
{
  int shifted = post >= 0 ? post / 4 : -((-post + 3) / 4);
  if (shifted < -32) shifted = -32;
  if (shifted > 31) shifted = 31;
  return shifted + 32;
}

static void sort_columns(int n, const int *post)
{
  int start[65] = {0};
  for (int j = 0; j < n; j++) start[sort_bin(post[j]) + 1]++;
  for (int b = 0; b < 64; b++) start[b + 1] += start[b];
  for (int j = 0; j < n; j++) dec.perm[start[sort_bin(post[j])]++] = j;
}
#endif

/* ELIMINATION AND OSD-0 */
static int syndrome_nonzero(const uint64_t *syndrome, int m)
{
  for (int i = 0; i < m; i++)
    if (bit_get(syndrome, i)) return 1;
  return 0;
}

/* s' lies in the span of the columns retired so far when no row without a pivot holds it. */
static int syndrome_spanned(const int *order, int rank, int m, int n)
{
  for (int t = rank; t < m; t++)
    if (bit_get(elim_rows[order[t]], n)) return 0;
  return 1;
}

/* Runs over the OSD columns perm[0] .. perm[N'-1] only, with s' in column N'. */
static void eliminate(const lbo_code_t *code, const uint64_t *syndrome)
{
  static int order[LBO_M_LIMIT];
  int n = osd_columns(code);
  int m = code->m;
  int words = (n + 1 + 63) / 64;
  int rank = 0;
  int k_count = 0;

  memset(elim_rows, 0, sizeof(elim_rows));
  for (int k = 0; k < n; k++) {
    int c = dec.perm[k];
    for (int t = 0; t < code->col_deg[c]; t++) bit_set(elim_rows[code->col_row[c][t]], k);
  }
  dec.region = -1;
  for (int i = 0; i < m; i++) {
    if (bit_get(syndrome, i)) bit_set(elim_rows[i], n);
    order[i] = i;
  }
  if (!syndrome_nonzero(syndrome, m)) dec.region = 0;

  for (int k = 0; k < n; k++) {
    if (k > 0 && dec.region < 0 && syndrome_spanned(order, rank, m, n)) dec.region = k;
    int w = k >> 6;
    uint64_t mask = (uint64_t)1 << (k & 63);
    int found = -1;
    for (int t = rank; t < m; t++)
      if (elim_rows[order[t]][w] & mask) {
        found = t;
        break;
      }
    if (found < 0) {
      dec.nonpivot[k_count++] = k;  /* sorted position for now */
      continue;
    }
    int tmp = order[rank];
    order[rank] = order[found];
    order[found] = tmp;
    const uint64_t *pivot = elim_rows[order[rank]];
    for (int t = 0; t < m; t++) {
      uint64_t *row = elim_rows[order[t]];
      if (t == rank || !(row[w] & mask)) continue;
      for (int x = w; x < words; x++) row[x] ^= pivot[x];
    }
    dec.pivot_col[rank] = dec.perm[k];
    rank++;
  }

  if (dec.region < 0 && syndrome_spanned(order, rank, m, n)) dec.region = n;
  dec.rank = rank;
  dec.k_nonpivot = k_count;
  dec.inconsistent = 0;
  for (int t = rank; t < m; t++)
    if (bit_get(elim_rows[order[t]], n)) dec.inconsistent = 1;

  memset(dec.sol0, 0, sizeof(dec.sol0));
  for (int t = 0; t < rank; t++)
    if (bit_get(elim_rows[order[t]], n)) bit_set(dec.sol0, t);

  for (int a = 0; a < k_count; a++) {
    int k = dec.nonpivot[a];
    memset(dec.reduced[a], 0, sizeof(dec.reduced[a]));
    for (int t = 0; t < rank; t++)
      if (bit_get(elim_rows[order[t]], k)) bit_set(dec.reduced[a], t);
    dec.nonpivot_pos[a] = k;
    dec.nonpivot[a] = dec.perm[k];
  }
  if (dec.inconsistent) dec.region = -1;
  dec.region_np = 0;
  while (dec.region_np < k_count && dec.nonpivot_pos[dec.region_np] < dec.region) dec.region_np++;
}

/* CLUSTER LABELLING */
static int uf_parent[LBO_N_LIMIT];

static int uf_find(int x)
{
  while (uf_parent[x] != x) {
    uf_parent[x] = uf_parent[uf_parent[x]];
    x = uf_parent[x];
  }
  return x;
}

static int overlaps(const uint64_t *a, const uint64_t *b)
{
  for (int x = 0; x < LBO_MW; x++)
    if (a[x] & b[x]) return 1;
  return 0;
}

/* Union-find over the region's sorted positions, with the ids of the live clusters on top:
   a new component takes the smallest free id, or joins id 7 when all eight are live, and
   a column that touches several clusters merges them into the smallest id. */
static void label_region(const lbo_code_t *code)
{
  int root[CLUSTERS];
  int live = 0;
  int cluster_of_root[LBO_N_LIMIT];

  memset(dec.cluster_checks, 0, sizeof(dec.cluster_checks));
  for (int k = 0; k < dec.region; k++) {
    const uint64_t *checks = code->col_bits[dec.perm[k]];
    int touched = 0;
    uf_parent[k] = k;
    for (int id = 0; id < CLUSTERS; id++)
      if (live >> id & 1 && overlaps(dec.cluster_checks[id], checks)) touched |= 1 << id;

    int target;
    if (!touched) {
      if (live == (1 << CLUSTERS) - 1) {
        target = CLUSTERS - 1;
        uf_parent[k] = uf_find(root[target]);
        dec.situations |= LBO_CL_SHARED;
      } else {
        target = __builtin_ctz(~live & ((1 << CLUSTERS) - 1));
        live |= 1 << target;
        root[target] = k;
      }
    } else {
      target = __builtin_ctz(touched);
      uf_parent[k] = uf_find(root[target]);
      for (int id = target + 1; id < CLUSTERS; id++) {
        if (!(touched >> id & 1)) continue;
        uf_parent[uf_find(root[id])] = uf_find(root[target]);
        for (int x = 0; x < LBO_MW; x++) dec.cluster_checks[target][x] |= dec.cluster_checks[id][x];
        memset(dec.cluster_checks[id], 0, sizeof(dec.cluster_checks[id]));
        live &= ~(1 << id);
        dec.situations |= LBO_CL_MERGE;
      }
    }
    for (int x = 0; x < LBO_MW; x++) dec.cluster_checks[target][x] |= checks[x];
  }
  dec.cluster_live = live;

  /* cluster of each region non-pivot */
  for (int id = 0; id < CLUSTERS; id++)
    if (live >> id & 1) cluster_of_root[uf_find(root[id])] = id;
  for (int a = 0; a < dec.k_nonpivot; a++)
    dec.np_cluster[a] = a < dec.region_np ? cluster_of_root[uf_find(dec.nonpivot_pos[a])] : -1;

  /* OSD columns past the region that touch two clusters */
  for (int k = dec.region; k < osd_columns(code); k++) {
    int touched = 0;
    for (int id = 0; id < CLUSTERS; id++)
      if (live >> id & 1 && overlaps(dec.cluster_checks[id], code->col_bits[dec.perm[k]]))
        touched++;
    if (touched > 1) dec.situations |= LBO_CL_PAST_JOIN;
  }
  if (dec.region == 0) dec.situations |= LBO_CL_EMPTY;
}

/* SWEEP LISTS */
/* L_k for k = 1 to 4, the k-sets of indices 0 to 15. Masks of one weight taken in
   ascending order are in colexicographic order. */
static int colex_set[FLIPS_MAX + 1][1820][FLIPS_MAX];
static int colex_ready;

static void colex_build(void)
{
  int count[FLIPS_MAX + 1] = {0};
  if (colex_ready) return;
  for (int mask = 1; mask < 1 << 16; mask++) {
    int w = __builtin_popcount((unsigned)mask);
    if (w > FLIPS_MAX) continue;
    int t = 0;
    for (int b = 0; b < 16; b++)
      if (mask >> b & 1) colex_set[w][count[w]][t++] = b;
    count[w]++;
  }
  colex_ready = 1;
}

static int binomial(int n, int k)
{
  long r = 1;
  if (k < 0 || k > n) return 0;
  for (int i = 0; i < k; i++) r = r * (n - i) / (i + 1);
  return (int)r;
}

static int sweep_lambda(const lbo_code_t *code, int k_count)
{
  return code->lambda < k_count ? code->lambda : k_count;
}

static int sweep_order(const lbo_code_t *code)
{
  return code->order < 0 ? 0 : (code->order > FLIPS_MAX ? FLIPS_MAX : code->order);
}

static int sweep_groups(const lbo_code_t *code, int k_count)
{
  int lam = sweep_lambda(code, k_count);
  int groups = 0;
  if (!code->osd_e) return (k_count + 7) / 8 + 15;
  for (int w = 1; w <= sweep_order(code); w++) groups += (binomial(lam, w) + 7) / 8;
  return groups;
}

static int sweep_candidates(const lbo_code_t *code, int k_count)
{
  int lam = sweep_lambda(code, k_count);
  int count = 1;
  if (!code->osd_e) return 1 + k_count + lam * (lam - 1) / 2;
  for (int w = 1; w <= sweep_order(code); w++) count += binomial(lam, w);
  return count;
}

/* Entry e of sweep group g as indices a into u[a]. Returns its weight, 0 when empty. */
static int group_entry(const lbo_code_t *code, int k_count, int g, int e, int *set)
{
  int lam = sweep_lambda(code, k_count);
  if (!code->osd_e) {
    int singles = (k_count + 7) / 8;
    if (g < singles) {
      set[0] = 8 * g + e;
      return set[0] < k_count ? 1 : 0;
    }
    int a = 0;
    int rest = 8 * (g - singles) + e;
    while (rest >= 15 - a) {
      rest -= 15 - a;
      a++;
    }
    set[0] = a;
    set[1] = a + 1 + rest;
    return set[1] < lam ? 2 : 0;
  }
  colex_build();
  for (int w = 1; w <= sweep_order(code); w++) {
    int n_w = binomial(lam, w);
    int groups = (n_w + 7) / 8;
    if (g < groups) {
      int t = 8 * g + e;
      if (t >= n_w) return 0;
      memcpy(set, colex_set[w][t], sizeof(int) * (size_t)w);
      return w;
    }
    g -= groups;
  }
  return 0;
}

/* CANDIDATE SWEEP */
static llr_t candidate_cost(const llr_t *prior, const llr_t *delta, const int *set, int weight)
{
  uint64_t rows[LBO_MW] = {0};
  llr_t cost = dec.cost0;
  for (int f = 0; f < weight; f++) {
    cost += prior[dec.nonpivot[set[f]]];
    for (int x = 0; x < LBO_MW; x++) rows[x] ^= dec.reduced[set[f]][x];
  }
  for (int x = 0; x < LBO_MW; x++) {
    uint64_t v = rows[x];
    while (v) {
      int t = 64 * x + __builtin_ctzll(v);
      cost += delta[t];
      v &= v - 1;
    }
  }
  return cost;
}

/* Lowest-cost candidate of a group or of the sweep so far, weight -1 for none. */
typedef struct {
  int weight;
  int set[FLIPS_MAX];
  llr_t cost;
} pick_t;

static void pick_lower(pick_t *p, const int *set, int weight, llr_t cost)
{
  if (p->weight < 0 || cost < p->cost) {
    p->weight = weight;
    memcpy(p->set, set, sizeof(int) * (size_t)weight);
    p->cost = cost;
  }
}

/* The group winner replaces the best only at a strictly lower cost, so that ties go to the
   earlier candidate. */
static void close_group(int g, const pick_t *group, pick_t *best, int scored)
{
  if (group->weight >= 0 && group->cost < best->cost) *best = *group;
  for (int f = 0; f < FLIPS_MAX; f++) dec.group_set[g][f] = f < best->weight ? best->set[f] : -1;
  dec.group_weight[g] = best->weight;
  dec.group_cost[g] = best->cost;
  dec.group_scored[g] = scored;
}

/* Cost of OSD-0 and the change of cost when a pivot row's bit flips. */
static void cost_base(const llr_t *prior, llr_t *delta)
{
  dec.cost0 = 0;
  for (int t = 0; t < dec.rank; t++) {
    llr_t p = prior[dec.pivot_col[t]];
    if (bit_get(dec.sol0, t)) {
      dec.cost0 += p;
      delta[t] = -p;
    } else {
      delta[t] = p;
    }
  }
}

/* Cluster that a candidate counts for, -1 for none. */
static int candidate_cluster(const int *set, int weight)
{
  int t = dec.np_cluster[set[0]];
  if (set[0] >= dec.region_np || t < 0) return -1;
  for (int f = 1; f < weight; f++)
    if (set[f] >= dec.region_np || dec.np_cluster[set[f]] != t) return -1;
  return t;
}

/* After the merge of group g the cluster bests take their group picks at a strictly lower
   cost, and the result is their combination when it is strictly below the OSD-CS best. */
static void close_clusters(int g, const pick_t *picks, const pick_t *best)
{
  int improved = 0;
  llr_t comb = dec.cost0;
  int weight = 0;
  for (int t = 0; t < CLUSTERS; t++) {
    if (picks[t].weight > 0 && picks[t].cost < dec.best_cost[t]) {
      dec.best_weight[t] = picks[t].weight;
      memcpy(dec.best_set[t], picks[t].set, sizeof(int) * (size_t)picks[t].weight);
      dec.best_cost[t] = picks[t].cost;
      improved |= 1 << t;
    }
    comb += dec.best_cost[t] - dec.cost0;
  }
  dec.res_improved[g] = improved;
  dec.res_comb[g] = comb < best->cost;
  if (dec.res_comb[g]) {
    for (int t = 0; t < CLUSTERS; t++)
      for (int f = 0; f < dec.best_weight[t]; f++) dec.res_set[g][weight++] = dec.best_set[t][f];
    dec.res_cost[g] = comb;
  } else {
    memcpy(dec.res_set[g], best->set, sizeof(int) * (size_t)best->weight);
    weight = best->weight;
    dec.res_cost[g] = best->cost;
  }
  dec.res_weight[g] = weight;
}

static void sweep(const lbo_code_t *code, const llr_t *prior)
{
  static llr_t delta[LBO_M_LIMIT];
  int k_count = dec.k_nonpivot;
  int groups = sweep_groups(code, k_count);
  pick_t best = {0, {0}, 0};
  int scored = 1;

  cost_base(prior, delta);
  best.cost = dec.cost0;
  for (int t = 0; t < CLUSTERS; t++) {
    dec.best_weight[t] = 0;
    dec.best_cost[t] = dec.cost0;
  }
  for (int g = 0; g < groups; g++) {
    pick_t group = {-1, {0}, 0};
    pick_t picks[CLUSTERS];
    for (int t = 0; t < CLUSTERS; t++) picks[t].weight = -1;
    for (int e = 0; e < 8; e++) {
      int set[FLIPS_MAX];
      int weight = group_entry(code, k_count, g, e, set);
      if (!weight) continue;
      llr_t cost = candidate_cost(prior, delta, set, weight);
      pick_lower(&group, set, weight, cost);
      if (dec.cluster_sweep) {
        int t = candidate_cluster(set, weight);
        if (t >= 0) pick_lower(&picks[t], set, weight, cost);
      }
      scored++;
    }
    close_group(g, &group, &best, scored);
    if (dec.cluster_sweep) close_clusters(g, picks, &best);
  }
  dec.groups = groups;
}

/* Error vector of the candidate flipping u[set[0]] .. u[set[weight - 1]]. */
static void candidate_vector(const int *set, int weight, uint64_t *out)
{
  uint64_t rows[LBO_MW];
  memcpy(rows, dec.sol0, sizeof(rows));
  memset(out, 0, sizeof(uint64_t) * LBO_NW);
  for (int f = 0; f < weight; f++) {
    for (int x = 0; x < LBO_MW; x++) rows[x] ^= dec.reduced[set[f]][x];
    bit_flip(out, dec.nonpivot[set[f]]);
  }
  for (int t = 0; t < dec.rank; t++)
    if (bit_get(rows, t)) bit_flip(out, dec.pivot_col[t]);
}

static double vector_cost(const lbo_code_t *code, const llr_t *prior, const uint64_t *v)
{
  double cost = 0;
  for (int j = 0; j < code->n; j++)
    if (bit_get(v, j)) cost += (double)prior[j];
  return cost;
}

static void osd_run(const lbo_code_t *code, const llr_t *prior, const llr_t *post,
                    const uint64_t *syndrome)
{
  sort_columns(code->n, post);
  eliminate(code, syndrome);
  dec.groups = 0;
  dec.situations = 0;
  dec.cluster_live = 0;
  dec.cluster_sweep = code->cluster && !code->osd_e && !dec.inconsistent;
  if (dec.cluster_sweep) label_region(code);
  if (!dec.inconsistent) sweep(code, prior);
}

/* Syndrome that OSD decodes, s xor the flips of the last iteration run. */
static void osd_syndrome(int m, const uint64_t *syndrome, uint64_t *out)
{
  for (int x = 0; x < LBO_MW; x++) out[x] = syndrome[x] ^ dec.flips[dec.passes][x];
  for (int i = m; i < LBO_M_LIMIT; i++) out[i >> 6] &= ~((uint64_t)1 << (i & 63));
}

static void fill_osd_result(const lbo_code_t *code, const llr_t *prior, lbo_result_t *result)
{
  int k_count = dec.k_nonpivot;
  result->rank = dec.rank;
  result->k_nonpivot = k_count;
  result->candidates = sweep_candidates(code, k_count);
  result->iters = code->iters;
  result->groups = dec.groups;
  memcpy(result->flips, dec.flips[dec.passes], sizeof(result->flips));
  result->region = dec.region;
  result->region_nonpivot = dec.region_np;
  result->clusters = __builtin_popcount((unsigned)dec.cluster_live);
  if (dec.inconsistent) {
    result->status = LBO_ST_OSD_INCONSISTENT;
    result->scored = 0;
    memcpy(result->cor, dec.hd[dec.passes], sizeof(result->cor));
    result->cost = vector_cost(code, prior, result->cor);
    result->cost_osd0 = result->cost;
    return;
  }

  /* an empty sweep completes with OSD-0 */
  result->status = LBO_ST_SWEEP_COMPLETE;
  result->cost_osd0 = (double)dec.cost0;
  if (dec.groups == 0) {
    result->scored = 1;
    candidate_vector(NULL, 0, result->cor);
    result->cost = (double)dec.cost0;
    return;
  }
  int last = dec.groups - 1;
  result->scored = dec.group_scored[last];
  if (dec.cluster_sweep) {
    candidate_vector(dec.res_set[last], dec.res_weight[last], result->cor);
    result->cost = (double)dec.res_cost[last];
    result->combined = dec.res_comb[last];
    return;
  }
  candidate_vector(dec.group_set[last], dec.group_weight[last], result->cor);
  result->cost = (double)dec.group_cost[last];
}

void CORE(osd)(const lbo_code_t *code, const llr_t *prior, const llr_t *post,
               const uint64_t *syndrome, lbo_result_t *result)
{
  memset(result, 0, sizeof(*result));
  memset(dec.hd, 0, sizeof(dec.hd));
  memset(dec.flips, 0, sizeof(dec.flips));
  dec.passes = 0;
  for (int j = 0; j < code->n; j++)
    if (post[j] < 0) bit_set(dec.hd[0], j);
  result->conv = -1;
  osd_run(code, prior, post, syndrome);
  fill_osd_result(code, prior, result);
}

void CORE(decode_soft)(const lbo_code_t *code, const llr_t *prior, const uint64_t *syndrome,
                       const llr_t *mu, lbo_result_t *result)
{
  uint64_t corrected[LBO_MW];
  memset(result, 0, sizeof(*result));
  result->conv = bp_run(code, prior, code->soft ? mu : NULL, syndrome, LBO_ITER_LIMIT);
  result->region = -1;
  if (result->conv >= 0) {
    result->status = LBO_ST_BP_CONVERGED;
    result->iters = result->conv;
    memcpy(result->cor, dec.hd[result->conv], sizeof(result->cor));
    memcpy(result->flips, dec.flips[result->conv], sizeof(result->flips));
    result->cost = vector_cost(code, prior, result->cor);
    result->cost_osd0 = result->cost;
    return;
  }
  osd_syndrome(code->m, syndrome, corrected);
  osd_run(code, prior, dec.post, corrected);
  fill_osd_result(code, prior, result);
}

void CORE(decode)(const lbo_code_t *code, const llr_t *prior, const uint64_t *syndrome,
                  lbo_result_t *result)
{
  CORE(decode_soft)(code, prior, syndrome, NULL, result);
}

#ifndef LBO_MODEL_DOUBLE

/* CASE FILES */
static FILE *open_case_file(const char *dir, const char *name)
{
  char path[4096];
  snprintf(path, sizeof(path), "%s/%s", dir, name);
  FILE *f = fopen(path, "r");
  if (!f) fprintf(stderr, "lbo_model: cannot open %s\n", path);
  return f;
}

/* Next line that is neither a comment nor blank, without its line end. */
static int next_line(FILE *f, char *buf, int size)
{
  while (fgets(buf, size, f)) {
    size_t len = strcspn(buf, "\r\n");
    buf[len] = 0;
    if (buf[0] == '#' || len == 0) continue;
    return 1;
  }
  return 0;
}

static int add_edge(lbo_code_t *code, int i, int j)
{
  if (code->row_deg[i] >= LBO_ROW_WEIGHT || code->col_deg[j] >= LBO_COL_WEIGHT) {
    fprintf(stderr, "lbo_model: check %d or column %d is over the weight limit\n", i, j);
    return 1;
  }
  code->row_col[i][code->row_deg[i]++] = j;
  code->col_row[j][code->col_deg[j]++] = i;
  bit_set(code->col_bits[j], i);
  return 0;
}

int lbo_code_from_rows(lbo_code_t *code, int n, int m, const char *const *rows)
{
  int n_osd = code->n_osd;
  int sched_len = code->sched_len, alpha = code->alpha, iters = code->iters,
      lambda = code->lambda;
  int erase = code->erase, erase_llr = code->erase_llr, asched = code->asched;
  int soft = code->soft, osd_e = code->osd_e, order = code->order;
  int layers = code->layers, cluster = code->cluster;
  int window = code->window, nc = code->nc, sh = code->sh;
  int prior[LBO_N_LIMIT], alpha_sched[LBO_ITER_LIMIT], bounds[7];
  memcpy(bounds, code->bounds, sizeof(bounds));
  memcpy(prior, code->prior, sizeof(prior));
  memcpy(alpha_sched, code->alpha_sched, sizeof(alpha_sched));
  memset(code, 0, sizeof(*code));
  if (n < 1 || n > LBO_N_LIMIT || m < 1 || m > LBO_M_LIMIT) return 1;
  code->n = n;
  code->m = m;
  code->n_osd = n_osd > 0 ? n_osd : LBO_OSD_LIMIT;
  code->sched_len = sched_len;
  code->alpha = alpha;
  code->iters = iters;
  code->lambda = lambda;
  code->erase = erase;
  code->erase_llr = erase_llr;
  code->asched = asched;
  code->soft = soft;
  code->osd_e = osd_e;
  code->order = order;
  code->layers = layers;
  code->cluster = cluster;
  code->window = window;
  code->nc = nc;
  code->sh = sh;
  memcpy(code->bounds, bounds, sizeof(bounds));
  memcpy(code->alpha_sched, alpha_sched, sizeof(alpha_sched));
  memcpy(code->prior, prior, sizeof(prior));
  for (int i = 0; i < m; i++) {
    if ((int)strlen(rows[i]) < n) return 1;
    for (int j = 0; j < n; j++)
      if (rows[i][j] == '1' && add_edge(code, i, j)) return 1;
  }
  return 0;
}

int lbo_build_osd(const char *build)
{
  if (!strcmp(build, "small")) return 64;
  if (!strcmp(build, "layout")) return 128;
  if (!strcmp(build, "full")) return 512;
  return 0;
}

/* Build named by the parent of a case folder, as in dv/tests/cases/small/qc32 */
static int folder_osd(const char *case_dir)
{
  char path[4096];
  snprintf(path, sizeof(path), "%s", case_dir);
  size_t len = strlen(path);
  while (len > 1 && path[len - 1] == '/') path[--len] = 0;
  char *slash = strrchr(path, '/');
  if (!slash) return 0;
  *slash = 0;
  slash = strrchr(path, '/');
  return lbo_build_osd(slash ? slash + 1 : path);
}

int lbo_load_code(lbo_code_t *code, const char *case_dir)
{
  static char line[8192];
  static const char *rows[LBO_M_LIMIT];
  static char row_text[LBO_M_LIMIT][LBO_N_LIMIT + 1];
  int n, m;
  FILE *f;

  memset(code, 0, sizeof(*code));
  if (!(f = open_case_file(case_dir, "params.txt"))) return 1;
  int got = next_line(f, line, sizeof(line)) &&
            sscanf(line, "%d %d %d %d %d %d", &n, &m, &code->sched_len, &code->alpha,
                   &code->iters, &code->lambda) == 6;
  fclose(f);
  if (!got || n < 1 || n > LBO_N_LIMIT || m < 1 || m > LBO_M_LIMIT || code->iters < 1 ||
      code->iters > LBO_ITER_LIMIT || code->alpha < 0 || code->alpha > 16 ||
      code->lambda < 0 || code->lambda > 16) {
    fprintf(stderr, "lbo_model: bad params.txt in %s\n", case_dir);
    return 1;
  }

  if (!(f = open_case_file(case_dir, "h.txt"))) return 1;
  for (int i = 0; i < m; i++) {
    if (!next_line(f, line, sizeof(line)) || (int)strlen(line) != n) {
      fprintf(stderr, "lbo_model: h.txt row %d of %s is not %d characters\n", i, case_dir, n);
      fclose(f);
      return 1;
    }
    memcpy(row_text[i], line, (size_t)n + 1);
    rows[i] = row_text[i];
  }
  fclose(f);

  if (!(f = open_case_file(case_dir, "priors.txt"))) return 1;
  for (int j = 0; j < n; j++) {
    int p;
    if (!next_line(f, line, sizeof(line)) || sscanf(line, "%d", &p) != 1 || p < -128 ||
        p > 127) {
      fprintf(stderr, "lbo_model: priors.txt line %d of %s is bad\n", j, case_dir);
      fclose(f);
      return 1;
    }
    code->prior[j] = p;
  }
  fclose(f);

  code->n_osd = folder_osd(case_dir);
  if (lbo_code_from_rows(code, n, m, rows)) {
    fprintf(stderr, "lbo_model: h.txt of %s is not admissible\n", case_dir);
    return 1;
  }
  return 0;
}

void lbo_effective_prior(const lbo_code_t *code, const uint64_t *erase, int *ep)
{
  for (int j = 0; j < code->n; j++)
    ep[j] = code->erase && erase && bit_get(erase, j) ? code->erase_llr : code->prior[j];
}

void lbo_model_carry_update(const lbo_code_t *code, int nc, int sh, const uint64_t *correction,
                            uint64_t *carry)
{
  int m = code->m;
  int cols = nc < code->n ? nc : code->n;
  int shift = sh < m ? sh : m;
  uint64_t u[LBO_MW];

  for (int w = 0; w < LBO_MW; w++) u[w] = carry[w];
  for (int c = 0; c < cols; c++)
    if (correction[c >> 6] >> (c & 63) & 1u)
      for (int w = 0; w < LBO_MW; w++) u[w] ^= code->col_bits[c][w];

  for (int w = 0; w < LBO_MW; w++) carry[w] = 0;
  for (int i = 0; i + shift < m; i++)
    if (u[(i + shift) >> 6] >> ((i + shift) & 63) & 1u) carry[i >> 6] |= (uint64_t)1 << (i & 63);
}

void lbo_soft_split(int m, const int8_t *values, uint64_t *syndrome, int *mu)
{
  memset(syndrome, 0, sizeof(uint64_t) * LBO_MW);
  for (int i = 0; i < m; i++) {
    int v = values[i];
    int mag = v < 0 ? -v : v;
    if (v < 0) bit_set(syndrome, i);
    mu[i] = mag > MSG_MAX ? MSG_MAX : mag;
  }
}

/* DPI BIT VECTORS */
static void from_sv(const svBitVecVal *sv, int bits, uint64_t *out)
{
  for (int w = 0; w < bits / 64; w++)
    out[w] = (uint64_t)sv[2 * w] | ((uint64_t)sv[2 * w + 1] << 32);
}

static void to_sv(const uint64_t *v, int bits, svBitVecVal *sv)
{
  for (int w = 0; w < bits / 64; w++) {
    sv[2 * w] = (svBitVecVal)(v[w] & 0xffffffffu);
    sv[2 * w + 1] = (svBitVecVal)(v[w] >> 32);
  }
}

/* MODEL STATE */
#define JOBS_MAX 4096
#define RECORDS_MAX 4096
#define NEVER (~0ULL)

typedef unsigned long long u64;

/* First error of one kind in an act, by the specification's read order. */
typedef struct {
  int valid;
  int ram, bank, addr, chunk, bit;
} mem_event_t;

/* A reported act: one count, one capture offer and, for a UE, one record. */
typedef struct {
  u64 cycle;
  u64 t_record;                       /* time base in its record, the cycle before the act */
  int ue, slot, id;
  mem_event_t ev;
  int popped;
  int moved;                          /* moved by the step being handled */
} mem_report_t;

/* One write of MEM_INJECT, in force from the cycle after t. */
typedef struct {
  u64 t;
  int arm, ram, bank, chunk, bit0, bit1, two;
  int used;
  u64 t_used;
  long long user;                     /* job serial of a column-store write, -1 for a table */
} inject_t;

#define INJECT_MAX 256
#define CLEARS_MAX 256

typedef struct {
  int id, slot, bank, n;
  int soft, pb;                       /* bound bank's SOFT, data and flip beats */
  u64 capture, t_last, admit, release, cutoff;
  uint64_t syndrome[LBO_MW];
  uint8_t mu[LBO_M_LIMIT];            /* 63 on every check of a hard job */
  uint64_t flips[LBO_MW];             /* flips sent with the correction */
  uint64_t erase[LBO_NW];             /* map as applied, empty on a bank with ERASE clear */
  u64 bp_in, osd_in, bp_out, osd_out;  /* engine free times before and after */
  int flushed;
  u64 flush_t;
  int released;                       /* H.e check scheduled */
  u64 check_end;
  u64 bp_start, bp_end, handover, osd0, sweep_end;  /* predicted phase ends, NEVER if not reached */
  int status, iters, rank, scored;
  uint64_t cor[LBO_NW];
  long long serial;                   /* admission number, names the injection it used */
  int mem_flag;                       /* header bit 21 */
  mem_event_t adj_ce, adj_ue;         /* counted adjacency errors, acting at the check end */
  int window, start, nb;              /* window job, START frame, data beats */
  u64 take;                           /* T_K */
  u64 coll_ref;                       /* cycle after its packet and gather, current time base */
  u64 void_end;                       /* E of a pending predecessor whose check is void */
  uint64_t raw[LBO_MW];               /* syndrome of the frame, rows below M */
  uint64_t carry_in[LBO_MW];          /* K as taken */
  uint64_t carry_out[LBO_MW];         /* K after the check end, 0 after a void */
  u64 cs_last_write;                  /* last column-store write, 0 without one */
  u64 cs_write[LBO_OSD_LIMIT / 8];    /* planned write of each column-store word, 0 for none */
  int mark[4][2];                     /* CE and UE marks per RAM */
  int report_count;
  mem_report_t reports[10];
} job_t;

typedef struct {
  int reason, id;
  u64 t;
  u64 cycle;                          /* cycle of the event, for the order against acts */
  int lane;                           /* 0 rejection, 1 + slot for a flush */
} record_t;

typedef struct {
  int loaded, valid;
  lbo_code_t code;
} bank_t;

typedef struct {
  int id;
  u64 capture, t_header, t_last;
  int pre_reason, bank;
  u64 delay;
  int floor_late;
  int step_late;                       /* a time step between decision and admission */
  int start;                           /* START on the header beat */
  uint64_t syndrome[LBO_MW];
  uint8_t mu[LBO_M_LIMIT];
  uint64_t erase[LBO_NW];
} frame_t;

/* Timing state that a late flush call can roll back to. */
typedef struct {
  int job_count, record_count;
  int slot_job[2];
  u64 bp_free, osd_free;
  int coll_valid;
  u64 coll_ref;                        /* collision reference, as the expected time of its cycle */
  long long serial_next;
  int chain;                           /* chain valid */
  long long start_mark;                /* serial of the last START job plus one, 0 for none; a job
                                          with serial + 1 >= start_mark has no START after it */
  uint64_t carry[LBO_MW];              /* K that the next window job takes */
} timing_t;

static struct {
  int n_max, m_max;
  int n_osd, l_max;
  bank_t bank[2];
  int enable;
  u64 delay;
  int active;
  int pending;
  u64 sw_boundary, sw_retire;
  int sw_target;
  int floor_valid;
  u64 floor;
  int held_valid;                      /* switch state of a step cycle and its flush cycle */
  u64 held_t;                          /* time base of that step cycle */
  int held_pending, held_active, held_target, held_floor_valid;
  u64 held_boundary, held_floor;
  u64 now;
  u64 check_prev;                      /* end of the last H.e check */
  timing_t tm;
  job_t jobs[JOBS_MAX];
  int job_head;                        /* next job for next_release */
  int release_next;                    /* next job whose check is not scheduled */
  record_t records[RECORDS_MAX];
  int record_head;
  int last_valid;                      /* the last frame can still be re-decided */
  frame_t last;
  timing_t last_saved;
  int last_reason;                     /* decision of the last frame as it stands */
  inject_t inj[INJECT_MAX];
  int inj_count;
  u64 clear_t[4][CLEARS_MAX];          /* CE capture, UE capture, IRQ bit 8, IRQ bit 9 */
  int clear_count[4];
  int pop_flag, pop_adj_void;          /* memory outcome of the job popped last */
  int unpredicted;                     /* injections the model could not place */
  uint64_t erase_pending[LBO_NW];      /* map for the next frame */
  int kind_soft, kind_map;             /* kind bits of the next frame */
  int8_t soft_pending[LBO_M_LIMIT];    /* soft values of the next frame */
  int pop_fb;                          /* flip beats and flips of the job popped last */
  uint64_t pop_flips[LBO_MW];
  uint64_t trace_flips[LBO_MW];        /* flips of the last BP trace */
  int kind_start;                      /* START bit of the next frame */
  uint64_t carry_base[LBO_MW];         /* K after the last window job that compaction dropped */
  int pop_window, pop_nb;              /* window outcome of the job popped last */
  uint64_t pop_syndrome[LBO_MW], pop_carry[LBO_MW];
} g;

/* RAM contents outlive a reset, like the tables themselves. A backdoor flip is seen by
   reads from cycle "from" on, and faults of one chunk add up by XOR. */
typedef struct {
  int ram, bank, word, chunk, flips;
  int bit[2];
  u64 from;
} fault_t;

#define FAULTS_MAX 1024
static fault_t faults[FAULTS_MAX];
static int fault_count;

/* Reports of jobs that compaction dropped. */
static mem_report_t *archive;
static int archive_count, archive_size;

static bank_t spare_banks[2];
static int model_ready;

static u64 max_u64(u64 a, u64 b) { return a > b ? a : b; }
static u64 min_u64(u64 a, u64 b) { return a < b ? a : b; }

/* Drops jobs and records that nothing can reach any more. */
static void compact(void)
{
  int keep = g.job_head;
  if (g.release_next < keep) keep = g.release_next;
  for (int s = 0; s < 2; s++)
    if (g.tm.slot_job[s] >= 0 && g.tm.slot_job[s] < keep) keep = g.tm.slot_job[s];
  if (keep > 0 && g.tm.job_count > JOBS_MAX / 2) {
    for (int x = 0; x < keep; x++) {
      job_t *j = &g.jobs[x];
      if (j->window && !j->flushed) {
        memcpy(g.carry_base, j->carry_out, sizeof(g.carry_base));
        if (j->adj_ue.valid && j->serial + 1 >= g.tm.start_mark) g.tm.chain = 0;
      }
      if (archive_count + j->report_count > archive_size) {
        archive_size = 2 * (archive_size + j->report_count);
        archive = (mem_report_t *)realloc(archive, sizeof(mem_report_t) * (size_t)archive_size);
      }
      if (!j->report_count) continue;
      memcpy(archive + archive_count, j->reports, sizeof(mem_report_t) * (size_t)j->report_count);
      archive_count += j->report_count;
    }
    memmove(g.jobs, g.jobs + keep, sizeof(job_t) * (size_t)(g.tm.job_count - keep));
    g.tm.job_count -= keep;
    g.job_head -= keep;
    g.release_next -= keep;
    for (int s = 0; s < 2; s++)
      if (g.tm.slot_job[s] >= 0) g.tm.slot_job[s] -= keep;
    g.last_valid = 0;
  }
  if (g.record_head > 0 && g.tm.record_count > RECORDS_MAX / 2) {
    memmove(g.records, g.records + g.record_head,
            sizeof(record_t) * (size_t)(g.tm.record_count - g.record_head));
    g.tm.record_count -= g.record_head;
    g.record_head = 0;
    g.last_valid = 0;
  }
}

/* Records of one cycle enter in lane order, also when a flush is handed over after the
   rejection that follows it. */
static void add_record(int reason, int id, u64 t, u64 cycle, int lane)
{
  if (g.tm.record_count >= RECORDS_MAX) {
    fprintf(stderr, "lbo_model: error records are not being popped\n");
    return;
  }
  int at = g.tm.record_count;
  while (at > g.record_head && g.records[at - 1].cycle == cycle && g.records[at - 1].lane > lane) {
    g.records[at] = g.records[at - 1];
    at--;
  }
  g.records[at].reason = reason;
  g.records[at].id = id;
  g.records[at].t = t;
  g.records[at].cycle = cycle;
  g.records[at].lane = lane;
  g.tm.record_count++;
}

/* MEMORY PROTECTION */
enum { RAM_SCHED, RAM_DENSE, RAM_ADJ, RAM_CSTORE };

/* Column of codeword bit b in the Hsiao parity-check matrix. */
static int hsiao_column(int b)
{
  if (b >= 64) return 1 << (b - 64);
  int weight = b < 56 ? 3 : 5;
  int rank = b < 56 ? b : b - 56;
  for (int v = 0; v < 256; v++)
    if (__builtin_popcount((unsigned)v) == weight && rank-- == 0) return v;
  return 0;
}

static int switch_words(void)
{
  int log2m = 0;
  while ((1 << log2m) < g.m_max) log2m++;
  return ((2 * log2m - 1) * g.m_max / 2 + 63) / 64;
}

/* Bank fields of a slot, {index, valid} for each of the M_MAX banks */
static int bank_words(void)
{
  int index_w = 1;
  while ((1 << index_w) < g.n_max / g.m_max) index_w++;
  return (g.m_max * (1 + index_w) + 63) / 64;
}

static int slot_words(void) { return (switch_words() + bank_words() + 3) / 4 * 4; }
static int dense_unit(void) { return (g.m_max + 63) / 64; }

static int cstore_entry_w(void)
{
  int log2n = 0;
  while ((1 << log2n) < g.n_max) log2n++;
  return g.m_max + log2n + 8;
}

static int cstore_chunks(void) { return (8 * cstore_entry_w() + 63) / 64; }

static int chunks_of(int ram)
{
  switch (ram) {
    case RAM_SCHED: return slot_words();
    case RAM_DENSE: return dense_unit();
    case RAM_ADJ: return 8;
    default: return cstore_chunks();
  }
}

/* Data bits of a chunk; the rest of its 64 is padding that is not stored. */
static int chunk_width(int ram, int chunk)
{
  int rest;
  switch (ram) {
    case RAM_SCHED: return 64;
    case RAM_DENSE: rest = g.m_max - 64 * chunk; break;
    case RAM_ADJ: return 60;
    default: rest = 8 * cstore_entry_w() - 64 * chunk; break;
  }
  return rest > 64 ? 64 : rest;
}

/* 0 when clean, 1 for a CE with its bit, 2 for a UE. */
static int ecc_decode(int ram, int chunk, int flips, const int *bits, int *bit)
{
  int syn = 0;
  int width = chunk_width(ram, chunk);
  for (int i = 0; i < flips; i++) syn ^= hsiao_column(bits[i]);
  if (!syn) return 0;
  for (int b = 0; b < 72; b++)
    if ((b < width || b >= 64) && hsiao_column(b) == syn) {
      *bit = b;
      return 1;
    }
  return 2;
}

/* Bits of an injection that are stored. A padding bit or a number above 71 is dropped,
   and a bit named twice is flipped once. */
static int inject_bits(const inject_t *e, int ram, int *bits)
{
  int want[2] = {e->bit0, e->bit1};
  int width = chunk_width(ram, e->chunk);
  int n = 0;
  for (int i = 0; i < (e->two ? 2 : 1); i++) {
    int b = want[i];
    if (b > 71 || (b < 64 && b >= width)) continue;
    if (n == 1 && bits[0] == b) continue;
    bits[n++] = b;
  }
  return n;
}

/* The injection in force during cycle s, if armed and not yet applied there. */
static inject_t *inject_in_force(u64 s)
{
  for (int i = g.inj_count - 1; i >= 0; i--) {
    inject_t *e = &g.inj[i];
    if (e->t >= s) continue;
    if (!e->arm || (e->used && e->t_used < s)) return NULL;
    return e;
  }
  return NULL;
}

/* Applies the injection in force to a stored write of chunks lo to hi of a word. Returns
   the stored flips and sets chunk, or 0. */
static int inject_write(u64 s, int ram, int bank, int lo, int hi, long long user, int *chunk,
                        int *bits)
{
  inject_t *e = inject_in_force(s);
  if (!e || e->ram != ram || (ram != RAM_CSTORE && e->bank != bank)) return 0;
  if (e->chunk < lo || e->chunk > hi || e->chunk >= chunks_of(ram)) return 0;
  e->used = 1;
  e->t_used = s;
  e->user = user;
  *chunk = e->chunk;
  return inject_bits(e, ram, bits);
}

static void inject_release(long long user, u64 from)
{
  for (int i = 0; i < g.inj_count; i++)
    if (g.inj[i].used && g.inj[i].user == user && g.inj[i].t_used >= from) g.inj[i].used = 0;
}

static void fault_clear(int ram, int bank, int word, int lo, int hi)
{
  int k = 0;
  for (int i = 0; i < fault_count; i++) {
    fault_t *x = &faults[i];
    if (x->ram == ram && x->bank == bank && x->word == word && x->chunk >= lo && x->chunk <= hi)
      continue;
    faults[k++] = *x;
  }
  fault_count = k;
}

static void fault_add(int ram, int bank, int word, int chunk, int flips, const int *bits)
{
  if (!flips) return;
  if (fault_count >= FAULTS_MAX) {
    fprintf(stderr, "lbo_model: too many RAM faults\n");
    return;
  }
  fault_t *x = &faults[fault_count++];
  x->ram = ram;
  x->bank = bank;
  x->word = word;
  x->chunk = chunk;
  x->flips = flips;
  x->bit[0] = bits[0];
  x->bit[1] = flips > 1 ? bits[1] : 0;
  x->from = 0;
}

/* Keeps the earlier of two events by their order key. */
static void event_take(mem_event_t *ev, int *best_key, int key, int ram, int bank, int addr,
                       int chunk, int bit)
{
  if (ev->valid && key >= *best_key) return;
  ev->valid = 1;
  ev->ram = ram;
  ev->bank = bank;
  ev->addr = addr;
  ev->chunk = chunk;
  ev->bit = bit;
  *best_key = key;
}

/* First CE and first UE among the counted adjacency chunks of the job's bank and code, in
   address order, then chunk. */
static void table_events(int ram, int bank, const lbo_code_t *code, mem_event_t *ce,
                         mem_event_t *ue)
{
  int ce_key = 0, ue_key = 0;
  memset(ce, 0, sizeof(*ce));
  memset(ue, 0, sizeof(*ue));
  for (int i = 0; i < fault_count; i++) {
    const fault_t *x = &faults[i];
    if (x->ram != ram || x->bank != bank) continue;
    if (8 * x->word + x->chunk >= code->n) continue;
    int key = x->word * 8 + x->chunk;
    int bit = 0;
    int kind = ecc_decode(ram, x->chunk, x->flips, x->bit, &bit);
    if (kind == 1) event_take(ce, &ce_key, key, ram, bank, x->word, x->chunk, bit);
    if (kind == 2) event_take(ue, &ue_key, key, ram, bank, x->word, x->chunk, 0);
  }
}

/* OSD TIMING */
/* E0 = H + S / 4 + N_OSD + N' + 40, S = max(N, N_OSD) rounded up to a multiple of 8 */
static u64 osd0_cycle(const lbo_code_t *code, u64 handover)
{
  int span = code->n > g.n_osd ? code->n : g.n_osd;
  span = (span + 7) / 8 * 8;
  return handover + (u64)(span / 4) + (u64)g.n_osd + (u64)osd_columns(code) + 40;
}

/* DENSE READS */
/* Load read of sorted position k and label read of region column j, for a job whose OSD-0
   is ready at e0 with n OSD columns. */
static u64 dense_load_cycle(u64 e0, int n, int k)
{
  return e0 - (u64)n - (u64)g.n_osd - 23 + (u64)k;
}

static u64 dense_label_cycle(u64 e0, int n, int j) { return e0 - (u64)n - 16 + (u64)j; }

/* Decodes a dense chunk as a read in cycle r sees it, from the XOR of every fault of the
   chunk placed by then. Returns 0, 1 (CE, with its bit) or 2 (UE). */
static int dense_read(int bank, int word, int chunk, u64 r, int *bit)
{
  uint64_t mask[2] = {0, 0};
  for (int i = 0; i < fault_count; i++) {
    const fault_t *x = &faults[i];
    if (x->ram != RAM_DENSE || x->bank != bank || x->word != word || x->chunk != chunk ||
        x->from > r)
      continue;
    for (int b = 0; b < x->flips; b++) mask[x->bit[b] >> 6] ^= (uint64_t)1 << (x->bit[b] & 63);
  }
  int bits[72], flips = 0;
  for (int b = 0; b < 72; b++)
    if (mask[b >> 6] >> (b & 63) & 1) bits[flips++] = b;
  if (flips > 2) {
    /* Three or more flips can be miscorrected into a wrong column of H, which the model
       does not decode. */
    fprintf(stderr, "lbo_model: dense column %d chunk %d holds %d flipped bits\n", word, chunk,
            flips);
    g.unpredicted++;
  }
  return ecc_decode(RAM_DENSE, chunk, flips, bits, bit);
}

/* First CE and first UE of the load and the labelling of a job whose OSD-0 is ready at e0.
   The load reads every OSD column at its sorted position, and the labelling the first
   label_reach sorted columns after it, so every load read comes first in the order. label_ue
   is set when the UE is the labelling's and the load saw none. */
static void dense_events(int bank, const lbo_code_t *code, const int *sorted_pos, u64 e0,
                         int label_reach, mem_event_t *ce, mem_event_t *ue, int *label_ue)
{
  mem_event_t load_ue, lab_ue;
  int ce_key = 0, load_key = 0, label_key = 0;
  int osd_n = osd_columns(code);
  memset(ce, 0, sizeof(*ce));
  memset(&load_ue, 0, sizeof(load_ue));
  memset(&lab_ue, 0, sizeof(lab_ue));
  for (int i = 0; i < fault_count; i++) {
    const fault_t *x = &faults[i];
    if (x->ram != RAM_DENSE || x->bank != bank) continue;
    if (x->word >= code->n || 64 * x->chunk >= code->m) continue;
    int seen_before = 0;
    for (int k = 0; k < i && !seen_before; k++)
      seen_before = faults[k].ram == RAM_DENSE && faults[k].bank == bank &&
                    faults[k].word == x->word && faults[k].chunk == x->chunk;
    if (seen_before) continue;

    int pos = sorted_pos[x->word];
    if (pos >= osd_n) continue;
    int bit = 0;
    int key = pos * 8 + x->chunk;
    int kind = dense_read(bank, x->word, x->chunk, dense_load_cycle(e0, osd_n, pos), &bit);
    if (kind == 1) event_take(ce, &ce_key, key, RAM_DENSE, bank, x->word, x->chunk, bit);
    if (kind == 2) event_take(&load_ue, &load_key, key, RAM_DENSE, bank, x->word, x->chunk, 0);
    if (pos >= label_reach) continue;
    key = (LBO_N_LIMIT + pos) * 8 + x->chunk;
    kind = dense_read(bank, x->word, x->chunk, dense_label_cycle(e0, osd_n, pos), &bit);
    if (kind == 1) event_take(ce, &ce_key, key, RAM_DENSE, bank, x->word, x->chunk, bit);
    if (kind == 2) event_take(&lab_ue, &label_key, key, RAM_DENSE, bank, x->word, x->chunk, 0);
  }
  *ue = load_ue.valid ? load_ue : lab_ue;
  *label_ue = !load_ue.valid && lab_ue.valid;
}

/* SCHEDULE PASSES */
/* Pass p is check pass p / 2 for even p and variable pass p / 2 for odd p. Check pass 0
   reads slot s in S + s, and pass p > 0 in S + p T_CP + s - 1. */
static u64 sched_read_cycle(u64 start, u64 cp, int p, int slot)
{
  return p == 0 ? start + (u64)slot : start + (u64)p * cp + (u64)slot - 1;
}

static u64 sched_pass_end(u64 start, u64 cp, int p) { return start + (u64)(p + 1) * cp - 1; }

/* First CE and first UE that pass p reads, in slot order, then chunk. Each counted chunk is
   decoded from the XOR of its faults that the slot's read sees. */
static void sched_pass_events(int bank, const lbo_code_t *code, u64 start, u64 cp, int p,
                              mem_event_t *ce, mem_event_t *ue)
{
  int ce_key = 0, ue_key = 0;
  memset(ce, 0, sizeof(*ce));
  memset(ue, 0, sizeof(*ue));
  for (int i = 0; i < fault_count; i++) {
    const fault_t *x = &faults[i];
    if (x->ram != RAM_SCHED || x->bank != bank) continue;
    if (x->word >= code->sched_len || x->chunk >= switch_words() + bank_words()) continue;
    int seen_before = 0;
    for (int k = 0; k < i && !seen_before; k++)
      seen_before = faults[k].ram == RAM_SCHED && faults[k].bank == bank &&
                    faults[k].word == x->word && faults[k].chunk == x->chunk;
    if (seen_before) continue;

    u64 read = sched_read_cycle(start, cp, p, x->word);
    uint64_t mask[2] = {0, 0};
    for (int k = i; k < fault_count; k++) {
      const fault_t *y = &faults[k];
      if (y->ram != RAM_SCHED || y->bank != bank || y->word != x->word || y->chunk != x->chunk ||
          y->from > read)
        continue;
      for (int b = 0; b < y->flips; b++) mask[y->bit[b] >> 6] ^= (uint64_t)1 << (y->bit[b] & 63);
    }
    int bits[72], flips = 0;
    for (int b = 0; b < 72; b++)
      if (mask[b >> 6] >> (b & 63) & 1) bits[flips++] = b;
    if (flips > 2) {
      /* Three or more flips can be miscorrected into wrong routing, which the model does not
         decode. */
      fprintf(stderr, "lbo_model: schedule slot %d chunk %d holds %d flipped bits\n", x->word,
              x->chunk, flips);
      g.unpredicted++;
    }
    int bit = 0;
    int kind = ecc_decode(RAM_SCHED, x->chunk, flips, bits, &bit);
    int key = x->word * 64 + x->chunk;
    if (kind == 1) event_take(ce, &ce_key, key, RAM_SCHED, bank, x->word, x->chunk, bit);
    if (kind == 2) event_take(ue, &ue_key, key, RAM_SCHED, bank, x->word, x->chunk, 0);
  }
}

static void job_act(job_t *j, u64 t, const mem_event_t *ce, const mem_event_t *ue);

/* Acts of the passes of a job's BP that end before its cutoff, check passes 0 to last and
   variable passes below last. Returns the pass whose UE stops BP, or -1. */
static int sched_acts(job_t *j, const lbo_code_t *code, u64 start, int last)
{
  u64 cp = (u64)code->sched_len + 8;
  mem_event_t ce, ue;
  for (int p = 0; p <= 2 * last; p++) {
    u64 end = sched_pass_end(start, cp, p);
    if (end >= j->cutoff) break;
    sched_pass_events(j->bank, code, start, cp, p, &ce, &ue);
    job_act(j, end, &ce, &ue);
    if (ue.valid) return p;
  }
  return -1;
}

/* An act of a job in cycle t: reports each kind whose mark is clear. */
static void job_act(job_t *j, u64 t, const mem_event_t *ce, const mem_event_t *ue)
{
  const mem_event_t *ev[2] = {ce, ue};
  for (int kind = 0; kind < 2; kind++) {
    if (!ev[kind]->valid || j->mark[ev[kind]->ram][kind]) continue;
    j->mark[ev[kind]->ram][kind] = 1;
    mem_report_t *r = &j->reports[j->report_count++];
    memset(r, 0, sizeof(*r));
    r->cycle = t;
    r->t_record = t - 1;
    r->ue = kind;
    r->slot = j->slot;
    r->id = j->id;
    r->ev = *ev[kind];
  }
}

/* COLUMN-STORE WRITES */
/* Cycle in which the elimination writes column-store word w: E0 - N' - 17 + k for a full
   word whose u[8w + 7] has sorted position k, E0 - 18 for a last word with fewer entries. */
static u64 cstore_write_cycle(u64 osd0, int n, int k_count, int w)
{
  if (8 * w + 8 <= k_count) return osd0 - (u64)n - 17 + (u64)dec.nonpivot_pos[8 * w + 7];
  return osd0 - 18;
}

/* Start of a job's H.e check after the check that ends at prev. A window job's check also
   waits for its take. */
static u64 check_start_of(const job_t *j, u64 prev)
{
  u64 start = max_u64(j->release + (u64)j->pb + 1, prev + 1);
  return j->window ? max_u64(start, j->take + 1) : start;
}

/* Check end of job x ahead of its release, as advance_releases will place it. */
static u64 check_end_ahead(int x)
{
  u64 prev = g.check_prev;
  for (int y = g.release_next; y <= x && y < g.tm.job_count; y++) {
    const job_t *j = &g.jobs[y];
    if (j->flushed) continue;
    prev = check_start_of(j, prev) + (u64)(j->n + 7) / 8 + 6;
  }
  return prev;
}

/* Schedules the H.e check of every job released at or before t. */
static void advance_releases(u64 t)
{
  while (g.release_next < g.tm.job_count) {
    job_t *j = &g.jobs[g.release_next];
    if (j->flushed) {
      g.release_next++;
      continue;
    }
    if (j->release > t) break;
    u64 start = check_start_of(j, g.check_prev);
    j->check_end = start + (u64)(j->n + 7) / 8 + 6;
    j->released = 1;
    job_act(j, j->check_end, &j->adj_ce, &j->adj_ue);
    g.check_prev = j->check_end;
    g.release_next++;
  }
}

static int slot_busy(int s, u64 t)
{
  int x = g.tm.slot_job[s];
  if (x < 0) return 0;
  job_t *j = &g.jobs[x];
  if (j->flushed) return j->flush_t + 1 > t;
  if (!j->released) return 1;
  return j->check_end + 1 > t;
}

/* BANK SWITCH */
static void switch_resolve(u64 t)
{
  if (g.pending && t > g.sw_retire) {
    g.active = g.sw_target;
    g.pending = 0;
    g.floor_valid = 1;
    g.floor = g.sw_boundary;
  }
}

/* JOB TIMELINE */
/* BP result of iteration k, the hard decision with its flips. */
static void job_take_bp(job_t *j, int k)
{
  memcpy(j->cor, dec.hd[k], sizeof(j->cor));
  memcpy(j->flips, dec.flips[k], sizeof(j->flips));
}

static void schedule_job(job_t *j)
{
  const lbo_code_t *code = &g.bank[j->bank].code;
  u64 cut = j->cutoff;
  u64 cp = (u64)code->sched_len + 8;
  u64 it = 2 * (u64)code->sched_len + 16;
  int iters = code->iters;
  u64 start = max_u64(j->admit + 1, j->bp_in);
  if (j->window) start = max_u64(start, j->take + 1);
  static int sorted_pos[LBO_N_LIMIT];
  static int ep[LBO_N_LIMIT];
  static int mu[LBO_M_LIMIT];
  uint64_t corrected[LBO_MW];
  mem_event_t ce, ue;

  j->bp_start = j->bp_end = j->handover = j->osd0 = j->sweep_end = NEVER;
  lbo_effective_prior(code, j->erase, ep);
  for (int i = 0; i < LBO_M_LIMIT; i++) mu[i] = j->mu[i];
  int conv = bp_run(code, ep, j->soft ? mu : NULL, j->syndrome, LBO_ITER_LIMIT);
  if (conv < 0) {
    osd_syndrome(code->m, j->syndrome, corrected);
    osd_run(code, ep, dec.post, corrected);
  }

  j->status = LBO_ST_BP_HD;
  j->iters = 0;
  j->rank = 0;
  j->scored = 0;
  j->bp_out = j->bp_in;
  j->osd_out = j->osd_in;
  j->mem_flag = 0;
  j->cs_last_write = 0;
  memset(j->cs_write, 0, sizeof(j->cs_write));
  j->report_count = 0;
  memset(j->mark, 0, sizeof(j->mark));
  inject_release(j->serial, 0);
  table_events(RAM_ADJ, j->bank, code, &j->adj_ce, &j->adj_ue);
  job_take_bp(j, 0);
  if (start >= cut) {
    /* A window job cut off while it waits for the carry never takes the engine, and the
       job behind it is granted from the cycle after the cutoff at the earliest. */
    if (j->window) j->bp_out = max_u64(j->bp_in, cut + 1);
    return;
  }

  /* A schedule UE stops BP at the end of the pass that reads it, with the hard decision
     of the variable passes completed before it */
  j->bp_start = start;
  int last = conv >= 0 ? conv : iters;
  int ue_pass = sched_acts(j, code, start, last);
  if (ue_pass >= 0) {
    j->iters = ue_pass / 2;
    job_take_bp(j, j->iters);
    j->mem_flag = 1;
    j->bp_end = sched_pass_end(start, cp, ue_pass);
    j->bp_out = j->bp_end + 1;
    return;
  }

  /* BP */
  for (int k = 0; k < last; k++)
    if (start + (u64)(k + 1) * it - 1 < cut) j->iters = k + 1;
  job_take_bp(j, j->iters);
  u64 check_end = start + (u64)last * it + cp - 1;
  j->bp_end = check_end;
  if (check_end >= cut) {
    j->bp_out = cut + 1;
    return;
  }
  if (conv >= 0) {
    j->status = LBO_ST_BP_CONVERGED;
    j->bp_out = check_end + 1;
    return;
  }
  u64 handover = max_u64(check_end + 1, j->osd_in);
  j->handover = handover;
  if (handover >= cut) {
    j->bp_out = cut + 1;
    return;
  }
  j->bp_out = handover + 1;

  /* Column-store writes of the elimination, which a cutoff stops */
  int k_count = dec.k_nonpivot;
  int words = (k_count + 7) / 8;
  static int cs_flips[LBO_OSD_LIMIT / 8], cs_chunk[LBO_OSD_LIMIT / 8];
  static int cs_bits[LBO_OSD_LIMIT / 8][2];
  u64 e0 = osd0_cycle(code, handover);
  for (int w = 0; w < words; w++) {
    u64 t = cstore_write_cycle(e0, osd_columns(code), k_count, w);
    cs_flips[w] = 0;
    if (t >= cut) break;
    j->cs_last_write = t;
    j->cs_write[w] = t;
    cs_flips[w] = inject_write(t, RAM_CSTORE, 0, 0, cstore_chunks() - 1, j->serial, &cs_chunk[w],
                               cs_bits[w]);
  }

  /* OSD */
  u64 osd0 = e0;
  j->osd0 = osd0;
  if (osd0 >= cut) {
    j->osd_out = cut + 1;
    return;
  }

  /* The load reads the dense image in sorted order, the labelling then the region columns
     again, and both act at E0 as one act */
  for (int k = 0; k < code->n; k++) sorted_pos[dec.perm[k]] = k;
  int label_ue = 0;
  int label_reach = dec.cluster_sweep && dec.region > 0 ? dec.region : 0;
  dense_events(j->bank, code, sorted_pos, osd0, label_reach, &ce, &ue, &label_ue);
  job_act(j, osd0, &ce, &ue);
  if (ue.valid && !label_ue) {
    j->mem_flag = 1;
    j->osd_out = osd0 + 1;
    return;
  }
  if (label_ue) j->mem_flag = 1;
  int combine = dec.cluster_sweep && !label_ue;

  /* An empty sweep takes the time of one merge */
  u64 merges = dec.groups ? (u64)dec.groups : 1;
  u64 first_merge = dec.cluster_sweep ? 15 : 13;
  j->rank = dec.rank;
  j->sweep_end = dec.inconsistent ? osd0 : osd0 + first_merge - 1 + merges;
  if (dec.inconsistent) {
    j->status = LBO_ST_OSD_INCONSISTENT;
    j->osd_out = osd0 + 1;
    return;
  }

  /* Sweep: an OSD-CS weight-1 group x reads column-store word x and acts at its merge. The
     exhaustive sweep reads no RAM. */
  int merged = 0;
  int ew = cstore_entry_w();
  j->osd_out = min_u64(osd0 + first_merge + merges, cut + 1);
  while (merged < dec.groups && osd0 + first_merge + (u64)merged < cut) {
    u64 merge = osd0 + first_merge + (u64)merged;
    if (merged < words && !code->osd_e) {
      int live = k_count - 8 * merged < 8 ? k_count - 8 * merged : 8;
      int bit = 0;
      int kind = 0;
      memset(&ce, 0, sizeof(ce));
      memset(&ue, 0, sizeof(ue));
      if (cs_flips[merged] && 64 * cs_chunk[merged] < live * ew)
        kind = ecc_decode(RAM_CSTORE, cs_chunk[merged], cs_flips[merged], cs_bits[merged], &bit);
      if (kind) {
        mem_event_t *ev = kind == 1 ? &ce : &ue;
        ev->valid = 1;
        ev->ram = RAM_CSTORE;
        ev->addr = merged;
        ev->chunk = cs_chunk[merged];
        ev->bit = kind == 1 ? bit : 0;
      }
      job_act(j, merge, &ce, &ue);
      if (ue.valid) {
        j->mem_flag = 1;
        j->osd_out = merge + 1;
        break;
      }
    }
    merged++;
  }
  if (merged == 0) {
    j->status = dec.groups == 0 && osd0 + 13 < cut ? LBO_ST_SWEEP_COMPLETE : LBO_ST_OSD0;
    j->scored = 1;
    candidate_vector(NULL, 0, j->cor);
  } else {
    j->status = merged == dec.groups ? LBO_ST_SWEEP_COMPLETE : LBO_ST_SWEEP_PARTIAL;
    j->scored = dec.group_scored[merged - 1];
    if (combine)
      candidate_vector(dec.res_set[merged - 1], dec.res_weight[merged - 1], j->cor);
    else
      candidate_vector(dec.group_set[merged - 1], dec.group_weight[merged - 1], j->cor);
  }
}

/* WINDOW BANKS */
/* The chain in admission cycle a: broken by a rejection, a flush or reset as they came, or
   by a voided check of a window job with no START admitted after it, ending before a. */
static int chain_broken(u64 admit)
{
  if (!g.tm.chain) return 1;
  for (int x = 0; x < g.tm.job_count; x++) {
    const job_t *j = &g.jobs[x];
    if (j->window && !j->flushed && j->released && j->adj_ue.valid &&
        j->serial + 1 >= g.tm.start_mark && j->check_end < admit)
      return 1;
  }
  return 0;
}

/* Last window job before job x that was not flushed, -1 for none. */
static int predecessor_of(int x)
{
  for (int y = x - 1; y >= 0; y--)
    if (g.jobs[y].window && !g.jobs[y].flushed) return y;
  return -1;
}

/* Take of a newly admitted window job: T_K, the carry and the syndrome raw xor K. */
static void window_take(job_t *j, int x)
{
  const lbo_code_t *code = &g.bank[j->bank].code;
  int p = predecessor_of(x);
  j->take = j->admit;
  j->void_end = 0;
  if (p >= 0) {
    const job_t *pj = &g.jobs[p];
    if (g.tm.slot_job[pj->slot] == p && slot_busy(pj->slot, j->admit)) {
      u64 end = pj->released ? pj->check_end : check_end_ahead(p);
      j->take = end + 1;
      if (pj->adj_ue.valid && !j->start) j->void_end = end;
    }
  }
  if (j->start) memset(j->carry_in, 0, sizeof(j->carry_in));
  else memcpy(j->carry_in, g.tm.carry, sizeof(j->carry_in));
  for (int w = 0; w < LBO_MW; w++) j->syndrome[w] = j->raw[w] ^ j->carry_in[w];
  for (int i = code->m; i < LBO_M_LIMIT; i++) j->syndrome[i >> 6] &= ~((uint64_t)1 << (i & 63));
}

/* After the job's decode: its update of K at the check end, or 0 after a voided check, and
   the memory flag of a job behind a voided check, carried by a header committed after
   E + 1. */
static void window_commit(job_t *j)
{
  if (!j->window) return;
  const lbo_code_t *code = &g.bank[j->bank].code;
  memcpy(j->carry_out, j->carry_in, sizeof(j->carry_out));
  if (j->adj_ue.valid) memset(j->carry_out, 0, sizeof(j->carry_out));
  else lbo_model_carry_update(code, code->nc, code->sh, j->cor, j->carry_out);
  memcpy(g.tm.carry, j->carry_out, sizeof(g.tm.carry));
  if (j->void_end && j->release >= j->void_end + 3) j->mem_flag = 1;
}

/* K that the next window job takes, after a flush removed window jobs. */
static void carry_recover(void)
{
  int p = predecessor_of(g.tm.job_count);
  if (p >= 0) memcpy(g.tm.carry, g.jobs[p].carry_out, sizeof(g.tm.carry));
  else memcpy(g.tm.carry, g.carry_base, sizeof(g.tm.carry));
}

/* ADMISSION */
static int decide(const frame_t *f)
{
  u64 admit = f->t_last + 2;
  int reason = f->pre_reason;
  int slot = -1;
  u64 release = f->capture + f->delay;

  if (!reason) {
    for (int s = 1; s >= 0; s--)
      if (!slot_busy(s, admit)) slot = s;
    if (slot < 0) reason = LBO_RSN_BUSY;
  }
  if (!reason && (release < f->t_last + 16 || f->floor_late || f->step_late)) reason = LBO_RSN_LATE;
  if (!reason && g.tm.coll_valid && release < g.tm.coll_ref)
    reason = LBO_RSN_COLLISION;
  int window = g.bank[f->bank].code.window;
  if (!reason && window && !f->start && chain_broken(admit)) reason = LBO_RSN_CHAIN;
  g.last_reason = reason;

  /* A frame decided again gives back what its earlier decision took */
  for (int i = 0; i < g.inj_count; i++)
    if (g.inj[i].used && g.inj[i].user >= g.tm.serial_next) g.inj[i].used = 0;
  if (reason) {
    if (window) g.tm.chain = 0;
    add_record(reason, f->id, f->t_last, admit, 0);
    return reason;
  }
  if (g.tm.job_count >= JOBS_MAX) {
    fprintf(stderr, "lbo_model: correction packets are not being popped\n");
    return 0;
  }

  job_t *j = &g.jobs[g.tm.job_count++];
  memset(j, 0, sizeof(*j));
  j->id = f->id;
  j->slot = slot;
  j->bank = f->bank;
  j->n = g.bank[f->bank].code.n;
  j->soft = g.bank[f->bank].code.soft;
  j->pb = (j->n + 63) / 64 + (j->soft ? (g.bank[f->bank].code.m + 63) / 64 : 0);
  memcpy(j->mu, f->mu, sizeof(j->mu));
  j->capture = f->capture;
  j->t_last = f->t_last;
  j->admit = admit;
  j->release = release;
  j->cutoff = release - 8;
  j->serial = g.tm.serial_next;
  memcpy(j->syndrome, f->syndrome, sizeof(j->syndrome));
  memcpy(j->erase, f->erase, sizeof(j->erase));
  j->bp_in = g.tm.bp_free;
  j->osd_in = g.tm.osd_free;
  if (window) {
    const lbo_code_t *code = &g.bank[f->bank].code;
    j->window = 1;
    j->start = f->start;
    j->nb = ((code->nc < code->n ? code->nc : code->n) + 63) / 64;
    j->pb = j->nb;
    memcpy(j->raw, f->syndrome, sizeof(j->raw));
    window_take(j, g.tm.job_count - 1);
    if (j->start) {
      g.tm.chain = 1;
      g.tm.start_mark = j->serial + 1;
    }
  }
  schedule_job(j);
  window_commit(j);
  g.tm.bp_free = j->bp_out;
  g.tm.osd_free = j->osd_out;
  g.tm.slot_job[slot] = g.tm.job_count - 1;
  /* A window job sends NB data beats but gathers all ceil(N/64) words */
  j->coll_ref = release + 1 + (u64)(j->window ? (j->n + 63) / 64 : j->pb);
  g.tm.coll_valid = 1;
  g.tm.coll_ref = j->coll_ref;
  g.tm.serial_next++;
  return 0;
}

/* FLUSH */
/* Collision reference after a flush without a survivor: the cycle after the packet and
   gather of the last job whose header was sent, when that gather runs past the flush cycle,
   else none. The reference of a flushed job goes with it. Ends compare by their signed
   distance, because a backward step can move the end of an old packet below zero. */
static void spared_reference(u64 after_flush)
{
  g.tm.coll_valid = 0;
  for (int x = 0; x < g.tm.job_count; x++) {
    const job_t *j = &g.jobs[x];
    if (j->flushed || !j->released || (long long)(j->coll_ref - after_flush) <= 0) continue;
    if (!g.tm.coll_valid || (long long)(j->coll_ref - g.tm.coll_ref) > 0)
      g.tm.coll_ref = j->coll_ref;
    g.tm.coll_valid = 1;
  }
}

/* Flush in cycle f, given on the time base before any step. A job whose header
   is due at or before hdr_last finishes its packet and check; every other job in
   a slot gets a record with time record_t. After a step, what survives moves by
   shift onto the new time base. */
static void flush_at(u64 f, u64 hdr_last, int reason, u64 record_t, long long shift)
{
  advance_releases(hdr_last);

  /* Move checks that go on past the step onto the new time base, and zero the
     ends of what finished before it, so that nothing on the old time base can
     hold a slot after a backward step. */
  if (shift) {
    u64 step_cycle = f - 1;
    for (int x = 0; x < g.tm.job_count; x++) {
      job_t *j = &g.jobs[x];
      if (j->released) j->check_end = j->check_end >= step_cycle ? j->check_end + (u64)shift : 0;
      if (j->window && j->take >= step_cycle) j->take += (u64)shift;
      j->coll_ref += (u64)shift;
      for (int r = 0; r < j->report_count; r++)
        if (j->reports[r].ev.ram == RAM_ADJ && j->reports[r].cycle >= step_cycle) {
          /* An act in the step cycle itself records the time base before the step */
          if (j->reports[r].cycle > step_cycle) j->reports[r].t_record += (u64)shift;
          j->reports[r].cycle += (u64)shift;
          j->reports[r].moved = 1;
        }
      if (j->flushed) j->flush_t = 0;
    }
    g.check_prev = g.check_prev >= step_cycle ? g.check_prev + (u64)shift : 0;
  }

  job_t *survivor = NULL;
  if (!shift && g.tm.job_count > 0) {
    job_t *j = &g.jobs[g.tm.job_count - 1];
    if (!j->flushed && j->admit == f) survivor = j;
  }

  g.tm.chain = 0;
  for (int s = 0; s < 2; s++) {
    int x = g.tm.slot_job[s];
    if (x < 0) continue;
    job_t *j = &g.jobs[x];
    /* A job whose header was sent finishes, even where a backward step has put its
       release time, on the old time base, past hdr_last. */
    if (j == survivor || j->flushed || !slot_busy(s, f) || j->released) continue;
    j->flushed = 1;
    if (j->window) carry_recover();
    j->flush_t = f + (u64)shift;

    /* No act in the flush cycle or after it, and no column-store write */
    int keep = 0;
    for (int r = 0; r < j->report_count; r++)
      if (j->reports[r].cycle < f) j->reports[keep++] = j->reports[r];
    j->report_count = keep;
    inject_release(j->serial, f);
    add_record(reason, j->id, record_t, f, 1 + s);
  }

  u64 free_from = f + (u64)shift + 1;
  if (survivor) {
    survivor->bp_in = free_from;
    survivor->osd_in = free_from;
    schedule_job(survivor);
    window_commit(survivor);
    g.tm.bp_free = survivor->bp_out;
    g.tm.osd_free = survivor->osd_out;
    g.tm.coll_valid = 1;
    g.tm.coll_ref = survivor->coll_ref;
  } else {
    g.tm.bp_free = shift ? free_from : min_u64(g.tm.bp_free, free_from);
    g.tm.osd_free = shift ? free_from : min_u64(g.tm.osd_free, free_from);
    spared_reference(free_from);
  }
}

/* A software flush is given the time base t of its flush cycle. A step is given
   the time bases of the cycle before it and of its own cycle, and flushes in the
   next cycle, which sends no header. Records carry the time base of the cycle
   before the flush cycle. */
/* After a step, the reports, records, injections and clears that lie before it are moved
   onto the new time base, so that reads after a backward step still find them in order.
   Records keep the time base they were written with. */
static void rebase_past(long long shift)
{
  for (int i = 0; i < archive_count; i++) archive[i].cycle += (u64)shift;
  for (int x = 0; x < g.tm.job_count; x++) {
    job_t *j = &g.jobs[x];
    for (int r = 0; r < j->report_count; r++) {
      if (!j->reports[r].moved) j->reports[r].cycle += (u64)shift;
      j->reports[r].moved = 0;
    }
    if (j->cs_last_write) j->cs_last_write += (u64)shift;
    for (int w = 0; w < LBO_OSD_LIMIT / 8; w++)
      if (j->cs_write[w]) j->cs_write[w] += (u64)shift;
  }
  for (int i = g.record_head; i < g.tm.record_count; i++) g.records[i].cycle += (u64)shift;
  for (int i = 0; i < g.inj_count; i++) {
    g.inj[i].t += (u64)shift;
    if (g.inj[i].used) g.inj[i].t_used += (u64)shift;
  }
  for (int which = 0; which < 4; which++)
    for (int i = 0; i < g.clear_count[which]; i++) g.clear_t[which][i] += (u64)shift;
  for (int i = 0; i < fault_count; i++)
    if (faults[i].from) {
      long long from = (long long)faults[i].from + shift;
      faults[i].from = from > 1 ? (u64)from : 1;
    }
}

static void flush_event(u64 t_prev, u64 t, int reason)
{
  int step = reason == LBO_RSN_FLUSH_TIME;
  long long shift = step ? (long long)(t - (t_prev + 1)) : 0;
  u64 f = step ? t_prev + 2 : t;
  u64 hdr_last = step ? f - 1 : f;
  u64 record_t = step ? t : t - 1;

  if (step && g.last_valid && g.last.t_last + 2 == f) {
    /* Decided in the cycle before the step, admitted in the flush cycle: late,
       because its R is on the old time base. Its record goes first. */
    g.tm = g.last_saved;
    g.last.step_late = 1;
    decide(&g.last);
    flush_at(f, hdr_last, reason, record_t, shift);
    g.last_valid = 0;
  } else if (!step && g.last_valid &&
             (f < g.last.t_last + 2 ||
              (f == g.last.t_last + 2 && g.bank[g.last.bank].code.window))) {
    /* A flush before the admission cycle of the last frame re-decides that frame, and so
       does one in the admission cycle of a window frame, whose chain it breaks first. */
    g.tm = g.last_saved;
    flush_at(f, hdr_last, reason, record_t, shift);
    g.last_saved = g.tm;
    decide(&g.last);
  } else {
    flush_at(f, hdr_last, reason, record_t, shift);
    g.last_valid = 0;
  }

  if (step) {
    /* A header or decision beat in the step cycle or its flush cycle still sees the
       switch as it stood before the flush resolves it. */
    switch_resolve(t_prev + 2);
    g.held_valid = 1;
    g.held_t = t;
    g.held_pending = g.pending;
    g.held_active = g.active;
    g.held_target = g.sw_target;
    g.held_boundary = g.sw_boundary;
    g.held_floor_valid = g.floor_valid;
    g.held_floor = g.floor;

    /* the active bank changed in the step cycle or before */
    if (g.pending) {
      if (t_prev + 1 >= g.sw_boundary) g.active = g.sw_target;
      g.pending = 0;
    }
    g.floor_valid = 0;
    g.now = t;
    if (shift) rebase_past(shift);
  } else {
    g.now = max_u64(g.now, t);
  }
}

/* TESTBENCH INTERFACE */
void lbo_model_init(int n_max, int m_max)
{
  if (model_ready) memcpy(spare_banks, g.bank, sizeof(spare_banks));
  memset(&g, 0, sizeof(g));
  if (model_ready) memcpy(g.bank, spare_banks, sizeof(spare_banks));
  model_ready = 1;
  g.n_max = n_max;
  g.m_max = m_max;
  g.n_osd = n_max < 2 * m_max ? n_max : 2 * m_max;
  g.l_max = 6 * n_max / m_max;
  for (int b = 0; b < 2; b++) {
    g.bank[b].valid = 0;
    g.bank[b].code.erase = 0;
    g.bank[b].code.erase_llr = 0;
    g.bank[b].code.asched = 0;
    g.bank[b].code.soft = 0;
    g.bank[b].code.osd_e = 0;
    g.bank[b].code.order = 0;
    g.bank[b].code.layers = 0;
    g.bank[b].code.cluster = 0;
    g.bank[b].code.window = 0;
    g.bank[b].code.nc = n_max;
    g.bank[b].code.sh = 0;
    memset(g.bank[b].code.bounds, 0, sizeof(g.bank[b].code.bounds));
  }
  g.delay = 3072;
  g.tm.slot_job[0] = -1;
  g.tm.slot_job[1] = -1;
  archive_count = 0;
}

int lbo_model_load_bank(int bank, const char *case_dir)
{
  if (bank < 0 || bank > 1) return 1;
  bank_t *b = &g.bank[bank];
  lbo_code_t kept = b->code;
  int failed = lbo_load_code(&b->code, case_dir);
  b->code.erase = kept.erase;
  b->code.erase_llr = kept.erase_llr;
  b->code.asched = kept.asched;
  b->code.soft = kept.soft;
  b->code.osd_e = kept.osd_e;
  b->code.order = kept.order;
  b->code.layers = kept.layers;
  b->code.cluster = kept.cluster;
  b->code.window = kept.window;
  b->code.nc = kept.nc;
  b->code.sh = kept.sh;
  memcpy(b->code.bounds, kept.bounds, sizeof(kept.bounds));
  memcpy(b->code.alpha_sched, kept.alpha_sched, sizeof(kept.alpha_sched));
  if (failed) {
    b->loaded = 0;
    return 1;
  }
  b->code.n_osd = g.n_osd;
  int heaviest = 0;
  for (int i = 0; i < b->code.m; i++)
    if (b->code.row_deg[i] > heaviest) heaviest = b->code.row_deg[i];
  if (b->code.n > g.n_max || b->code.m > g.m_max || b->code.sched_len < 1 ||
      b->code.sched_len > g.l_max || heaviest > g.l_max) {
    fprintf(stderr, "lbo_model: %s does not fit the build\n", case_dir);
    b->loaded = 0;
    return 1;
  }
  b->loaded = 1;
  return 0;
}

void lbo_model_set_params(int bank, int alpha, int iters, int lambda)
{
  if (bank < 0 || bank > 1) return;
  g.bank[bank].code.alpha = alpha;
  g.bank[bank].code.iters = iters;
  g.bank[bank].code.lambda = lambda;
}

void lbo_model_set_params2(int bank, int erase, int erase_llr, int asched)
{
  if (bank < 0 || bank > 1) return;
  g.bank[bank].code.erase = erase != 0;
  g.bank[bank].code.erase_llr = (int)(int8_t)(erase_llr & 0xff);
  g.bank[bank].code.asched = asched != 0;
}

void lbo_model_set_alpha(int bank, const svBitVecVal *alpha)
{
  if (bank < 0 || bank > 1) return;
  for (int k = 0; k < LBO_ITER_LIMIT; k++)
    g.bank[bank].code.alpha_sched[k] = (int)(alpha[k / 4] >> (8 * (k % 4)) & 0xffu);
}

void lbo_model_set_erase(const svBitVecVal *erase) { from_sv(erase, LBO_N_LIMIT, g.erase_pending); }

/* A refused word leaves the bank's PARAM3 as it was. */
void lbo_model_set_params3(int bank, int soft, int osd_e, int order)
{
  if (bank < 0 || bank > 1 || order < 0 || order > FLIPS_MAX) return;
  if (osd_e && g.bank[bank].code.cluster) return;
  if (soft && g.bank[bank].code.window) return;
  g.bank[bank].code.soft = soft != 0;
  g.bank[bank].code.osd_e = osd_e != 0;
  g.bank[bank].code.order = order;
}

int lbo_model_set_param3_word(int bank, unsigned long long word)
{
  int soft = (int)(word & 1u);
  int osd_e = (int)(word >> 1 & 1u);
  int cluster = (int)(word >> 2 & 1u);
  int order = (int)(word >> 8 & 7u);
  int layers = (int)(word >> 12 & 7u);
  int window = (int)(word >> 3 & 1u);
  if (order > FLIPS_MAX || (osd_e && cluster) || (soft && window)) return 1;
  if (bank < 0 || bank > 1) return 0;
  lbo_code_t *code = &g.bank[bank].code;
  code->window = window;
  code->soft = soft;
  code->osd_e = osd_e;
  code->order = order;
  code->cluster = cluster;
  code->layers = layers;
  return 0;
}

int lbo_model_set_param4_word(int bank, unsigned long long word)
{
  int bounds[7];
  for (int b = 0; b < 7; b++) bounds[b] = (int)(word >> (9 * b) & 0x1ffu);
  for (int b = 1; b < 7; b++)
    if (bounds[b] < bounds[b - 1]) return 1;
  if (bank < 0 || bank > 1) return 0;
  memcpy(g.bank[bank].code.bounds, bounds, sizeof(bounds));
  return 0;
}

int lbo_model_set_param5_word(int bank, unsigned long long word)
{
  int nc = (int)(word & 0x1fffu);
  int sh = (int)(word >> 16 & 0x1ffu);
  if (nc < 1 || nc > g.n_max || sh > g.m_max) return 1;
  if (bank < 0 || bank > 1) return 0;
  g.bank[bank].code.nc = nc;
  g.bank[bank].code.sh = sh;
  return 0;
}

void lbo_model_set_start(int start) { g.kind_start = start != 0; }

int lbo_model_chain(void) { return g.tm.chain; }

void lbo_model_carry(int bank, const svBitVecVal *correction, const svBitVecVal *carry_in,
                     svBitVecVal *carry_out)
{
  static uint64_t cor[LBO_NW];
  uint64_t carry[LBO_MW];
  from_sv(correction, LBO_N_LIMIT, cor);
  from_sv(carry_in, LBO_M_LIMIT, carry);
  if (bank >= 0 && bank <= 1) {
    const lbo_code_t *code = &g.bank[bank].code;
    lbo_model_carry_update(code, code->nc, code->sh, cor, carry);
  }
  to_sv(carry, LBO_M_LIMIT, carry_out);
}

int lbo_model_job_window(int *nb, svBitVecVal *syndrome, svBitVecVal *carry)
{
  *nb = g.pop_nb;
  to_sv(g.pop_syndrome, LBO_M_LIMIT, syndrome);
  to_sv(g.pop_carry, LBO_M_LIMIT, carry);
  return g.pop_window;
}

void lbo_model_set_kind(int soft, int map)
{
  g.kind_soft = soft != 0;
  g.kind_map = map != 0;
}

void lbo_model_set_soft(const svBitVecVal *values)
{
  for (int i = 0; i < LBO_M_LIMIT; i++)
    g.soft_pending[i] = (int8_t)(uint8_t)(values[i / 4] >> (8 * (i % 4)) & 0xffu);
}

int lbo_model_job_flips(svBitVecVal *flips)
{
  to_sv(g.pop_flips, LBO_M_LIMIT, flips);
  return g.pop_fb;
}

void lbo_model_trace_flips(svBitVecVal *flips) { to_sv(g.trace_flips, LBO_M_LIMIT, flips); }

void lbo_model_set_enable(int enable) { g.enable = enable != 0; }

void lbo_model_set_time(unsigned long long t) { g.now = max_u64(g.now, t); }

void lbo_model_set_delay(int delay)
{
  switch_resolve(g.now);
  if (g.pending || delay < 0 || delay > 65535) return;
  g.delay = (u64)delay;
}

void lbo_model_set_bank_valid(int bank, int valid)
{
  if (bank >= 0 && bank <= 1) g.bank[bank].valid = valid != 0;
}

int lbo_model_select_bank(int bank)
{
  switch_resolve(g.now);
  advance_releases(g.now);
  if (g.enable || g.pending || slot_busy(0, g.now) || slot_busy(1, g.now)) return 1;
  g.active = bank & 1;
  return 0;
}

int lbo_model_arm(unsigned long long boundary, unsigned long long now)
{
  g.now = max_u64(g.now, now);
  switch_resolve(now);
  int target = 1 - g.active;
  if (g.pending || !g.bank[target].valid || boundary <= now) return 1;
  g.pending = 1;
  g.sw_boundary = boundary;
  g.sw_retire = boundary + g.delay;
  g.sw_target = target;
  return 0;
}

int lbo_model_frame(int job_id, unsigned long long capture, unsigned long long t_header,
                    unsigned long long t_last, int framing_bad, const svBitVecVal *syndrome)
{
  frame_t *f = &g.last;
  compact();
  g.now = max_u64(g.now, t_last);
  advance_releases(t_last);

  memset(f, 0, sizeof(*f));
  f->id = job_id & 0xffff;
  f->capture = capture;
  f->t_header = t_header;
  f->t_last = t_last;
  f->delay = g.delay;
  f->start = g.kind_start;
  g.kind_start = 0;
  from_sv(syndrome, LBO_M_LIMIT, f->syndrome);

  if (g.held_valid && (t_header == g.held_t || t_header == g.held_t + 1)) {
    f->bank = g.held_pending && capture >= g.held_boundary ? g.held_target : g.held_active;
  } else {
    switch_resolve(t_header);
    f->bank = g.pending ? (capture >= g.sw_boundary ? g.sw_target : g.active) : g.active;
  }
  switch_resolve(t_last);
  if (g.held_valid && (t_last == g.held_t || t_last == g.held_t + 1))
    f->floor_late = g.held_floor_valid && capture < g.held_floor;
  else
    f->floor_late = g.floor_valid && capture < g.floor;

  const bank_t *b = &g.bank[f->bank];
  int kind_bad = g.kind_soft != b->code.soft || g.kind_map != b->code.erase ||
                 (f->start && !b->code.window);
  if (!g.enable)
    f->pre_reason = LBO_RSN_DISABLED;
  else if (!b->valid || !b->loaded)
    f->pre_reason = LBO_RSN_BANK_INVALID;
  else if (framing_bad || kind_bad)
    f->pre_reason = LBO_RSN_FRAMING;
  else if (capture > t_last)
    f->pre_reason = LBO_RSN_FUTURE;
  memset(f->mu, MSG_MAX, sizeof(f->mu));
  if (b->loaded && b->code.soft) {
    static int mu[LBO_M_LIMIT];
    lbo_soft_split(b->code.m, g.soft_pending, f->syndrome, mu);
    for (int i = 0; i < b->code.m; i++) f->mu[i] = (uint8_t)mu[i];
  }
  if (b->loaded)
    for (int i = b->code.m; i < LBO_M_LIMIT; i++)
      f->syndrome[i >> 6] &= ~((uint64_t)1 << (i & 63));
  if (b->loaded && b->code.erase)
    for (int c = 0; c < b->code.n; c++)
      if (bit_get(g.erase_pending, c)) bit_set(f->erase, c);
  memset(g.erase_pending, 0, sizeof(g.erase_pending));
  g.kind_soft = 0;
  g.kind_map = 0;

  g.last_saved = g.tm;
  g.last_valid = 1;
  return decide(f);
}

void lbo_model_flush(unsigned long long t, int reason)
{
  flush_event(t - 1, t, reason);
}

void lbo_model_time_step(unsigned long long t_prev, unsigned long long t)
{
  flush_event(t_prev, t, LBO_RSN_FLUSH_TIME);
}

int lbo_model_last_reason(void) { return g.last_reason; }

int lbo_model_next_release(int *job_id, unsigned long long *release, int *status, int *bank,
                           int *iters, int *rank, int *scored, svBitVecVal *correction)
{
  while (g.job_head < g.tm.job_count && g.jobs[g.job_head].flushed) g.job_head++;
  if (g.job_head >= g.tm.job_count) return 0;
  job_t *j = &g.jobs[g.job_head++];
  *job_id = j->id;
  *release = j->release;
  *status = j->status;
  *bank = j->bank;
  *iters = j->iters;
  *rank = j->rank;
  *scored = j->scored;
  to_sv(j->cor, LBO_N_LIMIT, correction);
  g.pop_flag = j->mem_flag;
  g.pop_adj_void = j->adj_ue.valid;
  g.pop_fb = j->window ? 0 : j->pb - (j->n + 63) / 64;
  memcpy(g.pop_flips, j->flips, sizeof(g.pop_flips));
  g.pop_window = j->window;
  g.pop_nb = j->window ? j->nb : (j->n + 63) / 64;
  memcpy(g.pop_syndrome, j->syndrome, sizeof(g.pop_syndrome));
  memcpy(g.pop_carry, j->carry_in, sizeof(g.pop_carry));
  return 1;
}

int lbo_model_peek_release_time(unsigned long long *release)
{
  while (g.job_head < g.tm.job_count && g.jobs[g.job_head].flushed) g.job_head++;
  if (g.job_head >= g.tm.job_count) return 0;
  *release = g.jobs[g.job_head].release;
  return 1;
}

/* Gathers every report that stands, archived or in a live job. */
static int reports_all(u64 t, mem_report_t ***out)
{
  static mem_report_t **list;
  static int size;
  int n = archive_count;
  advance_releases(max_u64(g.now, t));
  for (int x = 0; x < g.tm.job_count; x++) n += g.jobs[x].report_count;
  if (n > size) {
    size = 2 * n;
    list = (mem_report_t **)realloc(list, sizeof(*list) * (size_t)size);
  }
  n = 0;
  for (int i = 0; i < archive_count; i++) list[n++] = &archive[i];
  for (int x = 0; x < g.tm.job_count; x++)
    for (int r = 0; r < g.jobs[x].report_count; r++) list[n++] = &g.jobs[x].reports[r];
  *out = list;
  return n;
}

static int report_before(const mem_report_t *a, const mem_report_t *b)
{
  return a->cycle < b->cycle || (a->cycle == b->cycle && a->slot < b->slot);
}

void lbo_model_records_at(unsigned long long t) { advance_releases(max_u64(g.now, t)); }

int lbo_model_next_record(int *reason, int *job_id, unsigned long long *t)
{
  mem_report_t **list;
  mem_report_t *mem = NULL;
  int n = reports_all(0, &list);
  for (int i = 0; i < n; i++)
    if (list[i]->ue && !list[i]->popped && (!mem || report_before(list[i], mem))) mem = list[i];
  record_t *r = g.record_head < g.tm.record_count ? &g.records[g.record_head] : NULL;
  if (mem && (!r || mem->cycle < r->cycle || (mem->cycle == r->cycle && 1 + mem->slot < r->lane))) {
    mem->popped = 1;
    *reason = 10 + mem->ev.ram;
    *job_id = mem->id;
    *t = mem->t_record;
    return 1;
  }
  if (!r) return 0;
  g.record_head++;
  *reason = r->reason;
  *job_id = r->id;
  *t = r->t;
  return 1;
}

/* MEMORY-ERROR REGISTERS */
/* An act in cycle c enters the registers at the end of c + 1, so a read in t sees it when
   c + 1 < t, and a clear taking effect in w leaves it standing when c + 1 >= w. */
static u64 last_clear(int which, u64 t)
{
  u64 w = 0;
  for (int i = 0; i < g.clear_count[which]; i++)
    if (g.clear_t[which][i] < t) w = g.clear_t[which][i];
  return w;
}

static void clear_add(int which, u64 t)
{
  if (g.clear_count[which] == CLEARS_MAX) {
    memmove(g.clear_t[which], g.clear_t[which] + 1, sizeof(u64) * (CLEARS_MAX - 1));
    g.clear_count[which]--;
  }
  g.clear_t[which][g.clear_count[which]++] = t;
}

int lbo_model_mem_count(unsigned long long t, int ue)
{
  mem_report_t **list;
  int n = reports_all(t, &list);
  int count = 0;
  for (int i = 0; i < n; i++)
    if (list[i]->ue == (ue != 0) && list[i]->cycle + 1 < t) count++;
  return count;
}

int lbo_model_mem_capture(unsigned long long t, int ue, int *info, int *addr)
{
  mem_report_t **list;
  mem_report_t *first = NULL;
  int n = reports_all(t, &list);
  u64 w = last_clear(ue ? 1 : 0, t);
  for (int i = 0; i < n; i++) {
    mem_report_t *r = list[i];
    if (r->ue != (ue != 0) || r->cycle + 1 >= t || r->cycle + 1 < w) continue;
    if (!first || report_before(r, first)) first = r;
  }
  *info = 0;
  *addr = 0;
  if (!first) return 0;
  *info = 1 | first->ev.ram << 1 | first->ev.bank << 3 | first->ev.chunk << 4;
  if (!ue) *info |= first->ev.bit << 10;
  *addr = first->ev.addr;
  return 1;
}

int lbo_model_mem_irq(unsigned long long t)
{
  mem_report_t **list;
  int n = reports_all(t, &list);
  int bits = 0;
  for (int kind = 0; kind < 2; kind++) {
    u64 w = last_clear(2 + kind, t);
    for (int i = 0; i < n; i++)
      if (list[i]->ue == kind && list[i]->cycle + 1 < t && list[i]->cycle + 1 >= w)
        bits |= 1 << (8 + kind);
  }
  return bits;
}

void lbo_model_mem_clear(unsigned long long t, int ue) { clear_add(ue ? 1 : 0, t); }

void lbo_model_irq_clear(unsigned long long t, int bits)
{
  for (int kind = 0; kind < 2; kind++)
    if (bits >> (8 + kind) & 1) clear_add(2 + kind, t);
}

int lbo_model_job_mem(int *adj_void)
{
  *adj_void = g.pop_adj_void;
  return g.pop_flag;
}

int lbo_model_unpredicted(void) { return g.unpredicted; }

unsigned long long lbo_model_cstore_write(int word)
{
  if (g.tm.job_count == 0 || word < 0 || word >= LBO_OSD_LIMIT / 8) return 0;
  return g.jobs[g.tm.job_count - 1].cs_write[word];
}

/* INJECTION AND TABLE WRITES */
void lbo_model_inject(unsigned long long t, unsigned data)
{
  inject_t *prev = NULL;
  for (int i = g.inj_count - 1; i >= 0 && !prev; i--)
    if (g.inj[i].arm) prev = &g.inj[i];
  int touches_cstore = (data & 1 && (data >> 2 & 3) == RAM_CSTORE) ||
                       (prev && prev->ram == RAM_CSTORE && (!prev->used || prev->t_used > t));
  if (g.inj_count == INJECT_MAX) {
    memmove(g.inj, g.inj + 1, sizeof(inject_t) * (INJECT_MAX - 1));
    g.inj_count--;
  }
  inject_t *e = &g.inj[g.inj_count++];
  memset(e, 0, sizeof(*e));
  e->t = t;
  e->arm = data & 1;
  e->ram = data >> 2 & 3;
  e->bank = data >> 4 & 1;
  e->chunk = data >> 5 & 0x3f;
  e->bit0 = data >> 11 & 0x7f;
  e->bit1 = data >> 18 & 0x7f;
  e->two = data >> 25 & 1;
  if (!touches_cstore) return;

  /* Jobs whose column-store writes come after t are planned again. Only the last one can
     be, because the engines it frees would move every later job. A window job's update of K
     follows its new correction, and no later job has taken K yet. */
  for (int x = 0; x < g.tm.job_count; x++) {
    job_t *j = &g.jobs[x];
    if (j->flushed || j->cs_last_write <= t) continue;
    if (x != g.tm.job_count - 1) {
      fprintf(stderr, "lbo_model: MEM_INJECT write at %llu while job %d writes the column store\n",
              t, j->id);
      g.unpredicted++;
      continue;
    }
    schedule_job(j);
    window_commit(j);
    g.tm.bp_free = j->bp_out;
    g.tm.osd_free = j->osd_out;
  }
}

int lbo_model_inject_status(unsigned long long t)
{
  for (int i = g.inj_count - 1; i >= 0; i--) {
    inject_t *e = &g.inj[i];
    if (e->t >= t || !e->arm) continue;
    int applied = e->used && e->t_used < t;
    int armed = 1;
    for (int k = i + 1; k < g.inj_count; k++)
      if (g.inj[k].t < t) armed = 0;
    return (armed && !applied) | applied << 1;
  }
  return 0;
}

void lbo_model_table_store(unsigned long long t, int bank, int offset, int words)
{
  int ram, word, lo, hi, chunk = 0;
  int bits[2];

  /* Table bases of the build; PARAM, ALPHA and PRIOR are flops and take no injection */
  int large = g.n_max > 512;
  int adj_base = large ? 0x08000 : 0x2000;
  int sched_base = large ? 0x10000 : 0x3000;
  int dense_base = large ? 0x20000 : 0x4000;
  int dense_end = dense_base + 8 * g.n_max * dense_unit();
  int sched_end = sched_base + 8 * g.l_max * slot_words();
  int adj_end = adj_base + 8 * g.n_max;

  if (offset >= adj_base && offset < adj_end) {
    ram = RAM_ADJ;
    word = (offset - adj_base) / 64;
    lo = 0;
    hi = 7;
  } else if (offset >= sched_base && offset < sched_end) {
    int index = (offset - sched_base) / 8;
    ram = RAM_SCHED;
    word = index / slot_words();
    lo = index % slot_words();
    hi = lo + words - 1;
  } else if (offset >= dense_base && offset < dense_end) {
    ram = RAM_DENSE;
    word = (offset - dense_base) / 8 / dense_unit();
    lo = 0;
    hi = dense_unit() - 1;
  } else {
    return;
  }
  bank &= 1;
  fault_clear(ram, bank, word, lo, hi);
  int flips = inject_write(t, ram, bank, lo, hi, -1, &chunk, bits);
  fault_add(ram, bank, word, chunk, flips, bits);
}

void lbo_model_forget_faults(void) { fault_count = 0; }

void lbo_model_sched_flip(unsigned long long t, int bank, int slot, int chunk, int bit0, int bit1)
{
  int bits[2], flips = 0;
  int want[2] = {bit0, bit1};
  for (int i = 0; i < 2; i++)
    if (want[i] >= 0 && want[i] <= 71 && !(flips == 1 && bits[0] == want[i]))
      bits[flips++] = want[i];
  bank &= 1;
  if (!flips || slot < 0 || slot >= g.l_max || chunk < 0 || chunk >= slot_words()) return;
  int count = fault_count;
  fault_add(RAM_SCHED, bank, slot, chunk, flips, bits);
  if (fault_count == count) return;
  faults[count].from = t + 1;

  /* Jobs on the bank whose BP reads after t are planned again. A job other than the last
     admitted one may not change its engine times, because every later job was planned on
     them. */
  for (int x = 0; x < g.tm.job_count; x++) {
    job_t *j = &g.jobs[x];
    if (j->flushed || j->bank != bank || j->released) continue;
    if (j->bp_start != NEVER && j->bp_end != NEVER && j->bp_end <= t) continue;
    u64 bp_out = j->bp_out, osd_out = j->osd_out;
    schedule_job(j);
    if (x == g.tm.job_count - 1) {
      g.tm.bp_free = j->bp_out;
      g.tm.osd_free = j->osd_out;
    } else if (j->bp_out != bp_out || j->osd_out != osd_out) {
      fprintf(stderr, "lbo_model: schedule flip at %llu moves the engines of job %d\n", t, j->id);
      g.unpredicted++;
    }
  }
}

void lbo_model_dense_flip(unsigned long long t, int bank, int column, int chunk, int bit0,
                          int bit1)
{
  int bits[2], flips = 0;
  int want[2] = {bit0, bit1};
  bank &= 1;
  if (column < 0 || column >= g.n_max || chunk < 0 || chunk >= dense_unit()) return;
  for (int i = 0; i < 2; i++) {
    int b = want[i];
    if (b < 0 || b > 71 || (b < 64 && b >= chunk_width(RAM_DENSE, chunk))) continue;
    if (flips == 1 && bits[0] == b) continue;
    bits[flips++] = b;
  }
  int count = fault_count;
  fault_add(RAM_DENSE, bank, column, chunk, flips, bits);
  if (fault_count == count) return;
  faults[count].from = t + 1;

  /* Jobs on the bank whose act at E0 comes after t are planned again, keeping the records
     already popped. As for the schedule, only the last admitted job may change its engine
     times. */
  for (int x = 0; x < g.tm.job_count; x++) {
    job_t *j = &g.jobs[x];
    if (j->flushed || j->bank != bank || j->released || j->osd0 == NEVER || j->osd0 <= t)
      continue;
    mem_report_t before[10];
    int before_count = j->report_count;
    memcpy(before, j->reports, sizeof(before));
    u64 bp_out = j->bp_out, osd_out = j->osd_out;
    schedule_job(j);
    for (int r = 0; r < j->report_count; r++)
      for (int q = 0; q < before_count; q++)
        if (before[q].popped && before[q].cycle == j->reports[r].cycle &&
            before[q].ue == j->reports[r].ue && before[q].ev.ram == j->reports[r].ev.ram)
          j->reports[r].popped = 1;
    if (x == g.tm.job_count - 1) {
      g.tm.bp_free = j->bp_out;
      g.tm.osd_free = j->osd_out;
    } else if (j->bp_out != bp_out || j->osd_out != osd_out) {
      fprintf(stderr, "lbo_model: dense flip at %llu moves the engines of job %d\n", t, j->id);
      g.unpredicted++;
    }
  }
}

/* PHASES OF THE JOBS IN FLIGHT */
/* Phase bit p is set when some job that is neither flushed nor past its H.e check
   is in phase p at time t: waiting for an engine, BP, sort to OSD-0, the sweep,
   finished before its cutoff, from the cutoff to R - 1, R, a data beat, or its
   check. Checks not yet scheduled are placed as advance_releases would place them. */
int lbo_model_phases(unsigned long long t)
{
  int mask = 0;
  u64 check_prev = g.check_prev;
  int first = g.job_head < g.release_next ? g.job_head : g.release_next;
  for (int s = 0; s < 2; s++)
    if (g.tm.slot_job[s] >= 0 && g.tm.slot_job[s] < first) first = g.tm.slot_job[s];

  for (int x = first; x < g.tm.job_count; x++) {
    const job_t *j = &g.jobs[x];
    if (j->flushed) continue;
    u64 pb = (u64)j->pb;
    u64 check_start, check_end;
    if (j->released) {
      check_end = j->check_end;
      check_start = check_end - (u64)(j->n + 7) / 8 - 6;
    } else {
      check_start = check_start_of(j, check_prev);
      check_end = check_start + (u64)(j->n + 7) / 8 + 6;
      check_prev = check_end;
    }
    if (t > j->admit && t < j->cutoff) {
      if (t < j->bp_start) mask |= 1 << LBO_PH_WAIT;
      else if (t <= j->bp_end) mask |= 1 << LBO_PH_BP;
      else if (j->handover == NEVER) mask |= 1 << LBO_PH_DONE;
      else if (t < j->handover) mask |= 1 << LBO_PH_WAIT;
      else if (t <= j->osd0) mask |= 1 << LBO_PH_ELIM;
      else if (t <= j->sweep_end) mask |= 1 << LBO_PH_SWEEP;
      else mask |= 1 << LBO_PH_DONE;
    }
    if (t >= j->cutoff && t < j->release) mask |= 1 << LBO_PH_CUTOFF;
    if (t == j->release) mask |= 1 << LBO_PH_RELEASE;
    if (t > j->release && t <= j->release + pb) mask |= 1 << LBO_PH_PACKET;
    if (t >= check_start && t <= check_end) mask |= 1 << LBO_PH_CHECK;
  }
  return mask;
}

/* Syndrome and reliabilities of an offline decode on a bank: the soft values as they stand
   on a bank with SOFT set, else the syndrome given. Returns mu, or NULL for a hard bank. */
static const int *offline_inputs(const lbo_code_t *code, const svBitVecVal *syndrome,
                                 uint64_t *syn)
{
  static int mu[LBO_M_LIMIT];
  from_sv(syndrome, LBO_M_LIMIT, syn);
  if (code->soft) lbo_soft_split(code->m, g.soft_pending, syn, mu);
  for (int i = code->m; i < LBO_M_LIMIT; i++) syn[i >> 6] &= ~((uint64_t)1 << (i & 63));
  return code->soft ? mu : NULL;
}

int lbo_model_bp_trace(int bank, const svBitVecVal *syndrome, int k, svBitVecVal *hd,
                       svBitVecVal *post)
{
  uint64_t syn[LBO_MW];
  const lbo_code_t *code = &g.bank[bank & 1].code;
  static int ep[LBO_N_LIMIT];
  const int *mu = offline_inputs(code, syndrome, syn);
  lbo_effective_prior(code, g.erase_pending, ep);

  /* A run that converges before pass k stops there, with the flips of that iteration */
  int conv = bp_run(code, ep, mu, syn, LBO_ITER_LIMIT);
  bp_run(code, ep, mu, syn, k < 0 ? 0 : k);
  memcpy(g.trace_flips, dec.flips[dec.passes], sizeof(g.trace_flips));

  uint64_t hd_bits[LBO_NW] = {0};
  for (int j = 0; j < code->n; j++)
    if (dec.post[j] < 0) bit_set(hd_bits, j);
  to_sv(hd_bits, LBO_N_LIMIT, hd);
  for (int w = 0; w < 10 * LBO_N_LIMIT / 32; w++) post[w] = 0;
  for (int j = 0; j < code->n; j++) {
    unsigned v = (unsigned)dec.post[j] & 0x3ffu;
    for (int b = 0; b < 10; b++)
      if (v >> b & 1u) post[(10 * j + b) >> 5] |= (svBitVecVal)1 << ((10 * j + b) & 31);
  }
  return conv;
}

int lbo_model_cost(int bank, const svBitVecVal *correction)
{
  uint64_t v[LBO_NW];
  static int ep[LBO_N_LIMIT];
  const lbo_code_t *code = &g.bank[bank & 1].code;
  from_sv(correction, LBO_N_LIMIT, v);
  lbo_effective_prior(code, g.erase_pending, ep);
  return (int)vector_cost(code, ep, v);
}

/* Code of the last cluster probe, and its merges for lbo_model_probe_merge. */
static lbo_code_t probe_code;
static int probe_groups;
static int probe_comb[GROUPS_MAX], probe_improved[GROUPS_MAX], probe_delta[GROUPS_MAX];
static int probe_pos[LBO_N_LIMIT];
static int probe_n;

int lbo_model_probe(int bank, const svBitVecVal *syndrome, int *winner_index,
                    int *winner_weight, int *k_nonpivot, int *candidates, int *tie)
{
  uint64_t syn[LBO_MW];
  static int ep[LBO_N_LIMIT];
  static int delta[LBO_M_LIMIT];
  const lbo_code_t *code = &g.bank[bank & 1].code;
  const int *mu = offline_inputs(code, syndrome, syn);
  lbo_result_t result;
  lbo_effective_prior(code, g.erase_pending, ep);
  lbo_fx_decode_soft(code, ep, syn, mu, &result);

  *winner_index = 0;
  *winner_weight = 0;
  *k_nonpivot = result.k_nonpivot;
  *candidates = result.status == LBO_ST_BP_CONVERGED ? 0 : result.candidates;
  *tie = 0;
  if (result.status != LBO_ST_SWEEP_COMPLETE) return result.status;

  /* Every candidate in the fixed order, against the lowest cost */
  int best = dec.cost0;
  int index = 0;
  cost_base(ep, delta);
  for (int g_index = 0; g_index < dec.groups; g_index++)
    for (int e = 0; e < 8; e++) {
      int set[FLIPS_MAX];
      int weight = group_entry(code, dec.k_nonpivot, g_index, e, set);
      if (!weight) continue;
      int cost = candidate_cost(ep, delta, set, weight);
      index++;
      if (cost < best) {
        best = cost;
        *winner_index = index;
        *winner_weight = weight;
        *tie = 0;
      } else if (cost == best) {
        *tie = 1;
      }
    }
  return result.status;
}

int lbo_model_probe_cluster(int bank, const svBitVecVal *syndrome, int *kstar, int *kstar_np,
                            int *clusters, int *improved, int *combined, int *comb_weight,
                            int *cost_delta_cs, int *cost_delta_comb, int *situations)
{
  uint64_t syn[LBO_MW];
  static int ep[LBO_N_LIMIT];
  static int delta[LBO_M_LIMIT];
  lbo_code_t *code = &probe_code;
  lbo_result_t result;

  /* the bank as it stands, in cluster mode */
  *code = g.bank[bank & 1].code;
  code->cluster = 1;
  code->osd_e = 0;
  const int *mu = offline_inputs(code, syndrome, syn);
  lbo_effective_prior(code, g.erase_pending, ep);
  lbo_fx_decode_soft(code, ep, syn, mu, &result);
  *kstar = -1;
  *kstar_np = 0;
  *clusters = 0;
  *improved = 0;
  *combined = 0;
  *comb_weight = 0;
  *cost_delta_cs = 0;
  *cost_delta_comb = 0;
  *situations = 0;
  probe_groups = 0;
  probe_n = 0;
  if (result.status != LBO_ST_SWEEP_COMPLETE) return result.status;
  probe_n = code->n;
  for (int k = 0; k < code->n; k++) probe_pos[dec.perm[k]] = k;

  int last = dec.groups - 1;
  int comb = dec.cost0;
  for (int t = 0; t < CLUSTERS; t++) {
    comb += dec.best_cost[t] - dec.cost0;
    if (dec.best_weight[t]) {
      (*improved)++;
      *comb_weight += dec.best_weight[t];
    }
  }
  *kstar = dec.region;
  *kstar_np = dec.region_np;
  *clusters = __builtin_popcount((unsigned)dec.cluster_live);
  *combined = dec.res_comb[last];
  *cost_delta_cs = dec.group_cost[last] - dec.cost0;
  *cost_delta_comb = comb - dec.cost0;
  probe_groups = dec.groups;
  for (int x = 0; x < dec.groups; x++) {
    probe_comb[x] = dec.res_comb[x];
    probe_improved[x] = dec.res_improved[x];
    probe_delta[x] = dec.res_cost[x] - dec.cost0;
  }

  /* situations of the sweep, from a second walk over the candidates */
  int found = dec.situations;
  for (int f = 0; f < dec.group_weight[last]; f++)
    if (dec.group_set[last][f] >= dec.region_np) found |= LBO_CL_CS_OUTSIDE;
  if (*improved && !*combined) found |= LBO_CL_CS_KEPT;
  if (*improved > 1 && *combined) found |= LBO_CL_MULTI;
  cost_base(ep, delta);
  for (int x = 0; x < dec.groups; x++)
    for (int e = 0; e < 8; e++) {
      int set[FLIPS_MAX];
      int weight = group_entry(code, dec.k_nonpivot, x, e, set);
      if (!weight) continue;
      int cost = candidate_cost(ep, delta, set, weight);
      int t = candidate_cluster(set, weight);
      if (t >= 0 && dec.best_weight[t] && cost == dec.best_cost[t] &&
          (weight != dec.best_weight[t] || memcmp(set, dec.best_set[t], sizeof(int) * (size_t)weight)))
        found |= LBO_CL_TIE;
      if (weight == 2 && t < 0 && set[1] < dec.region_np) {
        int t0 = dec.np_cluster[set[0]], t1 = dec.np_cluster[set[1]];
        found |= LBO_CL_CROSS_PAIR;
        if (cost < dec.best_cost[t0] && cost < dec.best_cost[t1]) found |= LBO_CL_CROSS_BELOW;
      }
    }
  *situations = found;
  return result.status;
}

int lbo_model_probe_position(int column)
{
  return column >= 0 && column < probe_n ? probe_pos[column] : -1;
}

int lbo_model_probe_merge(int group, int *cost_delta, int *improved_mask)
{
  *cost_delta = 0;
  *improved_mask = 0;
  if (group < 0 || group >= probe_groups) return -1;
  *cost_delta = probe_delta[group];
  *improved_mask = probe_improved[group];
  return probe_comb[group];
}

#endif
