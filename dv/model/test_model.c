/* ============================================================================
 * test_model.c : hand-worked cases for the reference model
 * ============================================================================
 */
#include <stddef.h>
#include <stdint.h>
#include <stdio.h>

#include "nmt_model.h"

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

/* Raw fixed-point values */
#define INV_ONE       65536u    /* w^-1 = 1.0, UQ16.16 */
#define INV_HALF      32768u    /* w^-1 = 0.5 */
#define SIGMA_ONE     16777216u /* UQ8.24 */
#define SIGMA_HALF    8388608u
#define SIGMA_THIRD   5592405u
#define SIGMA_QUARTER 4194304u
#define RATE_ONE      67108864u /* 1 byte per ns, UQ6.26 */
#define INV_RATE_ONE  4194304u  /* 1 ns per byte, UQ10.22 */
#define INC_TWO       131072u   /* 2 ns per cycle, UQ16.16 */

#define FRAME 1000u

/* ----------------------------------------------------------------------------
 * Helpers
 * ----------------------------------------------------------------------------
 */
static int command(uint64_t effect, uint32_t op, uint32_t a0, uint32_t a1, uint32_t a2,
                   uint32_t a3, uint32_t a4, uint32_t a5, uint32_t a6) {
  long long ticket = nmt_model_post_command(effect, op, a0, a1, a2, a3, a4, a5, a6);

  if (ticket < 0) return -100;
  nmt_model_run(effect);
  return nmt_model_result(ticket);
}

static void configure(uint64_t effect, uint32_t tenant, uint32_t cls, uint32_t inv_weight,
                      uint32_t sigma) {
  int rc = command(effect, NMT_CMD_CFG_TENANT, tenant, cls, inv_weight, sigma, 0, 0, 0);

  EXPECT(rc == NMT_CMD_OK, "configure tenant %u: status %d", tenant, rc);
}

static void add_flow(uint64_t effect, uint32_t flow, uint32_t tenant, uint32_t inv_weight,
                     uint32_t inv_rate) {
  int rc = command(effect, NMT_CMD_ADD_FLOW, flow, tenant, inv_weight, inv_rate, 0, 0, 0);

  EXPECT(rc == NMT_CMD_OK, "add flow %u: status %d", flow, rc);
}

static int event(uint64_t cycle, uint32_t flow, uint32_t len, uint32_t flags) {
  long long ticket = nmt_model_post_event(cycle, flow, len, flags);

  if (ticket < 0) return -100;
  nmt_model_run(cycle + NMT_N_VIS);
  return nmt_model_result(ticket);
}

static void expect_grant(const char *name, uint64_t cycle, uint32_t flow, uint32_t cls,
                         uint32_t len) {
  uint32_t got_flow = 0;
  uint32_t got_class = 0;
  uint32_t got_len = 0;
  unsigned long long time = 0;
  int      rc = nmt_model_decide(cycle, &got_flow, &got_class, &got_len, &time);

  EXPECT(rc == NMT_MODEL_OK && got_flow == flow && got_class == cls && got_len == len,
         "%s: decision at %llu gave rc %d flow %u class %u len %u, expected flow %u class %u "
         "len %u",
         name, (unsigned long long)cycle, rc, got_flow, got_class, got_len, flow, cls, len);
}

static void expect_time(const char *name, uint64_t cycle, uint32_t flow, uint64_t time_ns) {
  uint32_t got_flow = 0;
  uint32_t got_class = 0;
  uint32_t got_len = 0;
  unsigned long long time = 0;
  int      rc = nmt_model_decide(cycle, &got_flow, &got_class, &got_len, &time);

  EXPECT(rc == NMT_MODEL_OK && got_flow == flow && time == time_ns,
         "%s: decision at %llu gave rc %d flow %u time %llu, expected flow %u time %llu", name,
         (unsigned long long)cycle, rc, got_flow, (unsigned long long)time, flow,
         (unsigned long long)time_ns);
}

static void expect_none(const char *name, uint64_t cycle) {
  uint32_t flow;
  uint32_t cls;
  uint32_t len;
  unsigned long long time;
  int      rc = nmt_model_decide(cycle, &flow, &cls, &len, &time);

  EXPECT(rc == NMT_MODEL_NONE, "%s: decision at %llu gave rc %d flow %u, expected none", name,
         (unsigned long long)cycle, rc, rc == NMT_MODEL_OK ? flow : 0);
}

