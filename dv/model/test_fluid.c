/* ============================================================================
 * test_fluid.c : self-test of the fluid fair-share checker
 * ============================================================================
 */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fluid_check.h"

static int failures;

#define EXPECT(cond, ...)                  \
  do {                                     \
    if (!(cond)) {                         \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                 \
      printf("\n");                        \
      failures++;                          \
    }                                      \
  } while (0)

static int near(double a, double b) { return fabs(a - b) < 1e-6; }

/* ----------------------------------------------------------------------------
 * Random numbers on fixed seeds
 * ----------------------------------------------------------------------------
 */
static uint64_t rng_state;

static uint64_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static uint32_t rng_range(uint32_t low, uint32_t high) {
  return low + (uint32_t)(rng_next() % (uint64_t)(high - low + 1));
}

/* ----------------------------------------------------------------------------
 * Traffic source shared by the conforming schedulers
 * ----------------------------------------------------------------------------
 * Each flow sends bursts of frames and then idles for a number of grants of
 * its tenant. Every frame of a burst is reported to the checker when the
 * burst arrives. A flow with burst_max 0 never empties and is marked as an
 * unbounded backlog.
 */
#define MAX_FLOWS 2048

typedef struct {
  uint32_t tenant;
  uint32_t weight;
  uint32_t len_min;
  uint32_t len_max;
  uint32_t burst_max;
  uint32_t idle_max;
  uint32_t start_after;

  int      backlogged;
  uint32_t queued;
  uint32_t frames[64];
  uint32_t head;
  uint32_t head_len;
  uint32_t idle_left;

  /* WF2Q+ state */
  long double start;
  long double finish;

  /* GPS view used by the GPS-following scheduler */
  long double arrived;
  long double fluid;
  long double actual;
} source_t;

typedef struct {
  const char *name;
  uint32_t    flows;
  uint32_t    tenants;
  uint32_t    grants;
  int         gps_following;
  source_t    src[MAX_FLOWS];
  long double vtime[64];
  long double sigma[64];
  uint64_t    tenant_grants[64];
} scenario_t;

static void source_arrive(fluid_check_t *fc, scenario_t *sc, uint32_t id) {
  source_t *s = &sc->src[id];

  s->backlogged = 1;
  s->head = 0;
  if (s->burst_max) {
    s->queued = rng_range(1, s->burst_max);
    for (uint32_t k = 0; k < s->queued; k++) {
      s->frames[k] = rng_range(s->len_min, s->len_max);
      s->arrived += s->frames[k];
      fluid_arrive(fc, id, s->frames[k]);
    }
    s->head_len = s->frames[0];
  } else {
    s->queued = UINT32_MAX;
    s->arrived = INFINITY;
    s->head_len = rng_range(s->len_min, s->len_max);
    fluid_backlog(fc, id, 1);
  }
  s->start = s->finish > sc->vtime[s->tenant] ? s->finish : sc->vtime[s->tenant];
  s->finish = s->start + (long double)s->head_len / s->weight;
}

/* GPS with arrivals over one grant of the tenant, in long double */
static void gps_share(scenario_t *sc, uint32_t tenant, long double len) {
  long double remaining = len;

  for (;;) {
    long double weight_sum = 0;
    long double first_dry = INFINITY;

    for (uint32_t i = 0; i < sc->flows; i++) {
      source_t *s = &sc->src[i];

      if (s->tenant != tenant || s->fluid >= s->arrived) continue;
      weight_sum += s->weight;
      if ((s->arrived - s->fluid) / s->weight < first_dry)
        first_dry = (s->arrived - s->fluid) / s->weight;
    }
    if (weight_sum == 0) return;
    if (first_dry * weight_sum >= remaining) {
      for (uint32_t i = 0; i < sc->flows; i++) {
        source_t *s = &sc->src[i];

        if (s->tenant == tenant && s->fluid < s->arrived)
          s->fluid += remaining * s->weight / weight_sum;
      }
      return;
    }
    for (uint32_t i = 0; i < sc->flows; i++) {
      source_t *s = &sc->src[i];

      if (s->tenant != tenant || s->fluid >= s->arrived) continue;
      if ((s->arrived - s->fluid) / s->weight <= first_dry)
        s->fluid = s->arrived;
      else
        s->fluid += first_dry * s->weight;
    }
    remaining -= first_dry * weight_sum;
  }
}

