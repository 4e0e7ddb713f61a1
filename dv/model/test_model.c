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

/* Decisions every 100 cycles from cycle first. After each grant the queue
 * manager answers in the next cycle with another frame of the flow's length
 * (frame[flow], or 1,000 bytes without a table), or with EMPTY for the flow
 * named by empty_flow. */
static void closed_loop(const char *name, uint64_t first, const uint32_t *order, uint32_t count,
                        const uint32_t *frame, uint32_t empty_flow) {
  for (uint32_t k = 0; k < count; k++) {
    uint64_t cycle = first + 100 * (uint64_t)k;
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
  }
}

static void expect_states(const char *name, uint64_t cycle, uint32_t tenant, int tenant_state,
                          uint32_t flow, int flow_state) {
  nmt_model_run(cycle);
  EXPECT(nmt_model_tenant_state(tenant) == tenant_state &&
             nmt_model_flow_state(flow) == flow_state,
         "%s: at %llu tenant %u is in state %d and flow %u in state %d, expected %d and %d", name,
         (unsigned long long)cycle, tenant, nmt_model_tenant_state(tenant), flow,
         nmt_model_flow_state(flow), tenant_state, flow_state);
}

static void setup(void) {
  nmt_model_init(64, 8);
  nmt_model_set_class(1, 0, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
}

/* ----------------------------------------------------------------------------
 * Refill and deferral
 * ----------------------------------------------------------------------------
 */
static void refill_and_deferral(void) {
  /* A (w = 1) and B (w = 2), 1,000-byte frames, sigma_t 1/3, so V_t gains
   * 333.33 a grant. Both backlogs are seen at 124 and 125: A is the head
   * (S 0, F 1000), B listed (0, 500).
   *   200  A   V 333    b = B, F_A 1000 after V': refill, B head, out 264
   *   300  B   V 666    m = 1000 (A), F_B 500: h alone eligible, deferred
   *                     B back at 325 (500, 1000): refill picks B, out 389
   *   400  B   V 999.9  V' 1000, b = A (1000, 2000), F_B 1000 and
   *                     1032 < 2000: deferred by rank. B back at 425 with
   *                     (1000, 1500): refill clamps V to 1000, picks B
   *   500  B   V 1333   F_B 1500 after V': refill, A head
   *   600  A   V 1666   B (1500, 2000) head
   *   700  B   V 2000-  deferred by rank, B (2000, 2500) wins at 725
   *   800  B   V 2333   A head
   *   900  A   ...      then B, B, A as from 700 */
  static const uint32_t order[] = {0, 1, 1, 1, 0, 1, 1, 0, 1, 1};

  setup();
  configure(30, 0, 0, INV_ONE, SIGMA_THIRD);
  add_flow(31, 0, 0, INV_ONE, 0);
  add_flow(32, 1, 0, INV_HALF, 0);
  event(100, 0, FRAME, 0);
  event(101, 1, FRAME, 0);

  /* Outcome of a refill at d + 64 */
  expect_grant("refill", 200, 0, 0, FRAME);
  nmt_model_post_event(201, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_states("refill", 200, 0, NMT_TENANT_REFILLING, 1, NMT_FLOW_HEAD);
  expect_states("refill", 263, 0, NMT_TENANT_REFILLING, 1, NMT_FLOW_HEAD);
  expect_states("refill", 264, 0, NMT_TENANT_LISTED, 1, NMT_FLOW_HEAD);

  /* Deferral with h alone eligible, refill at the post-grant event */
  expect_grant("deferral", 300, 1, 0, FRAME);
  nmt_model_post_event(301, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_states("deferral", 324, 0, NMT_TENANT_DEFERRED, 0, NMT_FLOW_LISTED);
  expect_states("deferral", 325, 0, NMT_TENANT_REFILLING, 1, NMT_FLOW_HEAD);
  expect_states("deferral", 388, 0, NMT_TENANT_REFILLING, 1, NMT_FLOW_HEAD);
  expect_states("deferral", 389, 0, NMT_TENANT_LISTED, 1, NMT_FLOW_HEAD);

  /* Deferral by the rank rule */
  expect_grant("rank deferral", 400, 1, 0, FRAME);
  nmt_model_post_event(401, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_states("rank deferral", 424, 0, NMT_TENANT_DEFERRED, 1, NMT_FLOW_IN_SERVICE);
  expect_states("rank deferral", 425, 0, NMT_TENANT_REFILLING, 1, NMT_FLOW_HEAD);
  expect_states("rank deferral", 489, 0, NMT_TENANT_LISTED, 1, NMT_FLOW_HEAD);

  /* Not deferred: the next head is chosen at the grant */
  expect_grant("no deferral", 500, 1, 0, FRAME);
  expect_states("no deferral", 500, 0, NMT_TENANT_REFILLING, 0, NMT_FLOW_HEAD);
  nmt_model_post_event(501, 1, FRAME, NMT_EVT_POST_GRANT);
  closed_loop("weights 1:2", 600, order + 4, 6, NULL, UINT32_MAX);
}

static void deferral_empty_list(void) {
  /* One flow: every grant finds the list empty and defers. The post-grant
   * event accepted at 230 is seen at 254, where the refill starts, and its
   * outcome lists the tenant at 318. */
  setup();
  configure(30, 0, 0, INV_ONE, SIGMA_ONE);
  add_flow(31, 0, 0, INV_ONE, 0);
  event(100, 0, FRAME, 0);
  expect_grant("empty list", 200, 0, 0, FRAME);
  nmt_model_post_event(230, 0, 500, NMT_EVT_POST_GRANT);
  expect_states("empty list", 253, 0, NMT_TENANT_DEFERRED, 0, NMT_FLOW_IN_SERVICE);
  expect_states("empty list", 254, 0, NMT_TENANT_REFILLING, 0, NMT_FLOW_HEAD);
  expect_none("empty list", 317);
  expect_grant("empty list", 318, 0, 0, 500);
}

static void refill_without_head(void) {
  /* X is granted at 200 and defers. Its EMPTY post-grant event is seen at
   * 254, so the refill that starts there has no head. Y arrives during it
   * (seen at 284) and is listed. At 318 the outcome finds no head and Y
   * listed, so a new refill starts and lists the tenant at 382. */
  setup();
  configure(30, 0, 0, INV_ONE, SIGMA_HALF);
  add_flow(31, 0, 0, INV_ONE, 0);
  add_flow(32, 1, 0, INV_ONE, 0);
  event(100, 0, FRAME, 0);
  expect_grant("no head", 200, 0, 0, FRAME);
  nmt_model_post_event(230, 0, 0, NMT_EVT_POST_GRANT | NMT_EVT_EMPTY);
  nmt_model_post_event(260, 1, 700, 0);
  expect_states("no head", 254, 0, NMT_TENANT_REFILLING, 0, NMT_FLOW_IDLE);
  expect_states("no head", 317, 0, NMT_TENANT_REFILLING, 1, NMT_FLOW_LISTED);
  expect_states("no head", 318, 0, NMT_TENANT_REFILLING, 1, NMT_FLOW_HEAD);
  expect_none("no head", 381);
  expect_grant("no head", 382, 1, 0, 700);
}

/* ----------------------------------------------------------------------------
 * Flow level
 * ----------------------------------------------------------------------------
 */
static void withdrawn_head(void) {
  /* a is the committed head and b, c are listed with equal tags. Removing
   * a commits b (listed first), and the decision grants b. c is chosen at
   * that grant (b's F 1000 is after V_t 250), so the tenant is listed again
   * at 264. */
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
  expect_none("withdraw", 263);
  expect_grant("withdraw", 264, 2, 0, FRAME);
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

  /* Tenant 0 deferred on a, c listed at 244. The flush at 250 frees c and
   * leaves a's removal pending. a's post-grant event, seen at 254, frees it
   * and ends the deferral with a refill that has no head, so the tenant
   * goes inactive at 318. */
  nmt_model_post_event(220, 2, FRAME, 0);
  nmt_model_post_event(230, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_states("flush", 249, 0, NMT_TENANT_DEFERRED, 2, NMT_FLOW_LISTED);
  EXPECT(command(250, NMT_CMD_FLUSH_TENANT, 0, 0, 0, 0, 0, 0, 0) == NMT_CMD_OK, "flush");
  EXPECT(nmt_model_flow_state(0) == NMT_FLOW_IN_SERVICE &&
             nmt_model_flow_state(2) == NMT_FLOW_FREE &&
             nmt_model_tenant_state(0) == NMT_TENANT_DEFERRED,
         "flush: states %d %d %d", nmt_model_flow_state(0), nmt_model_flow_state(2),
         nmt_model_tenant_state(0));
  EXPECT(command(251, NMT_CMD_ADD_FLOW, 0, 0, INV_ONE, 0, 0, 0, 0) == NMT_CMD_ERR_NOT_IDLE,
         "flush: add before the post-grant event");
  expect_states("flush", 254, 0, NMT_TENANT_REFILLING, 0, NMT_FLOW_FREE);
  EXPECT(command(260, NMT_CMD_ADD_FLOW, 0, 0, INV_ONE, 0, 0, 0, 0) == NMT_CMD_OK,
         "flush: add after the post-grant event");
  expect_states("flush", 317, 0, NMT_TENANT_REFILLING, 0, NMT_FLOW_IDLE);
  expect_states("flush", 318, 0, NMT_TENANT_INACTIVE, 0, NMT_FLOW_IDLE);
  expect_none("flush", 320);
}

/* ----------------------------------------------------------------------------
 * Class level
 * ----------------------------------------------------------------------------
 */
static void class_key_lag(void) {
  /* Class sigma 1/2 with tenants T0 and T1 of w^-1 = 1. T0 (one flow) is
   * granted every 100 cycles from 200, each decision clamps K to its
   * S_t = 1000 k, so W(k) = 1000 k + 500. After decision 19 (cycle 2,100)
   * the class has made 20 decisions and V_c is W(20 - 1 - 16) = 3500. T1's
   * flow arrives then (seen at 2,194): S_T1 = 3500, F_T1 = 4500, and
   * decision 20 grants it. T1 is listed again at 2,289 with S_t 4500, and
   * decision 21 sees K = W(4) = 4500, so T1 is the only eligible tenant and
   * wins again. Without the lag T1 would start at W(19) = 19,500, and
   * decision 21 would see K = 20,000 and grant T0 (S_t 20,000). */
  setup();
  nmt_model_set_class(2, 0, SIGMA_HALF, 0, 0, 0, NMT_INFLIGHT_MAX);
  configure(30, 0, 0, INV_ONE, SIGMA_ONE);
  configure(31, 1, 0, INV_ONE, SIGMA_ONE);
  add_flow(40, 0, 0, INV_ONE, 0);
  add_flow(41, 1, 1, INV_ONE, 0);
  event(100, 0, FRAME, 0);
  for (uint32_t k = 0; k < 20; k++) {
    uint64_t cycle = 200 + 100 * (uint64_t)k;

    expect_grant("class lag", cycle, 0, 0, FRAME);
    nmt_model_post_event(cycle + 1, 0, FRAME, NMT_EVT_POST_GRANT);
  }
  nmt_model_post_event(2170, 1, FRAME, 0);
  expect_grant("class lag", 2200, 1, 0, FRAME);
  nmt_model_post_event(2201, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("class lag", 2300, 1, 0, FRAME);
}

static void strict_priority(void) {
  /* Tenant P (flow 0) in class 0 and tenant Q (flow 1) in class 1, one
   * flow each, so every grant defers and the tenant is listed again 89
   * cycles after it (post-grant event in the next cycle). Class 0 has a
   * 3,000-byte in-flight limit. */
  setup();
  nmt_model_set_class(2, 0, SIGMA_ONE, 0, 0, 0, 3000);
  nmt_model_set_class(3, 1, SIGMA_ONE, 0, 0, 0, NMT_INFLIGHT_MAX);
  configure(30, 0, 0, INV_ONE, SIGMA_ONE);
  configure(31, 1, 1, INV_ONE, SIGMA_ONE);
  add_flow(40, 0, 0, INV_ONE, 0);
  add_flow(41, 1, 1, INV_ONE, 0);
  event(100, 0, FRAME, 0);
  event(101, 1, FRAME, 0);

  /* Both listed: class 0 first */
  expect_grant("priority", 200, 0, 0, FRAME);
  nmt_model_post_event(201, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("priority", 210, 1, 1, FRAME);
  nmt_model_post_event(211, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_none("priority", 288);
  expect_grant("priority", 289, 0, 0, FRAME);
  nmt_model_post_event(290, 0, FRAME, NMT_EVT_POST_GRANT);

  /* Class 0 paused from 300 to 399 */
  nmt_model_post_pause(300, 0, 1);
  nmt_model_post_pause(400, 0, 0);
  expect_grant("pause", 299, 1, 1, FRAME);
  nmt_model_post_event(300, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("pause", 388, 1, 1, FRAME);
  nmt_model_post_event(389, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_none("pause", 399);
  expect_grant("resume", 400, 0, 0, FRAME);
  nmt_model_post_event(401, 0, FRAME, NMT_EVT_POST_GRANT);

  /* Charges of the grants at 200, 289 and 400 land at 224, 313 and 424,
   * leaving 3,000 bytes in flight, at the limit, until the completion
   * accepted at 480 lands at 504. P is listed again at 489 but cannot
   * take part, so Q (listed at 477) is granted. */
  nmt_model_post_completion(480, 0, FRAME);
  nmt_model_run(423);
  EXPECT(nmt_model_inflight(0) == 2000, "in flight %u at 423", nmt_model_inflight(0));
  nmt_model_run(424);
  EXPECT(nmt_model_inflight(0) == 3000, "in flight %u at 424", nmt_model_inflight(0));
  expect_grant("limit", 489, 1, 1, FRAME);
  nmt_model_post_event(490, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_none("limit", 503);
  expect_grant("limit", 504, 0, 0, FRAME);

  /* Class 1 holds 4,000 bytes from its grants at 210, 299, 388 and 489. A
   * completion beyond them clamps at zero. */
  nmt_model_post_completion(550, 1, 5000);
  nmt_model_run(574);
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
   * grant at 70 moves R to 1,126 and defers the tenant. The post-grant event
   * seen at 95 (T = 188) sends the flow to the release list, and the refill
   * it starts has no head, so the tenant is inactive from 159. The flow is
   * due at 564, the first cycle with T >= 1,126, and visible at 564 + N_REL
   * = 576 (T = 1,150), where it becomes the head again. */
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
  expect_states("pacing", 159, 0, NMT_TENANT_INACTIVE, 0, NMT_FLOW_WAITING);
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
   * 25 (T = 48) with full tokens. Tenant 1 (class 1, flows 2 and 3, sigma
   * 1/2), same bucket, configured at 26 (T = 50).
   *   64  (T 126)  t0 backlog: 1,500, listed
   *   66  (T 130)  t1 backlog: 1,500, listed with head f2, f3 listed at 67
   *   70  (T 138)  grant f0: 1,500 - 1,000 = 500, deferred, f0 back at 95,
   *                refill lists t0 at 159
   *   72  (T 142)  grant f2: 500, V_t 500, f3 chosen, t1 listed at 136
   *   140 (T 278)  grant f3: 636 - 1,000 = -364, release at 642. V_t 1,000,
   *                F 1,000 and 1,064 before f2's 2,000, so deferred. f3 back
   *                at 165 ties f2 (listed at 140) and loses. At 229 t1 has
   *                head f2 and waits: due at 322 (T 642)
   *   160 (T 318)  grant f0: 680 - 1,000 = -320, release at 638, deferred,
   *                f0 back at 185, waits from 249: due at 320 (T 638)
   * t0 is visible at 332 (T 662) and t1 at 334 (T 666). */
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
  expect_none("bucket", 135);
  expect_time("bucket", 140, 3, 278);
  nmt_model_post_event(141, 3, FRAME, NMT_EVT_POST_GRANT);
  expect_time("bucket", 160, 0, 318);
  nmt_model_post_event(161, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_states("bucket", 164, 1, NMT_TENANT_DEFERRED, 2, NMT_FLOW_LISTED);
  expect_states("bucket", 165, 1, NMT_TENANT_REFILLING, 2, NMT_FLOW_HEAD);
  nmt_model_run(300);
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

#define EDGE0 1000

static void reg(uint64_t cycle, uint32_t addr, uint32_t data) {
  nmt_model_reg_write(EDGE0 + (long long)cycle, (int)addr, (int)data, 0xf);
}

/* Arguments in the words of the register map, then the doorbell */
static void doorbell(uint64_t cycle, uint32_t opcode, uint32_t word0, uint32_t inv_weight) {
  reg(cycle - 3, 0x040, word0);
  reg(cycle - 2, 0x044, inv_weight);
  reg(cycle - 1, 0x048, SIGMA_ONE);
  reg(cycle, 0x058, opcode);
}

static int result(uint64_t effect, uint32_t seq, uint32_t opcode, uint32_t status) {
  uint32_t word = 1u << 31 | 1u << 16 | seq << 8 | status << 4 | opcode;

  return nmt_model_cmd_result(EDGE0 + (long long)effect + 30, (int)word, (int)reset_time(effect));
}

static void scoreboard_calls(void) {
  /* CTRL.ENABLE at 5 is seen from 29. Configure at 12 and add at 13 take
   * effect at 36 and 37 as their result times say. */
  EXPECT(nmt_model_open("model", 64, 8) == NMT_MODEL_OK, "scoreboard: open");
  nmt_model_reset(EDGE0);
  reg(5, 0x010, 1);
  doorbell(12, NMT_CMD_CFG_TENANT, 0, INV_ONE);
  doorbell(13, NMT_CMD_ADD_FLOW, 0, INV_ONE);
  nmt_model_event(EDGE0 + 100, 0, FRAME, 0);
  EXPECT(nmt_model_grant(EDGE0 + 205, 0, 0, FRAME, reset_time(200)) == 0,
         "scoreboard: grant held while commands owe results");
  EXPECT(nmt_model_grants_checked() == 0, "scoreboard: grant checked too early");
  EXPECT(result(36, 0, NMT_CMD_CFG_TENANT, NMT_CMD_OK) == NMT_MODEL_OK, "scoreboard: %s",
         nmt_model_message());
  EXPECT(result(37, 1, NMT_CMD_ADD_FLOW, NMT_CMD_OK) == NMT_MODEL_OK, "scoreboard: %s",
         nmt_model_message());
  EXPECT(nmt_model_check() == 0 && nmt_model_grants_checked() == 1, "scoreboard: %s",
         nmt_model_message());
  EXPECT(nmt_model_commands_checked() == 2, "scoreboard: commands checked %lld",
         nmt_model_commands_checked());

  /* The post-grant event seen at 225 starts the refill, listed from 289.
   * Paused from 293 to 302 by changes driven at 290 and 300. */
  nmt_model_event(EDGE0 + 201, 0, FRAME, NMT_EVT_POST_GRANT);
  nmt_model_xoff(EDGE0 + 290, 1);
  nmt_model_xoff(EDGE0 + 300, 0);
  EXPECT(nmt_model_grant(EDGE0 + 297, 0, 0, FRAME, reset_time(295)) == 1,
         "scoreboard: grant while paused confirmed");
  printf("scoreboard mismatch message: %s\n", nmt_model_message());
  EXPECT(nmt_model_grant(EDGE0 + 305, 0, 0, FRAME, reset_time(303)) == 0, "scoreboard: %s",
         nmt_model_message());

  /* The flow goes empty and the tenant inactive at 392, with nothing left */
  nmt_model_event(EDGE0 + 304, 0, 0, NMT_EVT_POST_GRANT | NMT_EVT_EMPTY);
  EXPECT(nmt_model_final(EDGE0 + 500) == 0, "scoreboard: final %s", nmt_model_message());
  EXPECT(nmt_model_error_bits() == 0 && nmt_model_dropped() == 0, "scoreboard: errors %x",
         nmt_model_error_bits());

  /* Wrong flow, a time that no cycle has, a bad result, backlog left */
  nmt_model_reset(EDGE0);
  reg(5, 0x010, 1);
  doorbell(12, NMT_CMD_CFG_TENANT, 0, INV_ONE);
  doorbell(13, NMT_CMD_ADD_FLOW, 0, INV_ONE);
  EXPECT(result(36, 0, NMT_CMD_CFG_TENANT, NMT_CMD_OK) == NMT_MODEL_OK, "scoreboard: %s",
         nmt_model_message());
  EXPECT(result(37, 1, NMT_CMD_ADD_FLOW, NMT_CMD_ERR_SIGMA) == NMT_MODEL_OK, "scoreboard: %s",
         nmt_model_message());
  nmt_model_event(EDGE0 + 100, 0, FRAME, 0);
  EXPECT(nmt_model_grant(EDGE0 + 205, 1, 0, FRAME, reset_time(200)) == 2,
         "scoreboard: wrong flow and status confirmed");
  EXPECT(reset_time(501) == reset_time(500) + 2, "scoreboard: times %lld %lld", reset_time(500),
         reset_time(501));
  EXPECT(nmt_model_grant(EDGE0 + 503, 0, 0, FRAME, reset_time(500) + 1) == 1,
         "scoreboard: missing time confirmed");
  EXPECT(nmt_model_cmd_result(EDGE0 + 600, (int)(1u << 31 | 5u << 8), 0) == NMT_MODEL_MISMATCH,
         "scoreboard: result without a doorbell confirmed");
  nmt_model_event(EDGE0 + 520, 0, 0, NMT_EVT_POST_GRANT);
  EXPECT(nmt_model_final(EDGE0 + 700) == 1, "scoreboard: backlog left confirmed");
  printf("scoreboard final message: %s\n", nmt_model_message());
  EXPECT(nmt_model_error_bits() == 1 << NMT_ERR_EVT_LEN && nmt_model_dropped() == 1,
         "scoreboard: errors %x dropped %d", nmt_model_error_bits(), nmt_model_dropped());
}

static void tenant_tag_at_release(void) {
  /* Tenants 0 (flow 0, shaped at 1 byte per ns, burst 1,500) and 1 (flow 1,
   * unshaped) share class 0 with sigma 1/2. V_c stays 0 over these four
   * decisions of the class (D_V = 16).
   *   64, 65       both listed, S 0, F 1,000
   *   70           grant f0 (earlier listing), tokens 500, deferred
   *   72           grant f1, deferred
   *   159, 161     refills list t0 and t1 with S 1,000, F 2,000
   *   170 (T 338)  grant f0 (earlier listing), tokens 700 - 1,000 = -300,
   *                release at 638, deferred
   *   172          grant f1, whose post-grant event at 173 gives 1,500 bytes
   *   259          t0's outcome has a head and negative tokens: it waits,
   *                untagged, so F_t0 stays 2,000
   *   261          t1 listed with S 2,000, F 3,500
   *   320 (T 638)  t0 due, visible at 332 and tagged S 2,000, F 3,000
   * At 340 the clamp raises V_c to 2,000, both are eligible and t0's F of
   * 3,000 wins. Tagging t0 at its outcome as well would give it S 3,000 and
   * F 4,000, and flow 1 would be granted. */
  nmt_model_init(64, 8);
  nmt_model_set_increment(0, INC_TWO);
  nmt_model_set_class(1, 0, SIGMA_HALF, 0, 0, 0, NMT_INFLIGHT_MAX);
  EXPECT(command(25, NMT_CMD_CFG_TENANT, 0, 0, INV_ONE, SIGMA_ONE, RATE_ONE, INV_RATE_ONE, 1500) ==
             NMT_CMD_OK,
         "tag at release: configure");
  configure(26, 1, 0, INV_ONE, SIGMA_ONE);
  add_flow(30, 0, 0, INV_ONE, 0);
  add_flow(31, 1, 1, INV_ONE, 0);
  nmt_model_post_event(40, 0, FRAME, 0);
  nmt_model_post_event(41, 1, FRAME, 0);
  expect_grant("tag at release", 70, 0, 0, FRAME);
  nmt_model_post_event(71, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("tag at release", 72, 1, 0, FRAME);
  nmt_model_post_event(73, 1, FRAME, NMT_EVT_POST_GRANT);
  expect_time("tag at release", 170, 0, 338);
  nmt_model_post_event(171, 0, FRAME, NMT_EVT_POST_GRANT);
  expect_grant("tag at release", 172, 1, 0, FRAME);
  nmt_model_post_event(173, 1, 1500, NMT_EVT_POST_GRANT);
  expect_states("tag at release", 300, 0, NMT_TENANT_WAITING, 0, NMT_FLOW_HEAD);
  expect_time("tag at release", 340, 0, 678);
  expect_grant("tag at release", 342, 1, 0, 1500);
}

/* Flows 0 to 3 at w^-1 1.0 with 9,216-byte frames, sigma_t 1/7. Flow 0 is
 * reweighted to w^-1 0.25 at 90 while idle, so WF2Q+ gives it four grants
 * in seven. The fluid-share checker must follow the new weight: with the
 * old one, flow 0 would lead its share by about 0.32 of every grant, past
 * one maximum frame within its first four grants. */
static void reweight_fluid(void) {
  uint32_t granted[4] = {0, 0, 0, 0};
  uint64_t cycle = 200;
  int      rc = NMT_MODEL_OK;

  EXPECT(nmt_model_open("reweight", 64, 8) == NMT_MODEL_OK, "reweight: open");
  nmt_model_reset(0);
  nmt_model_set_enable(1, 1, 0xff);
  nmt_model_post_command(40, NMT_CMD_CFG_TENANT, 0, 0, INV_ONE, SIGMA_ONE / 7, 0, 0, 0);
  for (uint32_t flow = 0; flow < 4; flow++) {
    nmt_model_post_command(41 + flow, NMT_CMD_ADD_FLOW, flow, 0, INV_ONE, 0, 0, 0, 0);
    nmt_model_post_event(100 + flow, flow, NMT_LEN_MAX, 0);
  }
  nmt_model_post_command(90, NMT_CMD_SET_FLOW_WEIGHT, 0, INV_ONE / 4, 0, 0, 0, 0, 0);
  for (uint32_t k = 0; k < 200 && rc == NMT_MODEL_OK; k++, cycle += 100) {
    uint32_t flow = 0;
    uint32_t cls = 0;
    uint32_t len = 0;
    unsigned long long time = 0;

    rc = nmt_model_decide(cycle, &flow, &cls, &len, &time);
    if (rc != NMT_MODEL_OK) break;
    granted[flow & 3]++;
    nmt_model_post_event(cycle + 1, flow, NMT_LEN_MAX,
                         NMT_EVT_POST_GRANT | (k < 140 ? 0 : NMT_EVT_EMPTY));
  }
  EXPECT(rc == NMT_MODEL_NONE, "reweight: backlog left after 200 decisions");
  EXPECT(granted[0] >= 4 * granted[1] - 4 && granted[0] <= 4 * granted[1] + 4,
         "reweight: flow 0 has %u grants and flow 1 %u, expected four to one", granted[0],
         granted[1]);
  EXPECT(nmt_model_final((long long)cycle + 200) == 0, "reweight: %s", nmt_model_message());
}

static void release_bound_calls(void) {
  /* One flow paced at 1 ns per byte, at the reset increment. The backlog
   * visible at 124 has R = T(124) = 289.41 ns, which is not due until 125
   * (ceil 290), so the flow is released at 137 and its decision at 140 is
   * inside ceil(R) + 60 ns = 350 ns. The grant moves R to 1,289.41, the
   * post-grant event seen at 174 sends the flow back to the list, it is due
   * at 550 (T 1,291.76) and released at 562, and the last cycle inside the
   * bound is 575 (T 1,350.58). A decision at 590 is 15 cycles late. */
  EXPECT(nmt_model_open("model", 64, 8) == NMT_MODEL_OK, "bound: open");
  nmt_model_reset(EDGE0);
  reg(5, 0x010, 1);
  doorbell(12, NMT_CMD_CFG_TENANT, 0, INV_ONE);
  reg(13, 0x050, INV_RATE_ONE);
  doorbell(17, NMT_CMD_ADD_FLOW, 0, INV_ONE);
  EXPECT(result(36, 0, NMT_CMD_CFG_TENANT, NMT_CMD_OK) == NMT_MODEL_OK, "bound: %s",
         nmt_model_message());
  EXPECT(result(41, 1, NMT_CMD_ADD_FLOW, NMT_CMD_OK) == NMT_MODEL_OK, "bound: %s",
         nmt_model_message());
  nmt_model_event(EDGE0 + 100, 0, FRAME, 0);
  EXPECT(nmt_model_grant(EDGE0 + 142, 0, 0, FRAME, reset_time(140)) == 0, "bound: on time: %s",
         nmt_model_message());
  EXPECT(nmt_model_bound_checked() == 1 && nmt_model_bound_late() == 0,
         "bound: checked %lld, late %lld", nmt_model_bound_checked(), nmt_model_bound_late());
  nmt_model_event(EDGE0 + 150, 0, FRAME, NMT_EVT_POST_GRANT);
  EXPECT(nmt_model_grant(EDGE0 + 592, 0, 0, FRAME, reset_time(590)) == 1,
         "bound: late decision confirmed");
  printf("release bound message: %s\n", nmt_model_message());
  EXPECT(nmt_model_bound_checked() == 2 && nmt_model_bound_late() == 1,
         "bound: checked %lld, late %lld", nmt_model_bound_checked(), nmt_model_bound_late());
  EXPECT(nmt_model_paced_grants() == 2, "bound: paced grants %lld", nmt_model_paced_grants());
  nmt_model_event(EDGE0 + 600, 0, 0, NMT_EVT_POST_GRANT | NMT_EVT_EMPTY);
  EXPECT(nmt_model_final(EDGE0 + 800) == 0, "bound: final %s", nmt_model_message());

  /* The same stream decided at 576, one cycle past the bound */
  nmt_model_reset(EDGE0);
  reg(5, 0x010, 1);
  doorbell(12, NMT_CMD_CFG_TENANT, 0, INV_ONE);
  reg(13, 0x050, INV_RATE_ONE);
  doorbell(17, NMT_CMD_ADD_FLOW, 0, INV_ONE);
  result(36, 0, NMT_CMD_CFG_TENANT, NMT_CMD_OK);
  result(41, 1, NMT_CMD_ADD_FLOW, NMT_CMD_OK);
  nmt_model_event(EDGE0 + 100, 0, FRAME, 0);
  nmt_model_grant(EDGE0 + 142, 0, 0, FRAME, reset_time(140));
  nmt_model_event(EDGE0 + 150, 0, FRAME, NMT_EVT_POST_GRANT);
  EXPECT(nmt_model_grant(EDGE0 + 577, 0, 0, FRAME, reset_time(575)) == 0, "bound: edge: %s",
         nmt_model_message());
  EXPECT(nmt_model_bound_late() == 0, "bound: last cycle inside the bound counted late");
}

/* The flow of release_bound_calls with TIME_INC written at 50, before the
 * backlog, so that the release visible at 137 is due under the new
 * increment. At 0x44924, the largest increment with a bound, a decision at
 * 138 is inside it and one at 160 is late (23 cycles past the release, about
 * 150 ns past ceil(R)). At 0x44925 the decision at 160 is not bounded. */
static void bound_at_increment(uint32_t increment, uint64_t decision, long long checked,
                               long long late) {
  long long time_ns;

  EXPECT(nmt_model_open("model", 64, 8) == NMT_MODEL_OK, "bound 0x%x: open", increment);
  nmt_model_reset(EDGE0);
  reg(5, 0x010, 1);
  doorbell(12, NMT_CMD_CFG_TENANT, 0, INV_ONE);
  reg(13, 0x050, INV_RATE_ONE);
  doorbell(17, NMT_CMD_ADD_FLOW, 0, INV_ONE);
  result(36, 0, NMT_CMD_CFG_TENANT, NMT_CMD_OK);
  result(41, 1, NMT_CMD_ADD_FLOW, NMT_CMD_OK);
  reg(50, 0x020, increment);
  nmt_model_event(EDGE0 + 100, 0, FRAME, 0);
  time_ns = nmt_model_time_raw(EDGE0 + (long long)decision) >> 16;
  nmt_model_grant(EDGE0 + (long long)decision + 2, 0, 0, FRAME, time_ns);
  nmt_model_event(EDGE0 + (long long)decision + 10, 0, 0, NMT_EVT_POST_GRANT | NMT_EVT_EMPTY);
  nmt_model_check();
  EXPECT(nmt_model_bound_checked() == checked && nmt_model_bound_late() == late,
         "bound 0x%x, decision %llu: checked %lld, late %lld, expected %lld and %lld", increment,
         (unsigned long long)decision, nmt_model_bound_checked(), nmt_model_bound_late(), checked,
         late);
  nmt_model_final(EDGE0 + (long long)decision + 200);
}

int main(void) {
  refill_and_deferral();
  deferral_empty_list();
  refill_without_head();
  withdrawn_head();
  move_and_flush();
  class_key_lag();
  strict_priority();
  pacing();
  release_order();
  token_bucket();
  tenant_tag_at_release();
  time_base();
  refusals();
  scoreboard_calls();
  reweight_fluid();
  release_bound_calls();
  bound_at_increment(0x44924u, 138, 1, 0);
  bound_at_increment(0x44924u, 160, 1, 1);
  bound_at_increment(0x44925u, 160, 0, 0);

  if (failures) {
    printf("test-model-ref: FAIL (%d)\n", failures);
    return 1;
  }
  printf("test-model-ref: PASS\n");
  return 0;
}