/* Decisions every 40 cycles from cycle 200. After each grant the queue
 * manager answers in the next cycle with another frame of the flow's length
 * (frame[flow], or 1,000 bytes without a table), or with EMPTY for the flow
 * named by empty_flow. */
static void closed_loop(const char *name, const uint32_t *order, uint32_t count,
                        const uint32_t *frame, uint32_t empty_flow, uint64_t extra_cycle,
                        uint32_t extra_flow) {
  for (uint32_t k = 0; k < count; k++) {
    uint64_t cycle = 200 + 40 * (uint64_t)k;
    uint32_t flow = 0;
    uint32_t cls = 0;
    uint32_t len = 0;
    unsigned long long time = 0;
    uint32_t want_len = frame ? frame[order[k]] : FRAME;
    int      rc = nmt_model_decide(cycle, &flow, &cls, &len, &time);

    EXPECT(rc == NMT_MODEL_OK && flow == order[k] && len == want_len,
           "%s: grant %u is flow %u len %u (rc %d), expected flow %u len %u", name, k, flow, len,
           rc, order[k], want_len);
    if (rc != NMT_MODEL_OK) return;
    nmt_model_post_event(cycle + 1, flow, frame ? frame[flow] : FRAME,
                    NMT_EVT_POST_GRANT | (flow == empty_flow ? NMT_EVT_EMPTY : 0));
    if (extra_cycle > cycle && extra_cycle < cycle + 40)
      nmt_model_post_event(extra_cycle, extra_flow, FRAME, 0);
  }
}