/* Picks the flow to grant in one tenant, or -1 when it has none backlogged */
static int32_t pick_wf2q(scenario_t *sc, uint32_t tenant) {
  long double min_start = INFINITY;
  int32_t     best = -1;

  for (uint32_t i = 0; i < sc->flows; i++)
    if (sc->src[i].tenant == tenant && sc->src[i].backlogged && sc->src[i].start < min_start)
      min_start = sc->src[i].start;
  if (best == -1 && min_start == INFINITY) return -1;

  /* Clamp, then smallest finish among eligible, ties to the lower id */
  if (sc->vtime[tenant] < min_start) sc->vtime[tenant] = min_start;
  for (uint32_t i = 0; i < sc->flows; i++) {
    source_t *s = &sc->src[i];

    if (s->tenant != tenant || !s->backlogged || s->start > sc->vtime[tenant]) continue;
    if (best < 0 || s->finish < sc->src[best].finish) best = (int32_t)i;
  }
  return best;
}

static int32_t pick_gps(scenario_t *sc, uint32_t tenant) {
  int32_t     best = -1;
  int         best_eligible = 0;
  long double best_finish = 0;

  /* Eligible once the fluid has started the head frame, then earliest
   * fluid finish. With nothing eligible the earliest finish is taken. */
  for (uint32_t i = 0; i < sc->flows; i++) {
    source_t   *s = &sc->src[i];
    long double finish;
    int         eligible;

    if (s->tenant != tenant || !s->backlogged) continue;
    eligible = s->fluid + 1e-6L >= s->actual;
    finish = (s->actual + s->head_len - s->fluid) / s->weight;
    if (best < 0 || (eligible && !best_eligible) ||
        (eligible == best_eligible && finish < best_finish)) {
      best = (int32_t)i;
      best_eligible = eligible;
      best_finish = finish;
    }
  }
  return best;
}

/* With checked clear the run is a measurement only: the lags are printed and
 * violations are not failures. */
static void run_conforming(scenario_t *sc, int checked) {
  fluid_check_t *fc = fluid_create(sc->flows, sc->tenants);
  uint64_t       total = 0;

  for (uint32_t t = 0; t < sc->tenants; t++) {
    long double weight_sum = 0;

    for (uint32_t i = 0; i < sc->flows; i++)
      if (sc->src[i].tenant == t) weight_sum += sc->src[i].weight;
    sc->vtime[t] = 0;
    sc->sigma[t] = weight_sum > 0 ? 1.0L / weight_sum : 0;
    sc->tenant_grants[t] = 0;
  }
  for (uint32_t i = 0; i < sc->flows; i++) {
    fluid_set_flow(fc, i, sc->src[i].tenant, sc->src[i].weight);
    if (sc->src[i].start_after == 0) source_arrive(fc, sc, i);
  }

  while (total < sc->grants) {
    uint32_t  tenant = rng_range(0, sc->tenants - 1);
    int32_t   pick;
    source_t *g;
    uint32_t  len;

    /* Flows that come back or join late */
    for (uint32_t i = 0; i < sc->flows; i++) {
      source_t *s = &sc->src[i];

      if (s->backlogged || s->tenant != tenant) continue;
      if (s->start_after) {
        if (sc->tenant_grants[tenant] >= s->start_after) {
          s->start_after = 0;
          source_arrive(fc, sc, i);
        }
      } else if (s->idle_left == 0) {
        source_arrive(fc, sc, i);
      } else {
        s->idle_left--;
      }
    }

    pick = sc->gps_following ? pick_gps(sc, tenant) : pick_wf2q(sc, tenant);
    if (pick < 0) continue;
    g = &sc->src[pick];
    len = g->head_len;

    /* Checker first, then the scheduler's own bookkeeping */
    if (fluid_grant(fc, (uint32_t)pick, len) == FLUID_ERR_STATE) failures++;
    gps_share(sc, tenant, len);
    g->actual += len;
    sc->vtime[tenant] += len * sc->sigma[tenant];
    sc->tenant_grants[tenant]++;
    total++;

    if (!g->burst_max || --g->queued) {
      g->head_len = g->burst_max ? g->frames[++g->head] : rng_range(g->len_min, g->len_max);
      g->start = g->finish;
      g->finish = g->start + (long double)g->head_len / g->weight;
    } else {
      g->backlogged = 0;
      g->idle_left = g->idle_max ? rng_range(0, g->idle_max) : 0;
    }
  }

  {
    uint32_t worst_behind_flow = 0;
    uint32_t worst_ahead_flow = 0;
    double   worst_behind = 0;
    double   worst_ahead = 0;

    for (uint32_t i = 0; i < sc->flows; i++) {
      fluid_flow_stats_t st;

      fluid_flow_stats(fc, i, &st);
      if (st.worst_behind > worst_behind) {
        worst_behind = st.worst_behind;
        worst_behind_flow = i;
      }
      if (st.worst_ahead > worst_ahead) {
        worst_ahead = st.worst_ahead;
        worst_ahead_flow = i;
      }
    }
    printf("%-28s %s %7llu grants  behind %8.1f (flow %4u)  ahead %8.1f (flow %4u)  %s\n",
           sc->name, sc->gps_following ? "gps  " : "wf2q+",
           (unsigned long long)fluid_grant_count(fc), worst_behind, worst_behind_flow,
           worst_ahead, worst_ahead_flow, checked ? "checked" : "measured only");
  }
  if (!checked) {
    fluid_destroy(fc);
    return;
  }
  EXPECT(fluid_violation_count(fc) == 0, "%s: %llu violations on a conforming stream",
         sc->name, (unsigned long long)fluid_violation_count(fc));
  EXPECT(fluid_error_count(fc) == 0, "%s: %llu call errors", sc->name,
         (unsigned long long)fluid_error_count(fc));
  if (fluid_violation_count(fc)) fluid_report(fc, stdout, 4);
  fluid_destroy(fc);
}

