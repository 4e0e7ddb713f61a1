/* ============================================================================
 * test_fair_lead.c : fluid-share lead of a returning tenant's flows
 * ============================================================================
 */
#include <stdint.h>
#include <stdio.h>

#include "nmt_model.h"

#define FRAME_MAX     9216u
#define INV_QUARTER   16384u  /* w^-1 = 0.25, UQ16.16 */
#define INV_HALF      32768u  /* w^-1 = 0.5 */
#define INV_ONE       65536u  /* w^-1 = 1.0 */
#define INV_TWO       131072u /* w^-1 = 2.0 */
#define INV_FOUR      262144u /* w^-1 = 4.0 */
#define SIGMA_QUARTER 4194304u

static int failures;

static void decide(uint64_t cycle, uint32_t want, uint32_t reply_len) {
  uint32_t flow = 0;
  uint32_t cls = 0;
  uint32_t len = 0;
  unsigned long long time = 0;
  int      rc = nmt_model_decide(cycle, &flow, &cls, &len, &time);

  printf("decision %llu: flow %u, %u bytes\n", (unsigned long long)cycle, flow, len);
  if (rc != NMT_MODEL_OK || flow != want || len != FRAME_MAX) {
    printf("FAIL: decision %llu gave rc %d flow %u len %u, expected flow %u len %u\n",
           (unsigned long long)cycle, rc, flow, len, want, FRAME_MAX);
    failures++;
    return;
  }
  nmt_model_post_event(cycle + 1, flow, reply_len,
                       NMT_EVT_POST_GRANT | (reply_len ? 0 : NMT_EVT_EMPTY));
}

/* ----------------------------------------------------------------------------
 * Returning flows
 * ----------------------------------------------------------------------------
 * One tenant, sigma_t 0.25 = 1 / sum(w). Flows 0 (w 2) and 4 (w 0.5) stay
 * idle, flows 1 and 2 (w 0.25) and flow 3 (w 1) carry 9,216-byte frames.
 * Tags in whole tag units.
 *
 *   Flows 1 and 2 alone: S 0, F 36864 each. Both are granted (200, 300), so
 *   V_t reaches 4608 and both go empty, even with their fluid share.
 *   The tenant goes inactive at 389 with V_t 4608.
 *
 *   At 424 flow 3 arrives: S 4608, F 13824, committed head. Flows 1 and 2
 *   return at 425 and 426 with S = max(F, V_t) = 36864, F 73728.
 *
 *   500  flow 3  V_t 6912, m 36864: h alone eligible, deferred. Flow 3 comes
 *                back with (13824, 23040), the refill clamps V_t to 13824
 *   600  flow 3  V_t 16128, deferred, back with (23040, 32256)
 *   700  flow 3  V_t 25344, deferred, back with (32256, 41472)
 *   800  flow 3  V_t 34560, F_h 41472 after V' 36864: flow 1 chosen, as
 *                flows 1 and 2 tie at F 73728 and each deferral left them
 *                listed with their listing times, flow 1 first
 *
 * From 424 flows 1, 2 and 3 are all backlogged, so the fluid gives flow 3
 * two thirds of each grant. After the grant at 800 flow 3 holds 36,864
 * bytes against a share of 24,576, a lead of 12,288 bytes, 3,072 past one
 * maximum frame. Every choice is the one that WF2Q+ makes with the next
 * frame of the granted flow known, so the lead comes from V_t (at 4608 when
 * the fluid stands at 36864 for flows 1 and 2) and not from the refill
 * delay or the deferral.
 */
static void returning_flows(void) {
  static const uint32_t inverse[5] = {INV_HALF, INV_FOUR, INV_FOUR, INV_ONE, INV_TWO};

  nmt_model_open("fair-lead", 64, 8);
  nmt_model_reset(0);
  nmt_model_set_enable(1, 1, 0xff);
  nmt_model_post_command(40, NMT_CMD_CFG_TENANT, 0, 0, INV_ONE, SIGMA_QUARTER, 0, 0, 0);
  for (uint32_t flow = 0; flow < 5; flow++)
    nmt_model_post_command(41 + flow, NMT_CMD_ADD_FLOW, flow, 0, inverse[flow], 0, 0, 0, 0);

  /* Flows 1 and 2 alone */
  nmt_model_post_event(100, 1, FRAME_MAX, 0);
  nmt_model_post_event(101, 2, FRAME_MAX, 0);
  decide(200, 1, 0);
  decide(300, 2, 0);

  /* Flow 3 joins, flows 1 and 2 return */
  nmt_model_post_event(400, 3, FRAME_MAX, 0);
  nmt_model_post_event(401, 1, FRAME_MAX, 0);
  nmt_model_post_event(402, 2, FRAME_MAX, 0);
  decide(500, 3, FRAME_MAX);
  decide(600, 3, FRAME_MAX);
  decide(700, 3, FRAME_MAX);
  decide(800, 3, 0);

  /* Drain */
  decide(900, 1, 0);
  decide(1000, 2, 0);
}

int main(void) {
  int fluid;

  returning_flows();
  fluid = nmt_model_final(1200);
  nmt_model_fluid_report(4);
  if (fluid) printf("%s\n", nmt_model_message());
  if (failures || fluid) {
    printf("test-fair-lead: FAIL\n");
    return 1;
  }
  printf("test-fair-lead: PASS\n");
  return 0;
}
