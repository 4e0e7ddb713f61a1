/* ============================================================================
 * test_bucket.c : self-test of the token-bucket and pacing checker
 * ============================================================================
 */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bucket_check.h"

typedef __int128 s128;
typedef unsigned __int128 u128;

static int failures;

#define EXPECT(cond, ...)                         \
  do {                                            \
    if (!(cond)) {                                \
      printf("FAIL %s:%d: ", __FILE__, __LINE__); \
      printf(__VA_ARGS__);                        \
      printf("\n");                               \
      failures++;                                 \
    }                                             \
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
 * Time base
 * ----------------------------------------------------------------------------
 * Cycle n has time n x 154,202 / 2^16 ns (2.352936 ns a cycle), and slots
 * start on even cycles.
 */
#define TIME_INC 154202u

static uint64_t time16(uint64_t cycle) { return cycle * TIME_INC; }

static uint64_t time_ns(uint64_t cycle) { return time16(cycle) >> 16; }

/* First even cycle whose whole ns is at least ns */
static uint64_t slot_at(uint64_t ns) {
  uint64_t cycle = (uint64_t)(((u128)ns << 16) + TIME_INC - 1) / TIME_INC;

  while (time_ns(cycle) < ns) cycle++;
  return cycle + (cycle & 1);
}

/* ----------------------------------------------------------------------------
 * Tenant bucket as specified
 * ----------------------------------------------------------------------------
 * Tokens are SQ26.26, filled by rate x elapsed time truncated and capped at
 * the burst. A grant is made only with tokens not negative. A tenant left
 * negative waits until now + deficit x inverse rate, rounded up, and its
 * decision follows some cycles after it is due.
 */
typedef struct {
  uint32_t rate;
  uint32_t inv_rate;
  uint32_t burst;
  s128     tokens;
  uint64_t fill_time16;
} tenant_bucket_t;

static uint32_t inverse_of(uint32_t rate) {
  return (uint32_t)(((u128)1 << 48) / rate);
}

static void bucket_fill(tenant_bucket_t *tb, uint64_t now16) {
  uint64_t elapsed = now16 - tb->fill_time16;

  if (elapsed > (UINT64_C(1) << 50)) elapsed = UINT64_C(1) << 50;
  tb->tokens += ((s128)tb->rate * elapsed) >> 16;
  if (tb->tokens > ((s128)tb->burst << 26)) tb->tokens = (s128)tb->burst << 26;
  tb->fill_time16 = now16;
}

typedef struct {
  const char *name;
  uint32_t    rate;      /* programmed in the checker */
  uint32_t    send_rate; /* used by the generator */
  uint32_t    burst;
  uint32_t    len_min;
  uint32_t    len_max;
  uint64_t    window_bytes;
} shaped_run_t;

/* Returns the rate-check code and sets the measured error */
static int run_tenant(bucket_check_t *bc, const shaped_run_t *run, double *ppm) {
  tenant_bucket_t tb = {run->send_rate, inverse_of(run->send_rate), run->burst, 0, 0};
  uint64_t        cycle = 2;
  uint64_t        window = 0;
  int             marked = 0;

  tb.tokens = (s128)run->burst << 26;
  bucket_set_tenant(bc, 0, 0, run->rate, run->burst);
  bucket_add_flow(bc, 0, 0, 0);
  bucket_backlog(bc, 0, 1, 0, 0);

  while (window < run->window_bytes) {
    uint64_t now16 = time16(cycle);
    uint32_t len;

    /* Still negative: back to the release list */
    bucket_fill(&tb, now16);
    if (tb.tokens < 0) {
      u128     deficit = (u128)(-tb.tokens) * tb.inv_rate;
      u128     release = ((u128)now16 << 6) + ((deficit + (((u128)1 << 26) - 1)) >> 26);
      uint64_t due = (uint64_t)((release + (((u128)1 << 22) - 1)) >> 22);
      uint64_t next = slot_at(due) + 12 + 2 * rng_range(0, 6);

      cycle = next > cycle ? next : cycle + 2;
      continue;
    }

    len = rng_range(run->len_min, run->len_max);
    bucket_grant(bc, 0, 0, len, time_ns(cycle));
    if (marked) window += len;
    tb.tokens -= (s128)len << 26;
    cycle += 2 + 2 * (rng_range(0, 7) == 0);

    /* The window opens once the first burst is spent */
    if (!marked && tb.tokens < 0) {
      bucket_rate_mark(bc, BUCKET_TENANT, 0);
      marked = 1;
    }
  }
  return bucket_rate_check(bc, BUCKET_TENANT, 0, 1000, ppm);
}

static void tenant_conforming(void) {
  static const shaped_run_t runs[] = {
      {"10 Mb/s", 83886, 83886, 20000, 64, 9216, 25000000},
      {"8 Gb/s", 1u << 26, 1u << 26, 9216, 64, 9216, 25000000},
      {"400 Gb/s", 3355443200u, 3355443200u, 100000, 64, 9216, 25000000},
      {"400 Gb/s, 512 to 1,024", 3355443200u, 3355443200u, 4096, 512, 1024, 25000000},
  };

  for (unsigned i = 0; i < sizeof(runs) / sizeof(runs[0]); i++) {
    bucket_check_t      *bc = bucket_create(1, 1);
    bucket_meter_stats_t st;
    double               ppm = 0;
    int                  rc;

    rng_state = 0x2545f4914f6cdd1du + i;
    rc = run_tenant(bc, &runs[i], &ppm);
    bucket_meter_stats(bc, BUCKET_TENANT, 0, &st);
    printf("tenant %-22s %6llu grants  worst %+10.1f bytes  long-run %+8.1f ppm\n",
           runs[i].name, (unsigned long long)st.grants, st.worst, ppm);
    EXPECT(rc == BUCKET_OK, "tenant %s: rate check returned %d", runs[i].name, rc);
    EXPECT(bucket_violation_count(bc) == 0 && bucket_error_count(bc) == 0,
           "tenant %s: %llu violations, %llu errors", runs[i].name,
           (unsigned long long)bucket_violation_count(bc),
           (unsigned long long)bucket_error_count(bc));
    if (bucket_violation_count(bc)) bucket_report(bc, stdout);
    bucket_destroy(bc);
  }
}

static void tenant_fast(void) {
  /* Bucket run 0.2% above the programmed 8 Gb/s */
  shaped_run_t        run = {"0.2% high", 1u << 26, (uint32_t)((1u << 26) * 1.002), 9216,
                             64, 9216, 40000000};
  bucket_check_t     *bc = bucket_create(1, 1);
  bucket_violation_t  v;
  double              ppm = 0;
  int                 rc;

  rng_state = 0x4242u;
  rc = run_tenant(bc, &run, &ppm);
  printf("tenant %-22s long-run %+8.1f ppm\n", run.name, ppm);
  EXPECT(rc == BUCKET_VIOLATION && ppm > 1500 && ppm < 2500,
         "fast tenant: rate check %d at %+.1f ppm", rc, ppm);
  EXPECT(bucket_first_violation(bc, &v) && v.kind == BUCKET_SHAPE && v.meter == BUCKET_TENANT &&
             v.id == 0 && v.excess > 0,
         "fast tenant: interval bound not broken");
  bucket_destroy(bc);
}

static void tenant_burst(void) {
  bucket_check_t      *bc = bucket_create(2, 2);
  bucket_violation_t   v;
  bucket_meter_stats_t st;

  /* 1 byte per ns, burst 10,000: three jumbo frames in 10 ns send 27,648
   * bytes against 11 + 10,000 + 9,216 = 19,227, so 8,421 over */
  bucket_set_tenant(bc, 1, 3, 1u << 26, 10000);
  bucket_add_flow(bc, 1, 1, 0);
  bucket_backlog(bc, 1, 1, 0, 0);
  EXPECT(bucket_grant(bc, 1, 3, 9216, 0) == BUCKET_OK, "burst: grant 1");
  EXPECT(bucket_grant(bc, 1, 3, 9216, 5) == BUCKET_OK, "burst: grant 2");
  EXPECT(bucket_grant(bc, 1, 3, 9216, 10) == BUCKET_VIOLATION, "burst: grant 3 passed");
  EXPECT(bucket_first_violation(bc, &v), "burst: nothing reported");
  EXPECT(v.kind == BUCKET_SHAPE && v.meter == BUCKET_TENANT && v.id == 1 && v.grant == 3 &&
             v.start == 0 && v.end == 10 && v.bytes == 27648 && near(v.excess, 8421.0),
         "burst: tenant %u grant %llu [%llu, %llu] %llu bytes %.3f over", v.id,
         (unsigned long long)v.grant, (unsigned long long)v.start, (unsigned long long)v.end,
         (unsigned long long)v.bytes, v.excess);

  /* Two jumbo frames in one ns after a quiet gap stay within 19,217 bytes */
  bucket_grant(bc, 1, 3, 9216, 100000);
  bucket_grant(bc, 1, 3, 9216, 100000);
  bucket_meter_stats(bc, BUCKET_TENANT, 1, &st);
  EXPECT(st.violations == 1, "burst: %llu violations after the quiet gap",
         (unsigned long long)st.violations);
  bucket_destroy(bc);
}

/* ----------------------------------------------------------------------------
 * Class bucket as specified
 * ----------------------------------------------------------------------------
 * Tokens gain rate x increment each cycle, truncated, and are capped at the
 * burst. A decision may be issued while the tokens are not negative, and its
 * charge lands N_VIS = 24 cycles later.
 */
static void class_run(uint32_t rate, uint32_t send_rate, uint32_t burst, uint32_t frames,
                      uint64_t cycles, int expect_pass) {
  bucket_check_t      *bc = bucket_create(4, 2);
  bucket_meter_stats_t st;
  s128                 tokens = (s128)burst << 26;
  s128                 burst_q = (s128)burst << 26;
  s128                 landing[32] = {0};
  double               ppm = 0;
  int                  rc;
  int                  marked = 0;

  rng_state = 0xc1a55u + send_rate;
  bucket_set_class(bc, 5, rate, burst, frames);
  for (uint32_t f = 0; f < 4; f++) {
    bucket_set_tenant(bc, f % 2, 5, 0, 0);
    bucket_add_flow(bc, f, f % 2, 0);
    bucket_backlog(bc, f, 1, 0, 0);
  }

  for (uint64_t cycle = 0; cycle < cycles; cycle++) {
    tokens += ((s128)send_rate * TIME_INC) >> 16;
    if (tokens > burst_q) tokens = burst_q;
    tokens -= landing[cycle % 32];
    landing[cycle % 32] = 0;

    if ((cycle & 1) || tokens < 0 || rng_range(0, 3) == 0) continue;
    {
      uint32_t len = rng_range(64, 9216);

      bucket_grant(bc, rng_range(0, 3), 5, len, time_ns(cycle));
      landing[(cycle + 24) % 32] += (s128)len << 26;
    }
    if (!marked && cycle > 200000) {
      bucket_rate_mark(bc, BUCKET_CLASS, 5);
      marked = 1;
    }
  }
  rc = bucket_rate_check(bc, BUCKET_CLASS, 5, 1000, &ppm);
  bucket_meter_stats(bc, BUCKET_CLASS, 5, &st);
  printf("class  rate %10u, sent at %10u  %6llu grants  worst %+10.1f bytes  long-run %+8.1f ppm\n",
         rate, send_rate, (unsigned long long)st.grants, st.worst, ppm);
  if (expect_pass) {
    EXPECT(rc == BUCKET_OK && bucket_violation_count(bc) == 0 && bucket_error_count(bc) == 0,
           "class: conforming run rc %d, %llu violations", rc,
           (unsigned long long)bucket_violation_count(bc));
  } else {
    EXPECT(rc == BUCKET_VIOLATION && ppm > 1500 && ppm < 2500, "class: fast run rc %d at %+.1f",
           rc, ppm);
  }
  bucket_destroy(bc);
}

static void class_burst(void) {
  bucket_check_t    *bc = bucket_create(1, 1);
  bucket_violation_t v;
  int                rc;

  /* 1 byte per ns, no burst, 12 frames of allowance: jumbo frames every 5 ns
   * break the bound at grant 13, 119,808 bytes against 61 + 110,592 */
  bucket_set_class(bc, 2, 1u << 26, 0, BUCKET_CLASS_FRAMES);
  bucket_set_tenant(bc, 0, 2, 0, 0);
  bucket_add_flow(bc, 0, 0, 0);
  bucket_backlog(bc, 0, 1, 0, 0);
  for (uint32_t n = 1; n <= 14; n++) {
    rc = bucket_grant(bc, 0, 2, 9216, 5 * (n - 1));
    EXPECT((rc == BUCKET_VIOLATION) == (n >= 13), "class burst: grant %u returned %d", n, rc);
  }
  EXPECT(bucket_first_violation(bc, &v) && v.meter == BUCKET_CLASS && v.id == 2 &&
             v.grant == 13 && v.bytes == 119808 && near(v.excess, 9155.0),
         "class burst: class %u grant %llu %llu bytes %.3f over", v.id,
         (unsigned long long)v.grant, (unsigned long long)v.bytes, v.excess);
  bucket_destroy(bc);
}

/* ----------------------------------------------------------------------------
 * Pacing
 * ----------------------------------------------------------------------------
 */
static void pacing_smooth(void) {
  bucket_check_t     *bc = bucket_create(8, 1);
  bucket_pace_stats_t st;
  u128                release[8] = {0};
  uint64_t            next[8] = {0};
  uint64_t            idle_until[8] = {0};
  int                 backlogged[8] = {0};
  uint32_t            inv_rate[8];

  /* Eight flows from 10 Mb/s to 400 Gb/s, granted 0 to 60 ns after their
   * release, with idle gaps that restart them at the current time */
  rng_state = 0x9ace;
  bucket_set_tenant(bc, 0, 0, 0, 0);
  for (uint32_t f = 0; f < 8; f++) {
    inv_rate[f] = f == 0 ? 3355443200u : f == 7 ? 83886u : rng_range(83886, 33554432);
    bucket_add_flow(bc, f, 0, inv_rate[f]);
  }
  for (uint64_t cycle = 0; cycle < 4000000; cycle += 2) {
    uint64_t now = time_ns(cycle);

    for (uint32_t f = 0; f < 8; f++) {
      if (!backlogged[f]) {
        if (now < idle_until[f]) continue;
        backlogged[f] = 1;
        bucket_backlog(bc, f, 1, now, (uint32_t)(time16(cycle) & 0xffff));
        if (((u128)time16(cycle) << 6) > release[f]) release[f] = (u128)time16(cycle) << 6;
        next[f] = (uint64_t)((release[f] + (((u128)1 << 22) - 1)) >> 22) + rng_range(0, 60);
      }
      if (now < next[f]) continue;
      {
        uint32_t len = rng_range(64, 9216);

        EXPECT(bucket_grant(bc, f, 0, len, now) == BUCKET_OK, "pacing: flow %u early at %llu", f,
               (unsigned long long)now);
        release[f] += (u128)len * inv_rate[f];
        next[f] = (uint64_t)((release[f] + (((u128)1 << 22) - 1)) >> 22) + rng_range(0, 60);
      }
      if (rng_range(0, 50) == 0) {
        backlogged[f] = 0;
        bucket_backlog(bc, f, 0, 0, 0);
        idle_until[f] = now + rng_range(0, 20000);
      }
    }
  }
  for (uint32_t f = 0; f < 8; f++) {
    bucket_pace_stats(bc, f, &st);
    EXPECT(st.grants > 0 && st.violations == 0, "pacing: flow %u %llu grants %llu violations", f,
           (unsigned long long)st.grants, (unsigned long long)st.violations);
  }
  bucket_pace_stats(bc, 7, &st);
  printf("pacing smooth: 400 Gb/s flow %llu grants, latest %llu ns after release\n",
         (unsigned long long)st.grants, (unsigned long long)st.worst_late);
  EXPECT(bucket_violation_count(bc) == 0 && bucket_error_count(bc) == 0, "pacing: flagged");
  bucket_destroy(bc);
}

static void pacing_fast(void) {
  bucket_check_t     *bc = bucket_create(1, 1);
  bucket_violation_t  v;
  bucket_pace_stats_t st;

  /* 1 ns per byte, 1,000-byte frames sent every 998 ns: grant k + 1 is 2k ns
   * early, first at grant 2 by 2 ns */
  bucket_set_tenant(bc, 0, 0, 0, 0);
  bucket_add_flow(bc, 0, 0, 1u << 22);
  bucket_backlog(bc, 0, 1, 1000, 0);
  for (uint32_t k = 0; k < 50; k++) {
    int rc = bucket_grant(bc, 0, 0, 1000, 1000 + 998 * (uint64_t)k);

    EXPECT((rc == BUCKET_VIOLATION) == (k >= 1), "pacing fast: grant %u returned %d", k + 1, rc);
  }
  EXPECT(bucket_first_violation(bc, &v) && v.kind == BUCKET_PACE && v.id == 0 && v.grant == 2 &&
             v.end == 1998 && near(v.excess, 2.0),
         "pacing fast: grant %llu at %llu, %.3f ns early", (unsigned long long)v.grant,
         (unsigned long long)v.end, v.excess);
  bucket_pace_stats(bc, 0, &st);
  EXPECT(near(st.worst_early, 98.0) && st.violations == 49, "pacing fast: worst %.3f, %llu",
         st.worst_early, (unsigned long long)st.violations);
  bucket_destroy(bc);
}

static void pacing_idle(void) {
  bucket_check_t    *bc = bucket_create(2, 1);
  bucket_violation_t v;

  /* 0.5 ns per byte. A frame of 8,000 bytes at 100 ns sets R to 4,100.
   * Idle and back at 10,000 ns restarts R there. Idle and back at 10,500,
   * before R = 14,000, keeps R, so a grant at 10,600 is 3,400 ns early. */
  bucket_set_tenant(bc, 0, 0, 0, 0);
  bucket_add_flow(bc, 1, 0, 1u << 21);
  bucket_backlog(bc, 1, 1, 100, 0);
  EXPECT(bucket_grant(bc, 1, 0, 8000, 100) == BUCKET_OK, "pacing idle: first grant");
  bucket_backlog(bc, 1, 0, 0, 0);
  bucket_backlog(bc, 1, 1, 10000, 0x8000);
  EXPECT(bucket_grant(bc, 1, 0, 8000, 10000) == BUCKET_VIOLATION,
         "pacing idle: grant half a ns before the new backlog passed");
  EXPECT(bucket_first_violation(bc, &v) && near(v.excess, 0.5), "pacing idle: %.3f early",
         v.excess);
  bucket_destroy(bc);

  bc = bucket_create(2, 1);
  bucket_set_tenant(bc, 0, 0, 0, 0);
  bucket_add_flow(bc, 1, 0, 1u << 21);
  bucket_backlog(bc, 1, 1, 100, 0);
  bucket_grant(bc, 1, 0, 8000, 100);
  bucket_backlog(bc, 1, 0, 0, 0);
  bucket_backlog(bc, 1, 1, 10000, 0);
  EXPECT(bucket_grant(bc, 1, 0, 8000, 10000) == BUCKET_OK, "pacing idle: restart at 10,000");
  bucket_backlog(bc, 1, 0, 0, 0);
  bucket_backlog(bc, 1, 1, 10500, 0);
  EXPECT(bucket_grant(bc, 1, 0, 64, 10600) == BUCKET_VIOLATION, "pacing idle: credit banked");
  EXPECT(bucket_first_violation(bc, &v) && v.start == 14000 && near(v.excess, 3400.0),
         "pacing idle: release %llu, %.3f early", (unsigned long long)v.start, v.excess);
  bucket_destroy(bc);
}

/* ----------------------------------------------------------------------------
 * Checks that cannot decide
 * ----------------------------------------------------------------------------
 */
static void undecided(void) {
  bucket_check_t *bc = bucket_create(2, 2);
  double          ppm;

  bucket_set_tenant(bc, 0, 0, 1u << 26, 0);
  bucket_add_flow(bc, 0, 0, 0);
  EXPECT(bucket_rate_check(bc, BUCKET_TENANT, 0, 1000, &ppm) == BUCKET_ERR_STATE,
         "undecided: check without a window");

  /* Ten frames are far too few for 1,000 ppm */
  bucket_backlog(bc, 0, 1, 0, 0);
  bucket_rate_mark(bc, BUCKET_TENANT, 0);
  for (uint32_t k = 0; k < 10; k++) bucket_grant(bc, 0, 0, 1000, 1000 * (uint64_t)k);
  EXPECT(bucket_rate_check(bc, BUCKET_TENANT, 0, 1000, &ppm) == BUCKET_ERR_STATE,
         "undecided: short window decided");

  /* A gap without backlog breaks the window */
  bucket_rate_mark(bc, BUCKET_TENANT, 0);
  bucket_backlog(bc, 0, 0, 0, 0);
  bucket_backlog(bc, 0, 1, 20000, 0);
  for (uint64_t k = 0; k < 30000; k++) bucket_grant(bc, 0, 0, 1000, 20000 + 1000 * k);
  EXPECT(bucket_rate_check(bc, BUCKET_TENANT, 0, 1000, &ppm) == BUCKET_ERR_STATE,
         "undecided: window with an idle gap decided");
  bucket_rate_mark(bc, BUCKET_TENANT, 0);
  for (uint64_t k = 30000; k < 60000; k++) bucket_grant(bc, 0, 0, 1000, 20000 + 1000 * k);
  EXPECT(bucket_rate_check(bc, BUCKET_TENANT, 0, 1000, &ppm) == BUCKET_OK && near(ppm, 0.0),
         "undecided: clean window %+.3f ppm", ppm);

  EXPECT(bucket_grant(bc, 1, 0, 64, 0) == BUCKET_ERR_STATE, "undecided: grant to unknown flow");
  EXPECT(bucket_set_tenant(bc, 2, 0, 0, 0) == BUCKET_ERR_ARG, "undecided: tenant out of range");
  EXPECT(bucket_error_count(bc) == 5, "undecided: %llu errors",
         (unsigned long long)bucket_error_count(bc));
  bucket_destroy(bc);
}

static void dpi_calls(void) {
  EXPECT(nmt_bucket_final() != 0, "dpi: final before init passed");
  EXPECT(nmt_bucket_init(4, 2) == 0, "dpi: init");
  nmt_bucket_class(1, 1u << 26, 0, BUCKET_CLASS_FRAMES);
  nmt_bucket_tenant(1, 1, 1u << 26, 1000);
  nmt_bucket_add_flow(3, 1, 1u << 22);
  nmt_bucket_backlog(3, 1, 0, 0);
  nmt_bucket_grant(3, 1, 1000, 0);
  nmt_bucket_grant(3, 1, 1000, 1000);
  EXPECT(nmt_bucket_final() == 0, "dpi: conforming run failed");

  /* Unpaced, two jumbo frames 1 and 2 ns after the last grant: 19,432
   * bytes in [1,000, 1,002] against 3 + 1,000 + 9,216 */
  EXPECT(nmt_bucket_move_flow(3, 1) == 0, "dpi: move to its own tenant");
  nmt_bucket_pacing(3, 0);
  nmt_bucket_grant(3, 1, 9216, 1001);
  nmt_bucket_grant(3, 1, 9216, 1002);
  EXPECT(nmt_bucket_violations() == 1, "dpi: %llu violations",
         (unsigned long long)nmt_bucket_violations());
  EXPECT(nmt_bucket_rate_check(BUCKET_CLASS, 1, 1000) == BUCKET_ERR_STATE, "dpi: rate check");
  EXPECT(nmt_bucket_final() != 0, "dpi: violating run passed");
}

int main(void) {
  tenant_conforming();
  tenant_fast();
  tenant_burst();
  class_run(10u << 26, 10u << 26, 30000, BUCKET_CLASS_FRAMES, 10000000, 1);
  class_run(10u << 26, (uint32_t)((10u << 26) * 1.002), 30000, BUCKET_CLASS_FRAMES, 10000000, 0);
  class_burst();
  pacing_smooth();
  pacing_fast();
  pacing_idle();
  undecided();
  dpi_calls();

  if (failures) {
    printf("test-model-bucket: FAIL (%d)\n", failures);
    return 1;
  }
  printf("test-model-bucket: PASS\n");
  return 0;
}