/* ----------------------------------------------------------------------------
 * Conforming scenarios
 * ----------------------------------------------------------------------------
 */
static scenario_t scenario;

static void add_flow(scenario_t *sc, uint32_t tenant, uint32_t weight, uint32_t len_min,
                     uint32_t len_max, uint32_t burst_max, uint32_t idle_max) {
  source_t *s = &sc->src[sc->flows++];

  memset(s, 0, sizeof(*s));
  s->tenant = tenant;
  s->weight = weight;
  s->len_min = len_min;
  s->len_max = len_max;
  s->burst_max = burst_max;
  s->idle_max = idle_max;
}

static void conforming(void) {
  static const uint32_t weights[] = {1, 2, 3, 4, 6, 12, 1, 1};
  scenario_t           *sc = &scenario;

  /* Eight weighted flows, always backlogged */
  for (int gps = 0; gps < 2; gps++) {
    memset(sc, 0, sizeof(*sc));
    rng_state = 0x1234567u;
    sc->name = "weighted, backlogged";
    sc->tenants = 1;
    sc->grants = 20000;
    sc->gps_following = gps;
    for (uint32_t i = 0; i < 8; i++) add_flow(sc, 0, weights[i], 64, 9216, 0, 0);
    run_conforming(sc, 1);
  }

  /* 1,024 equal flows and one late joiner */
  for (int gps = 0; gps < 2; gps++) {
    memset(sc, 0, sizeof(*sc));
    rng_state = 0xabcdefu;
    sc->name = "1,024 equal, late joiner";
    sc->tenants = 1;
    sc->grants = 30000;
    sc->gps_following = gps;
    for (uint32_t i = 0; i < 1024; i++) add_flow(sc, 0, 1, 64, 9216, 0, 0);
    add_flow(sc, 0, 1, 64, 9216, 0, 0);
    sc->src[1024].start_after = 12000;
    run_conforming(sc, 1);
  }

  /* The tenant-level WF2Q+ of the specification keeps a flow's finish tag
   * across short idle gaps and lets V_t trail the GPS virtual time, so with
   * bursty flows it can stray past one frame from the fluid. Those runs are
   * measured only. The GPS-following scheduler must stay within the bound. */
  for (int gps = 0; gps < 2; gps++) {
    /* Four tenants of 64 flows with bursts and idle gaps */
    memset(sc, 0, sizeof(*sc));
    rng_state = 0x9e3779b97f4a7c15u;
    sc->name = "bursts, four tenants";
    sc->tenants = 4;
    sc->grants = 40000;
    sc->gps_following = gps;
    for (uint32_t i = 0; i < 256; i++)
      add_flow(sc, i % 4, rng_range(1, 16), 64, rng_range(64, 9216), rng_range(1, 20),
               rng_range(0, 200));
    run_conforming(sc, gps);

    /* Small and jumbo frames side by side, short bursts */
    memset(sc, 0, sizeof(*sc));
    rng_state = 0x5151u;
    sc->name = "64-byte against 9,216-byte";
    sc->tenants = 1;
    sc->grants = 20000;
    sc->gps_following = gps;
    for (uint32_t i = 0; i < 16; i++)
      add_flow(sc, 0, i < 2 ? 8 : 1, i % 2 ? 9216 : 64, i % 2 ? 9216 : 64, 3, 2);
    run_conforming(sc, gps);

    /* Single frames, each flow back soon after it empties */
    memset(sc, 0, sizeof(*sc));
    rng_state = 0x77u;
    sc->name = "single frames";
    sc->tenants = 2;
    sc->grants = 30000;
    sc->gps_following = gps;
    for (uint32_t i = 0; i < 64; i++) add_flow(sc, i % 2, rng_range(1, 8), 64, 9216, 1, 3);
    run_conforming(sc, gps);
  }
}