static void setup(void) {
  nmt_model_init(64, 8);
  nmt_model_set_class(1, 0, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
}

/* ----------------------------------------------------------------------------
 * Flow level
 * ----------------------------------------------------------------------------
 */
static void two_flows_one_to_two(void) {
  /* A (w = 1) and B (w = 2), both always backlogged with 1,000-byte frames.
   * The next head is chosen at the grant, while the granted flow is in
   * service and so not listed, so with two flows the tenant alternates
   * whatever the weights: A B A B A B. */
  static const uint32_t order[] = {0, 1, 0, 1, 0, 1};

  setup();
  configure(30, 0, 0, INV_ONE, SIGMA_THIRD);
  add_flow(31, 0, 0, INV_ONE, 0);
  add_flow(32, 1, 0, INV_HALF, 0);
  event(100, 0, FRAME, 0);
  event(101, 1, FRAME, 0);
  closed_loop("weights 1:2", order, 6, NULL, UINT32_MAX, 0, 0);
}

static void three_flows_two_one_one(void) {
  /* A (w = 2) sends 800-byte frames (tag step 400), B and C (w = 1) send
   * 1,000-byte frames (tag step 1,000). Sigma is 1/4, so V_t gains 200 for
   * A and 250 for B or C. Worked by hand:
   *   grant  V_t after  listed (S, F) at the next-head choice      head
   *   A      200        B (0, 1000) C (0, 1000)                    B, tie
   *   B      450        C (0, 1000) A (400, 800)                   A
   *   A      650        C (0, 1000) B (1000, 2000)                 C
   *   C      900        B (1000, 2000) A (800, 1200)               A
   *   A      1100       B (1000, 2000) C (1000, 2000)              B, tie
   *   B      1350       C (1000, 2000) A (1200, 1600)              A
   *   A      1550       C (1000, 2000) B (2000, 3000)              C
   *   C      1800       B (2000, 3000) A (1600, 2000)              A
   * A is eligible at the second choice only because V_t has advanced. */
  static const uint32_t order[] = {0, 1, 0, 2, 0, 1, 0, 2, 0};
  static const uint32_t frame[] = {800, FRAME, FRAME};

  setup();
  configure(30, 0, 0, INV_ONE, SIGMA_QUARTER);
  add_flow(31, 0, 0, INV_HALF, 0);
  add_flow(32, 1, 0, INV_ONE, 0);
  add_flow(33, 2, 0, INV_ONE, 0);
  event(100, 0, 800, 0);
  event(101, 1, FRAME, 0);
  event(102, 2, FRAME, 0);
  closed_loop("weights 2:1:1", order, 9, frame, UINT32_MAX, 0, 0);
}

static void eligibility(void) {
  /* L1, L2, L3 (w = 1) and H (w = 8, w^-1 = 0.125), sigma 1/16. H's first
   * frame is 4,000 bytes (step 500), its next 1,000 (step 125).
   *   grant       V_t after  listed (S, F)                          head
   *   L1          62.5       L2 (0, 1000) L3 (0, 1000) H (0, 500)   H
   *   H (4,000)   312.5      L2 (0, 1000) L3 (0, 1000) L1 (1000, 2000)  L2
   * H empties and comes back with S = max(500, 312.5) = 500, F = 625.
   *   L2          375        L3 (0, 1000) L1 (1000, 2000) H (500, 625)  L3
   * H has the smallest F but is not eligible (500 > 375).
   *   L3          437.5      clamp to 500                           H   */
  setup();
  configure(30, 0, 0, INV_ONE, SIGMA_ONE / 16);
  add_flow(31, 0, 0, INV_ONE, 0);
  add_flow(32, 1, 0, INV_ONE, 0);
  add_flow(33, 2, 0, INV_ONE, 0);
  add_flow(34, 3, 0, INV_ONE / 8, 0);
  event(100, 0, FRAME, 0);
  event(101, 1, FRAME, 0);
  event(102, 2, FRAME, 0);
  event(103, 3, 4000, 0);
  expect_grant("eligibility", 200, 0, 0, FRAME);
  nmt_model_post_event(201, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("eligibility", 240, 3, 0, 4000);
  nmt_model_post_event(241, 3, 0, NMT_EVT_POST_GRANT | NMT_EVT_EMPTY);
  nmt_model_post_event(242, 3, FRAME, 0);
  expect_grant("eligibility", 280, 1, 0, FRAME);
  nmt_model_post_event(281, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("eligibility", 320, 2, 0, FRAME);
  expect_grant("eligibility", 360, 3, 0, FRAME);
}

static void withdrawn_head(void) {
  /* a is the committed head and b, c are listed with equal tags. Removing
   * a commits b (listed first), and the decision grants b. */
  setup();
  configure(30, 0, 0, INV_ONE, SIGMA_QUARTER);
  add_flow(31, 0, 0, INV_ONE, 0);
  add_flow(32, 1, 0, INV_ONE, 0);
  add_flow(33, 2, 0, INV_ONE, 0);
  event(100, 0, FRAME, 0);
  event(101, 1, FRAME, 0);
  event(102, 2, FRAME, 0);
  EXPECT(nmt_model_flow_state(0) == NMT_FLOW_HEAD, "withdraw: a is not the head");
  EXPECT(command(150, NMT_CMD_REMOVE_FLOW, 0, 0, 0, 0, 0, 0, 0) == NMT_CMD_OK, "withdraw: remove");
  EXPECT(nmt_model_flow_state(0) == NMT_FLOW_FREE && nmt_model_flow_state(1) == NMT_FLOW_HEAD,
         "withdraw: states %d %d", nmt_model_flow_state(0), nmt_model_flow_state(1));
  expect_grant("withdraw", 200, 1, 0, FRAME);

  /* Remove while in service is pending until the post-grant event */
  EXPECT(command(210, NMT_CMD_REMOVE_FLOW, 1, 0, 0, 0, 0, 0, 0) == NMT_CMD_OK, "pending remove");
  EXPECT(command(211, NMT_CMD_SET_FLOW_WEIGHT, 1, INV_ONE, 0, 0, 0, 0, 0) == NMT_CMD_ERR_NOT_READY,
         "pending remove: set weight not refused");
  EXPECT(nmt_model_flow_state(1) == NMT_FLOW_IN_SERVICE, "pending remove: state");
  event(220, 1, FRAME, NMT_EVT_POST_GRANT);
  EXPECT(nmt_model_flow_state(1) == NMT_FLOW_FREE, "pending remove: not free after the event");
  expect_grant("withdraw", 260, 2, 0, FRAME);
}

static void move_and_flush(void) {
  /* Tenant 0 (class 0) has head a (flow 0) and listed b (flow 1); tenant 1
   * (class 1) has no flows. Moving b makes it the head of tenant 1, so
   * after a's grant class 0 has no listed tenant and class 1 grants b. */
  setup();
  nmt_model_set_class(2, 1, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  configure(30, 0, 0, INV_ONE, SIGMA_QUARTER);
  configure(31, 1, 1, INV_ONE, SIGMA_HALF);
  add_flow(32, 0, 0, INV_ONE, 0);
  add_flow(33, 1, 0, INV_ONE, 0);
  add_flow(34, 2, 0, INV_ONE, 0);
  event(100, 0, FRAME, 0);
  event(101, 1, FRAME, 0);
  EXPECT(command(150, NMT_CMD_MOVE_FLOW, 1, 1, 0, 0, 0, 0, 0) == NMT_CMD_OK, "move");
  EXPECT(nmt_model_flow_state(1) == NMT_FLOW_HEAD &&
             nmt_model_tenant_state(1) == NMT_TENANT_LISTED,
         "move: flow %d tenant %d", nmt_model_flow_state(1), nmt_model_tenant_state(1));
  expect_grant("move", 200, 0, 0, FRAME);
  expect_grant("move", 210, 1, 1, FRAME);

  /* Flush tenant 0 with a in service and c its head: a's removal is
   * pending until its post-grant event at 254, c is free at once and tenant
   * 0 has nothing left to grant */
  event(220, 2, FRAME, 0);
  nmt_model_post_event(230, 0, FRAME, NMT_EVT_POST_GRANT);
  EXPECT(nmt_model_tenant_state(0) == NMT_TENANT_LISTED, "flush: tenant 0 state %d",
         nmt_model_tenant_state(0));
  EXPECT(command(246, NMT_CMD_FLUSH_TENANT, 0, 0, 0, 0, 0, 0, 0) == NMT_CMD_OK, "flush");
  EXPECT(nmt_model_flow_state(0) == NMT_FLOW_IN_SERVICE &&
             nmt_model_flow_state(2) == NMT_FLOW_FREE &&
             nmt_model_tenant_state(0) == NMT_TENANT_INACTIVE,
         "flush: states %d %d %d", nmt_model_flow_state(0), nmt_model_flow_state(2),
         nmt_model_tenant_state(0));
  expect_none("flush", 250);
  EXPECT(command(251, NMT_CMD_ADD_FLOW, 0, 0, INV_ONE, 0, 0, 0, 0) == NMT_CMD_ERR_NOT_IDLE,
         "flush: add before the post-grant event");
  EXPECT(command(260, NMT_CMD_ADD_FLOW, 0, 0, INV_ONE, 0, 0, 0, 0) == NMT_CMD_OK,
         "flush: add after the post-grant event");
  expect_none("flush", 270);
}

/* ----------------------------------------------------------------------------
 * Class level
 * ----------------------------------------------------------------------------
 */
static void class_key_lag(void) {
  /* Tenants X (w = 1), Y (w = 2) and Z (w = 1) in class 0 with sigma 1/4,
   * so W gains 250 a decision. X and Y hold two flows each, Z one. Decision
   * k sees K = W(k - 5), or 0 for k < 5, and clamps it to the smallest
   * listed S_t.
   *   k  K     listed (S_t, F_t)                     clamp  grant  W(k)
   *   0  0     X (0, 1000) Y (0, 500)                0      y1     250
   *   1  0     X (0, 1000) Y (500, 1000)             0      x1     500
   *   2  0     Y (500, 1000) X (1000, 2000)          500    y2     750
   *   3  0     X (1000, 2000) Y (1000, 1500)         1000   y1     1250
   *   4  0     X (1000, 2000) Y (1500, 2000)         1000   x2     1500
   *   5  250   Y (1500, 2000) X (2000, 3000)         1500   y2     1750
   *   6  500   Y (2000, 2500) X (2000, 3000)         2000   y1     2250
   * z1 arrives before decision 7 and sees V_c = W(2) = 750: S_Z = 750,
   * F_Z = 1,750.
   *   7  750   Z (750, 1750) X (2000, 3000) Y (2500, 3000)  750  z1  2500
   *   8  1250  X (2000, 3000) Y (2500, 3000)         2000   x1
   * With no lag Z would get S_Z = 2,250 and decision 7 would grant x1. */
  static const uint32_t order[] = {2, 0, 3, 2, 1, 3, 2, 4, 0};

  setup();
  nmt_model_set_class(2, 0, SIGMA_QUARTER, 0, 0, 0, NMT_INFLIGHT_MAX);
  configure(30, 0, 0, INV_ONE, SIGMA_HALF);
  configure(31, 1, 0, INV_HALF, SIGMA_HALF);
  configure(32, 2, 0, INV_ONE, SIGMA_HALF);
  add_flow(40, 0, 0, INV_ONE, 0);
  add_flow(41, 1, 0, INV_ONE, 0);
  add_flow(42, 2, 1, INV_ONE, 0);
  add_flow(43, 3, 1, INV_ONE, 0);
  add_flow(44, 4, 2, INV_ONE, 0);
  event(100, 0, FRAME, 0);
  event(101, 1, FRAME, 0);
  event(102, 2, FRAME, 0);
  event(103, 3, FRAME, 0);
  closed_loop("class lag", order, 9, NULL, 4, 442, 4);
}

static void strict_priority(void) {
  /* Tenant P (flow 0) in class 0 and tenant Q (flow 1) in class 1, one
   * flow each, so a tenant is inactive between a grant and its post-grant
   * event. Class 0 has a 3,000-byte in-flight limit. */
  setup();
  nmt_model_set_class(2, 0, SIGMA_ONE, 0, 0, 0, 3000);
  nmt_model_set_class(3, 1, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  configure(30, 0, 0, INV_ONE, SIGMA_ONE);
  configure(31, 1, 1, INV_ONE, SIGMA_ONE);
  add_flow(40, 0, 0, INV_ONE, 0);
  add_flow(41, 1, 1, INV_ONE, 0);
  event(100, 0, FRAME, 0);
  event(101, 1, FRAME, 0);

  /* Both listed: class 0. P then waits for its post-grant event. */
  expect_grant("priority", 200, 0, 0, FRAME);
  nmt_model_post_event(201, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("priority", 210, 1, 1, FRAME);
  nmt_model_post_event(211, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("priority", 240, 0, 0, FRAME);
  nmt_model_post_event(241, 0, FRAME, NMT_EVT_POST_GRANT);

  /* Class 0 paused from 245 to 299 */
  nmt_model_post_pause(245, 0, 1);
  nmt_model_post_pause(300, 0, 0);
  expect_grant("pause", 270, 1, 1, FRAME);
  nmt_model_post_event(271, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("pause", 299, 1, 1, FRAME);
  nmt_model_post_event(300, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("resume", 300, 0, 0, FRAME);
  nmt_model_post_event(301, 0, FRAME, NMT_EVT_POST_GRANT);

  /* Charges of the grants at 200, 240 and 300 land at 224, 264 and 324,
   * leaving 3,000 bytes in flight, at the limit, until the completion
   * accepted at 320 lands at 344 */
  nmt_model_post_completion(320, 0, FRAME);
  nmt_model_run(323);
  EXPECT(nmt_model_inflight(0) == 2000, "in flight %u at 323", nmt_model_inflight(0));
  expect_grant("limit", 330, 1, 1, FRAME);
  EXPECT(nmt_model_inflight(0) == 3000, "in flight %u at 330", nmt_model_inflight(0));
  nmt_model_post_event(331, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_none("limit", 343);
  expect_grant("limit", 344, 0, 0, FRAME);

  /* A completion beyond the bytes in flight clamps at zero */
  nmt_model_post_completion(350, 1, 5000);
  nmt_model_run(374);
  EXPECT(nmt_model_inflight(1) == 0 && (nmt_model_errors() >> NMT_ERR_CPL_UNDERFLOW & 1),
         "underflow: in flight %u, errors %x", nmt_model_inflight(1), nmt_model_errors());
}

/* ----------------------------------------------------------------------------
 * Real time
 * ----------------------------------------------------------------------------
 * The increment is 2.0 ns from cycle 0, so T(n) = 2 (n - 1) ns for n >= 1.
 */
static void pacing(void) {
  /* 1 ns per byte. The add at 30 sets R = T(30) = 58. The first backlog is
   * visible at 64 (T = 126), so R = 126 and the flow is ready at once. The
   * grant at 70 moves R to 1,126. The post-grant event at 95 (T = 188) sends
   * the flow to the release list. It is due at 564, the first cycle with
   * T >= 1,126, and visible at 564 + N_REL = 576 (T = 1,150). */
  nmt_model_init(64, 8);
  nmt_model_set_increment(0, INC_TWO);
  nmt_model_set_class(1, 0, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  configure(25, 0, 0, INV_ONE, SIGMA_ONE);
  add_flow(30, 0, 0, INV_ONE, INV_RATE_ONE);
  event(40, 0, FRAME, 0);
  expect_time("pacing", 70, 0, 138);
  event(71, 0, FRAME, NMT_EVT_POST_GRANT);
  EXPECT(nmt_model_flow_state(0) == NMT_FLOW_WAITING, "pacing: state %d",
         nmt_model_flow_state(0));
  expect_none("pacing", 575);
  expect_time("pacing", 576, 0, 1150);
}

static void release_order(void) {
  /* Flow 0 (tenant 0, class 0) and flow 1 (tenant 1, class 1), 1 ns per
   * byte. Backlogs at 64 (T 126) and 65 (T 128) are due at once. Grants at
   * 70 and 72 with 1,000 and 998 bytes both give R = 1,126. Flow 1's
   * post-grant event is seen first, so its entry has the earlier stamp.
   * Both are due at 564 and are visible at 576 (flow 1) and 578 (flow 0). */
  nmt_model_init(64, 8);
  nmt_model_set_increment(0, INC_TWO);
  nmt_model_set_class(1, 0, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  nmt_model_set_class(2, 1, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  configure(25, 0, 0, INV_ONE, SIGMA_ONE);
  configure(26, 1, 1, INV_ONE, SIGMA_ONE);
  add_flow(30, 0, 0, INV_ONE, INV_RATE_ONE);
  add_flow(31, 1, 1, INV_ONE, INV_RATE_ONE);
  nmt_model_post_event(40, 0, FRAME, 0);
  nmt_model_post_event(41, 1, 998, 0);
  expect_time("release order", 70, 0, 138);
  expect_time("release order", 72, 1, 142);
  nmt_model_post_event(73, 1, FRAME, NMT_EVT_POST_GRANT);
  nmt_model_post_event(74, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_none("release order", 575);
  expect_time("release order", 576, 1, 1150);
  expect_none("release order", 577);
  expect_time("release order", 578, 0, 1154);
}

static void token_bucket(void) {
  /* Tenant 0 (class 0, flow 0): 1 byte per ns, burst 1,500, configured at
   * 25 (T = 48) with full tokens.
   *   64  (T 126)  backlog: 1,500, listed
   *   70  (T 138)  grant: 1,500 - 1,000 = 500, inactive
   *   95  (T 188)  post-grant: 500 + 50 = 550, listed
   *   100 (T 198)  grant: 560 - 1,000 = -440, inactive
   *   125 (T 248)  post-grant: -440 + 50 = -390, waits until 248 + 390 = 638
   *   320 (T 638)  due, visible at 332 (T 662) with 24 tokens
   * Tenant 1 (class 1, flows 2 and 3), same bucket, configured at 26
   * (T = 50), decides only while class 0 has no listed tenant.
   *   72  (T 142)  grant flow 2: 1,500 - 1,000 = 500, flow 3 is next, listed
   *   110 (T 218)  grant flow 3: 576 - 1,000 = -424, flow 2 is next, so the
   *                tenant waits until 218 + 424 = 642
   *   322 (T 642)  due, visible at 334 (T 666) with 24 tokens */
  nmt_model_init(64, 8);
  nmt_model_set_increment(0, INC_TWO);
  nmt_model_set_class(1, 0, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  nmt_model_set_class(2, 1, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  EXPECT(command(25, NMT_CMD_CFG_TENANT, 0, 0, INV_ONE, SIGMA_ONE, RATE_ONE, INV_RATE_ONE, 1500) ==
             NMT_CMD_OK,
         "bucket: configure");
  EXPECT(command(26, NMT_CMD_CFG_TENANT, 1, 1, INV_ONE, SIGMA_HALF, RATE_ONE, INV_RATE_ONE,
                 1500) == NMT_CMD_OK,
         "bucket: configure");
  add_flow(30, 0, 0, INV_ONE, 0);
  add_flow(32, 2, 1, INV_ONE, 0);
  add_flow(33, 3, 1, INV_ONE, 0);
  event(40, 0, FRAME, 0);
  event(42, 2, FRAME, 0);
  event(43, 3, FRAME, 0);
  expect_time("bucket", 70, 0, 138);
  nmt_model_post_event(71, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_time("bucket", 72, 2, 142);
  nmt_model_post_event(73, 2, FRAME, NMT_EVT_POST_GRANT);
  expect_time("bucket", 100, 0, 198);
  nmt_model_post_event(101, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_time("bucket", 110, 3, 218);
  nmt_model_run(125);
  EXPECT(nmt_model_tenant_state(0) == NMT_TENANT_WAITING &&
             nmt_model_tenant_state(1) == NMT_TENANT_WAITING,
         "bucket: tenant states %d %d", nmt_model_tenant_state(0), nmt_model_tenant_state(1));
  expect_none("bucket", 331);
  expect_time("bucket", 332, 0, 662);
  expect_none("bucket", 333);
  expect_time("bucket", 334, 2, 666);
}

static void time_base(void) {
  /* 2.0 ns a cycle from cycle 0 and 3.0 from cycle 10: T(11) = 20 and
   * T(12) = T(11) + I(10) = 23 */
  nmt_model_init(64, 8);
  nmt_model_set_increment(0, INC_TWO);
  nmt_model_set_increment(10, 3 * 65536);
  nmt_model_run(11);
  EXPECT(nmt_model_time_ns(11) == 20, "time base: T(11) = %llu",
         (unsigned long long)nmt_model_time_ns(11));
  nmt_model_run(12);
  EXPECT(nmt_model_time_ns(12) == 23, "time base: T(12) = %llu",
         (unsigned long long)nmt_model_time_ns(12));
}

/* ----------------------------------------------------------------------------
 * Checks and errors
 * ----------------------------------------------------------------------------
 */
static void refusals(void) {
  setup();
  configure(30, 0, 0, INV_ONE, SIGMA_HALF);
  EXPECT(command(31, 10, 0, 0, 0, 0, 0, 0, 0) == NMT_CMD_ERR_OPCODE, "opcode");
  EXPECT(command(32, NMT_CMD_ADD_FLOW, 64, 0, INV_ONE, 0, 0, 0, 0) == NMT_CMD_ERR_FLOW_ID,
         "flow id");
  EXPECT(command(33, NMT_CMD_ADD_FLOW, 0, 1, INV_ONE, 0, 0, 0, 0) == NMT_CMD_ERR_TENANT_ID,
         "unconfigured tenant");
  EXPECT(command(34, NMT_CMD_CFG_TENANT, 1, 8, INV_ONE, 0, 0, 0, 0) == NMT_CMD_ERR_CLASS,
         "class");
  EXPECT(command(35, NMT_CMD_ADD_FLOW, 0, 0, 0, 0, 0, 0, 0) == NMT_CMD_ERR_WEIGHT, "zero weight");
  EXPECT(command(36, NMT_CMD_ADD_FLOW, 0, 0, NMT_INV_WEIGHT_MAX + 1, 0, 0, 0, 0) ==
             NMT_CMD_ERR_WEIGHT,
         "weight limit");

  /* Sigma 1/2 takes two flows of weight 1.0, not three */
  add_flow(37, 0, 0, INV_ONE, 0);
  add_flow(38, 1, 0, INV_ONE, 0);
  EXPECT(command(39, NMT_CMD_ADD_FLOW, 2, 0, INV_ONE, 0, 0, 0, 0) == NMT_CMD_ERR_SIGMA, "sigma");
  EXPECT(command(40, NMT_CMD_SET_FLOW_WEIGHT, 1, INV_HALF, 0, 0, 0, 0, 0) == NMT_CMD_ERR_SIGMA,
         "sigma on reweight");
  EXPECT(command(41, NMT_CMD_CFG_TENANT, 1, 1, INV_ONE, 0, RATE_ONE, 0, 0) == NMT_CMD_ERR_RATE,
         "rate without inverse");
  EXPECT(command(42, NMT_CMD_CFG_TENANT, 1, 1, INV_ONE, 0, RATE_ONE, INV_RATE_ONE + 2048, 0) ==
             NMT_CMD_ERR_RATE,
         "rate product");
  EXPECT(command(43, NMT_CMD_ADD_FLOW, 0, 0, INV_ONE, 0, 0, 0, 0) == NMT_CMD_ERR_NOT_IDLE,
         "add twice");
  EXPECT(command(44, NMT_CMD_REMOVE_FLOW, 5, 0, 0, 0, 0, 0, 0) == NMT_CMD_ERR_IDLE, "free flow");
  EXPECT(nmt_model_errors() >> NMT_ERR_CMD_REFUSED & 1, "refusals: error bit");

  /* Event checks in order */
  EXPECT(event(100, 5, FRAME, 0) == NMT_ERR_EVT_FLOW, "event for a free flow");
  EXPECT(event(101, 0, FRAME, NMT_EVT_EMPTY) == NMT_ERR_EVT_UNEXPECTED, "EMPTY alone");
  EXPECT(event(102, 0, 63, 0) == NMT_ERR_EVT_LEN, "short frame");
  EXPECT(event(103, 0, FRAME, NMT_EVT_POST_GRANT) == NMT_ERR_EVT_UNEXPECTED, "post-grant idle");
  EXPECT(event(104, 0, FRAME, 0) == -1, "new backlog");
  EXPECT(event(105, 0, 2000, 0) == -1 && nmt_model_flow_state(0) == NMT_FLOW_HEAD, "coalesced");
  expect_grant("coalesced", 200, 0, 0, FRAME);

  /* Posting before a cycle already run */
  EXPECT(nmt_model_post_event(150, 1, FRAME, 0) == NMT_MODEL_ERR_LATE, "late event accepted");
}

/* ----------------------------------------------------------------------------
 * Scoreboard calls
 * ----------------------------------------------------------------------------
 * Cycle 0 is testbench edge 1,000. At the reset increment, cycle n has the
 * whole ns (n - 1) x 154,202 / 2^16.
 */
static long long reset_time(uint64_t cycle) { return (long long)(((cycle - 1) * 154202u) >> 16); }

static void scoreboard_calls(void) {
  EXPECT(nmt_model_open("model", 64, 8) == NMT_MODEL_OK, "scoreboard: open");
  nmt_model_reset(1000);
  nmt_model_set_class(1, 0, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  configure(30, 0, 0, INV_ONE, SIGMA_ONE);
  add_flow(31, 0, 0, INV_ONE, 0);
  nmt_model_event(1100, 0, FRAME, 0);
  EXPECT(nmt_model_grant(1205, 0, 0, FRAME, reset_time(200)) == NMT_MODEL_OK, "scoreboard: %s",
         nmt_model_message());

  /* Paused from 243 to 252 by changes driven at 240 and 250 */
  nmt_model_event(1201, 0, FRAME, NMT_EVT_POST_GRANT);
  nmt_model_xoff(1240, 1);
  nmt_model_xoff(1250, 0);
  EXPECT(nmt_model_grant(1245, 0, 0, FRAME, reset_time(243)) == NMT_MODEL_MISMATCH,
         "scoreboard: grant while paused confirmed");
  EXPECT(nmt_model_grant(1255, 0, 0, FRAME, reset_time(253)) == NMT_MODEL_OK, "scoreboard: %s",
         nmt_model_message());

  /* Wrong flow, then a time that no cycle has */
  nmt_model_event(1254, 0, FRAME, NMT_EVT_POST_GRANT);
  EXPECT(nmt_model_grant(1302, 1, 0, FRAME, reset_time(300)) == NMT_MODEL_MISMATCH,
         "scoreboard: wrong flow confirmed");
  printf("scoreboard mismatch message: %s\n", nmt_model_message());
  EXPECT(reset_time(301) == reset_time(300) + 2, "scoreboard: times %lld %lld", reset_time(300),
         reset_time(301));
  EXPECT(nmt_model_grant(1303, 0, 0, FRAME, reset_time(300) + 1) == NMT_MODEL_MISMATCH,
         "scoreboard: missing time confirmed");

  /* A register write that the model cannot apply stops every check */
  nmt_model_reg_write(1400, 0, 1, 15);
  EXPECT(nmt_model_grant(1500, 0, 0, FRAME, reset_time(500)) == NMT_MODEL_ABSENT,
         "scoreboard: unmodelled write ignored");
}

int main(void) {
  two_flows_one_to_two();
  three_flows_two_one_one();
  eligibility();
  withdrawn_head();
  move_and_flush();
  class_key_lag();
  strict_priority();
  pacing();
  release_order();
  token_bucket();
  time_base();
  refusals();
  scoreboard_calls();

  if (failures) {
    printf("test-model-ref: FAIL (%d)\n", failures);
    return 1;
  }
  printf("test-model-ref: PASS\n");
  return 0;
}