/* ----------------------------------------------------------------------------
 * Violating streams with known amounts
 * ----------------------------------------------------------------------------
 */
static void starved_flow(void) {
  fluid_check_t    *fc = fluid_create(3, 1);
  fluid_violation_t v;
  fluid_flow_stats_t st;

  /* A, B and C of equal weight, B never served. B's lag after n grants of 64
   * bytes is 64n/3, which first exceeds 9,216 at n = 433 (9,237.333). */
  for (uint32_t i = 0; i < 3; i++) {
    fluid_set_flow(fc, i, 0, 1);
    fluid_backlog(fc, i, 1);
  }
  for (uint32_t n = 1; n <= 600; n++) {
    int rc = fluid_grant(fc, n % 2 ? 0 : 2, 64);

    EXPECT((rc == FLUID_VIOLATION) == (n >= 433), "starved: grant %u returned %d", n, rc);
  }
  EXPECT(fluid_first_violation(fc, &v), "starved: no violation reported");
  EXPECT(v.grant == 433 && v.flow == 1 && !v.ahead, "starved: first violation grant %llu flow %u",
         (unsigned long long)v.grant, v.flow);
  EXPECT(near(v.lag, 27712.0 / 3) && near(v.excess, 27712.0 / 3 - 9216),
         "starved: lag %.6f excess %.6f", v.lag, v.excess);
  fluid_flow_stats(fc, 1, &st);
  EXPECT(near(st.worst_behind, 12800.0) && st.violations == 168,
         "starved: worst behind %.6f, %llu violations", st.worst_behind,
         (unsigned long long)st.violations);
  fluid_flow_stats(fc, 0, &st);
  EXPECT(st.violations == 0, "starved: flow A flagged %llu times",
         (unsigned long long)st.violations);
  fluid_destroy(fc);
}

static void served_early(void) {
  fluid_check_t    *fc = fluid_create(10, 1);
  fluid_violation_t v;

  /* Ten equal flows, flow 0 takes two jumbo frames in a row: ahead by
   * 18,432 - 1,843.2 = 16,588.8 bytes */
  for (uint32_t i = 0; i < 10; i++) {
    fluid_set_flow(fc, i, 0, 5);
    fluid_backlog(fc, i, 1);
  }
  EXPECT(fluid_grant(fc, 0, 9216) == FLUID_OK, "early: first jumbo flagged");
  EXPECT(fluid_grant(fc, 0, 9216) == FLUID_VIOLATION, "early: second jumbo passed");
  EXPECT(fluid_first_violation(fc, &v) && v.grant == 2 && v.flow == 0 && v.ahead,
         "early: wrong first violation");
  EXPECT(near(v.lag, -16588.8) && near(v.excess, 7372.8), "early: lag %.6f excess %.6f", v.lag,
         v.excess);
  EXPECT(fluid_violation_count(fc) == 1, "early: %llu violations",
         (unsigned long long)fluid_violation_count(fc));
  fluid_destroy(fc);
}

static void wrong_weights(void) {
  fluid_check_t     *fc = fluid_create(2, 1);
  fluid_flow_stats_t st;

  /* Weights 1 and 2 served 1,024 bytes each in turn. After grant 2k - 1
   * the heavier flow owes 1,024 (k + 1) / 3 bytes, over the bound from
   * k = 27 (grant 53), and after grant 2k it owes 1,024 k / 3, exactly the
   * bound at grant 54. Grant 65 gives k = 33, 11,605.333 bytes. */
  fluid_set_flow(fc, 0, 0, 1);
  fluid_set_flow(fc, 1, 0, 2);
  fluid_backlog(fc, 0, 1);
  fluid_backlog(fc, 1, 1);
  for (uint32_t n = 1; n <= 66; n++) {
    int rc = fluid_grant(fc, n % 2 ? 0 : 1, 1024);

    int expected = n % 2 ? n >= 53 : n >= 56;

    EXPECT((rc == FLUID_VIOLATION) == expected, "weights: grant %u returned %d", n, rc);
  }
  fluid_flow_stats(fc, 1, &st);
  EXPECT(near(st.worst_behind, 1024.0 * 34 / 3), "weights: worst behind %.6f",
         st.worst_behind);
  fluid_destroy(fc);
}

static void at_the_bound(void) {
  fluid_check_t    *fc = fluid_create(2, 1);
  fluid_violation_t v;

  /* Two equal flows: A ahead by exactly 9,216 passes, 64 more bytes fail */
  fluid_set_flow(fc, 0, 0, 3);
  fluid_set_flow(fc, 1, 0, 3);
  fluid_backlog(fc, 0, 1);
  fluid_backlog(fc, 1, 1);
  EXPECT(fluid_grant(fc, 0, 9216) == FLUID_OK, "bound: grant 1");
  EXPECT(fluid_grant(fc, 0, 9216) == FLUID_OK, "bound: grant 2 at the bound");
  EXPECT(near(fluid_lag(fc, 0), -9216.0) && near(fluid_lag(fc, 1), 9216.0),
         "bound: lags %.6f %.6f", fluid_lag(fc, 0), fluid_lag(fc, 1));
  EXPECT(fluid_grant(fc, 0, 64) == FLUID_VIOLATION, "bound: 64 more bytes passed");
  EXPECT(fluid_first_violation(fc, &v) && near(v.excess, 32.0), "bound: excess %.6f", v.excess);
  fluid_destroy(fc);
}

static void drain_and_return(void) {
  fluid_check_t *fc = fluid_create(2, 1);

  /* A's one jumbo frame is granted first, so A empties 4,608 ahead and stays
   * in the fluid. A frame that arrives now keeps that lead. */
  fluid_set_flow(fc, 0, 0, 1);
  fluid_set_flow(fc, 1, 0, 1);
  fluid_arrive(fc, 0, 9216);
  fluid_backlog(fc, 1, 1);
  fluid_grant(fc, 0, 9216);
  fluid_arrive(fc, 0, 9216);
  EXPECT(near(fluid_lag(fc, 0), -4608.0) && near(fluid_lag(fc, 1), 4608.0),
         "drain: lags %.6f %.6f", fluid_lag(fc, 0), fluid_lag(fc, 1));
  EXPECT(fluid_grant(fc, 0, 9216) == FLUID_OK, "drain: grant at the bound");
  EXPECT(near(fluid_lag(fc, 0), -9216.0), "drain: A lag %.6f", fluid_lag(fc, 0));
  fluid_destroy(fc);

  /* A empties 4,608 ahead and B's jumbo frame lets the fluid catch up
   * exactly, so A's next frame starts a new period level with its share */
  fc = fluid_create(2, 1);
  fluid_set_flow(fc, 0, 0, 1);
  fluid_set_flow(fc, 1, 0, 1);
  fluid_arrive(fc, 0, 9216);
  fluid_backlog(fc, 1, 1);
  fluid_grant(fc, 0, 9216);
  fluid_grant(fc, 1, 9216);
  EXPECT(near(fluid_lag(fc, 1), 0.0), "drain: B lag %.6f", fluid_lag(fc, 1));
  fluid_arrive(fc, 0, 9216);
  EXPECT(near(fluid_lag(fc, 0), 0.0), "drain: A lag %.6f after return", fluid_lag(fc, 0));
  EXPECT(fluid_grant(fc, 0, 9216) == FLUID_OK && near(fluid_lag(fc, 0), -4608.0),
         "drain: A lag %.6f in the new period", fluid_lag(fc, 0));
  fluid_destroy(fc);

  /* A holds one 64-byte frame while B sends a jumbo frame: the fluid serves
   * A's 64 bytes in the first 128 bytes and gives B the remaining 9,088 */
  fc = fluid_create(2, 1);
  fluid_set_flow(fc, 0, 0, 1);
  fluid_set_flow(fc, 1, 0, 1);
  fluid_arrive(fc, 0, 64);
  fluid_arrive(fc, 1, 9216);
  fluid_arrive(fc, 1, 9216);
  fluid_grant(fc, 1, 9216);
  EXPECT(near(fluid_lag(fc, 0), 64.0) && near(fluid_lag(fc, 1), -64.0),
         "drain: small-frame lags %.6f %.6f", fluid_lag(fc, 0), fluid_lag(fc, 1));
  fluid_grant(fc, 0, 64);
  EXPECT(near(fluid_lag(fc, 0), 0.0) && near(fluid_lag(fc, 1), 0.0),
         "drain: small-frame lags %.6f %.6f after A", fluid_lag(fc, 0), fluid_lag(fc, 1));
  EXPECT(fluid_violation_count(fc) == 0 && fluid_error_count(fc) == 0, "drain: flagged");
  fluid_destroy(fc);
}

static void bad_calls(void) {
  fluid_check_t *fc = fluid_create(4, 2);

  fluid_set_flow(fc, 0, 0, 1);
  fluid_set_flow(fc, 1, 1, 1);
  EXPECT(fluid_grant(fc, 0, 64) == FLUID_ERR_STATE, "calls: grant to an idle flow");
  fluid_arrive(fc, 1, 64);
  EXPECT(fluid_grant(fc, 1, 128) == FLUID_ERR_STATE, "calls: grant beyond the backlog");
  EXPECT(fluid_grant(fc, 3, 64) == FLUID_ERR_STATE, "calls: grant to an unset flow");
  EXPECT(fluid_set_flow(fc, 2, 2, 1) == FLUID_ERR_ARG, "calls: tenant out of range");
  EXPECT(fluid_set_flow(fc, 2, 0, 0) == FLUID_ERR_ARG, "calls: zero weight");
  fluid_backlog(fc, 0, 1);
  EXPECT(fluid_grant(fc, 0, 9217) == FLUID_ERR_ARG, "calls: frame over 9,216");
  EXPECT(fluid_error_count(fc) == 6, "calls: %llu errors",
         (unsigned long long)fluid_error_count(fc));

  /* Inverse weights 1.0 and 0.5 in Q16.16 share 1:2 */
  fluid_set_flow_inverse(fc, 0, 0, 0x10000);
  fluid_set_flow_inverse(fc, 2, 0, 0x8000);
  fluid_backlog(fc, 2, 1);
  fluid_grant(fc, 0, 3000);
  EXPECT(near(fluid_lag(fc, 0), -2000.0) && near(fluid_lag(fc, 2), 2000.0),
         "calls: inverse-weight lags %.6f %.6f", fluid_lag(fc, 0), fluid_lag(fc, 2));
  fluid_destroy(fc);
}

static void dpi_calls(void) {
  EXPECT(nmt_fluid_final(0) != 0, "dpi: final before init passed");
  EXPECT(nmt_fluid_init(4, 2) == 0, "dpi: init");
  nmt_fluid_flow_weight(0, 0, 1);
  nmt_fluid_flow_weight(1, 0, 1);
  nmt_fluid_flow(2, 1, 0x10000);
  nmt_fluid_backlog(0, 1);
  nmt_fluid_backlog(1, 1);
  nmt_fluid_backlog(2, 1);
  nmt_fluid_grant(0, 9216);
  nmt_fluid_grant(1, 9216);
  nmt_fluid_grant(2, 9216);
  EXPECT(nmt_fluid_final(0) == 0, "dpi: conforming run failed");

  /* Three jumbo frames in a row put both flows of tenant 0 past the bound */
  nmt_fluid_grant(0, 9216);
  nmt_fluid_grant(0, 9216);
  nmt_fluid_grant(0, 9216);
  EXPECT(nmt_fluid_violations() == 2, "dpi: %llu violations",
         (unsigned long long)nmt_fluid_violations());
  EXPECT(nmt_fluid_final(2) == FLUID_VIOLATION, "dpi: violating run passed");
}

int main(void) {
  conforming();
  starved_flow();
  served_early();
  wrong_weights();
  at_the_bound();
  drain_and_return();
  bad_calls();
  dpi_calls();

  if (failures) {
    printf("test-model-fluid: FAIL (%d)\n", failures);
    return 1;
  }
  printf("test-model-fluid: PASS\n");
  return 0;
}
