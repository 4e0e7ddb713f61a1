/* ============================================================================
 * bucket_check.h : token-bucket, class-rate and pacing conformance checker
 * ============================================================================
 */
#ifndef BUCKET_CHECK_H
#define BUCKET_CHECK_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Bounds
 * ----------------------------------------------------------------------------
 * Shaping. A meter (a shaped tenant or class) has a rate r (raw UQ6.26 bytes
 * per ns), a burst B in bytes and an allowance of k frames: 1 for a tenant
 * and N_VIS / 2 = 12 for a class, whose charges land N_VIS cycles after the
 * decision. For every pair of grants m <= n of the meter, with whole-ns
 * grant times g_m <= g_n,
 *
 *   sum of L over grants m..n  <=  r x (g_n - g_m + 1) + B + k x 9,216
 *
 * The extra nanosecond covers the fraction of the time base that the grant
 * times drop. The check keeps the running minimum of C(m-1) - r x g_m, where
 * C is the meter's cumulative byte count, so each grant costs O(1). A new
 * rate, burst or allowance restarts the meter.
 *
 * Long-run rate. After bucket_rate_mark, the next grant of the meter opens a
 * window at its time g_a and every later grant adds its bytes and moves the
 * end g_z. bucket_rate_check compares bytes / (g_z - g_a) with r. It cannot
 * decide, and fails, when the meter was without a backlogged flow at any
 * point of the window, or when its k frames of allowance are more than half
 * the tolerance of r x (g_z - g_a). The window should open once the first
 * burst is spent.
 *
 * Pacing. A paced flow has an inverse rate rho^-1 (raw UQ10.22 ns per byte)
 * and a release time R (UQ64.22 ns). A new backlog at time T sets R to the
 * later of R and T, and every grant of L bytes adds L x rho^-1 to R. Every
 * grant of a paced flow must have g >= ceil(R), which for whole-ns g is
 * g >= R. This is the release rule of the flow's own frames, so consecutive
 * grants are at least L x rho^-1 apart unless the earlier one was late. The
 * lateness g - ceil(R) is recorded but not bounded here, because its bound
 * depends on the class and the release list.
 *
 * All sums and products are exact in 128-bit integers.
 */
#define BUCKET_FRAME_MAX      9216u
#define BUCKET_RATE_FRAC      26
#define BUCKET_PACE_FRAC      22
#define BUCKET_TIME_FRAC      16
#define BUCKET_CLASSES        8
#define BUCKET_CLASS_FRAMES   12
#define BUCKET_TENANT_FRAMES  1

typedef struct bucket_check bucket_check_t;

enum bucket_kind { BUCKET_TENANT = 0, BUCKET_CLASS = 1 };

enum bucket_violation_kind { BUCKET_SHAPE = 0, BUCKET_PACE = 1 };

/* One grant that broke a bound */
typedef struct {
  int      kind;     /* bucket_violation_kind */
  int      meter;    /* bucket_kind, for BUCKET_SHAPE */
  uint32_t id;       /* tenant, class or flow */
  uint64_t grant;    /* grant number, from 1 */
  uint64_t start;    /* interval start (shape) or release time in ns (pace) */
  uint64_t end;      /* grant time */
  uint64_t bytes;    /* bytes in the interval (shape) */
  double   excess;   /* bytes over the bound (shape) or ns early (pace) */
} bucket_violation_t;

/* Per-meter summary */
typedef struct {
  uint64_t grants;
  uint64_t bytes;
  uint64_t violations;
  double   worst; /* largest excess in bytes, negative while within bound */
} bucket_meter_stats_t;

/* Per-flow pacing summary */
typedef struct {
  uint64_t grants;
  uint64_t violations;
  double   worst_early; /* ns before R, 0 when never early */
  uint64_t worst_late;  /* whole ns after ceil(R) */
} bucket_pace_stats_t;

/* Return codes */
#define BUCKET_OK        0
#define BUCKET_VIOLATION 1
#define BUCKET_ERR_ARG   -1 /* id or value out of range */
#define BUCKET_ERR_STATE -2 /* check cannot run, or grant of an unknown flow */

/* ----------------------------------------------------------------------------
 * Checker calls
 * ----------------------------------------------------------------------------
 * Calls must be made in the order in which the block sees them: a command at
 * its effect cycle, a new backlog at its visibility cycle and a grant at its
 * decision cycle, in the order of the Normanton-TM Block Specification,
 * section 7.2.
 */
bucket_check_t *bucket_create(uint32_t flows, uint32_t tenants);
void bucket_destroy(bucket_check_t *bc);

/* Rate zero leaves the meter unshaped and unchecked */
int bucket_set_tenant(bucket_check_t *bc, uint32_t tenant, uint32_t class_id, uint32_t rate,
                      uint32_t burst);
int bucket_set_class(bucket_check_t *bc, uint32_t class_id, uint32_t rate, uint32_t burst,
                     uint32_t frames);

/* Add starts a flow with R = 0, which is equivalent to R = T(E) because its
 * first grant needs a later new backlog. Move and new pacing rates keep R. */
int bucket_add_flow(bucket_check_t *bc, uint32_t flow, uint32_t tenant, uint32_t inv_rate);
int bucket_move_flow(bucket_check_t *bc, uint32_t flow, uint32_t tenant);
int bucket_set_pacing(bucket_check_t *bc, uint32_t flow, uint32_t inv_rate);

/* Queue-manager view. on = 1 is a new backlog at time base time_ns plus
 * time_frac / 2^16 ns, on = 0 means the flow's queue is empty. */
int bucket_backlog(bucket_check_t *bc, uint32_t flow, int on, uint64_t time_ns,
                   uint32_t time_frac);

/* One grant at its whole-ns decision time */
int bucket_grant(bucket_check_t *bc, uint32_t flow, uint32_t class_id, uint32_t len,
                 uint64_t time_ns);

/* Long-run rate */
int bucket_rate_mark(bucket_check_t *bc, int meter, uint32_t id);
int bucket_rate_check(bucket_check_t *bc, int meter, uint32_t id, uint32_t tolerance_ppm,
                      double *error_ppm);

/* Results */
uint64_t bucket_violation_count(const bucket_check_t *bc);
uint64_t bucket_error_count(const bucket_check_t *bc);
int bucket_first_violation(const bucket_check_t *bc, bucket_violation_t *out);
int bucket_meter_stats(const bucket_check_t *bc, int meter, uint32_t id,
                       bucket_meter_stats_t *out);
int bucket_pace_stats(const bucket_check_t *bc, uint32_t flow, bucket_pace_stats_t *out);
void bucket_report(const bucket_check_t *bc, FILE *out);

/* ----------------------------------------------------------------------------
 * DPI-C entry points
 * ----------------------------------------------------------------------------
 * One checker instance per simulation. The 64-bit arguments are unsigned
 * long long, as Verilator declares longint unsigned. Import them as:
 *
 *   import "DPI-C" function int nmt_bucket_init(input int unsigned flows,
 *                                               input int unsigned tenants);
 *   import "DPI-C" function int nmt_bucket_tenant(input int unsigned tenant,
 *                                                 input int unsigned class_id,
 *                                                 input int unsigned rate,
 *                                                 input int unsigned burst);
 *   import "DPI-C" function int nmt_bucket_class(input int unsigned class_id,
 *                                                input int unsigned rate,
 *                                                input int unsigned burst,
 *                                                input int unsigned frames);
 *   import "DPI-C" function int nmt_bucket_add_flow(input int unsigned flow,
 *                                                   input int unsigned tenant,
 *                                                   input int unsigned inv_rate);
 *   import "DPI-C" function int nmt_bucket_move_flow(input int unsigned flow,
 *                                                    input int unsigned tenant);
 *   import "DPI-C" function int nmt_bucket_pacing(input int unsigned flow,
 *                                                 input int unsigned inv_rate);
 *   import "DPI-C" function int nmt_bucket_backlog(input int unsigned flow,
 *                                                  input int on,
 *                                                  input longint unsigned time_ns,
 *                                                  input int unsigned time_frac);
 *   import "DPI-C" function int nmt_bucket_grant(input int unsigned flow,
 *                                                input int unsigned class_id,
 *                                                input int unsigned len,
 *                                                input longint unsigned time_ns);
 *   import "DPI-C" function int nmt_bucket_rate_mark(input int meter,
 *                                                    input int unsigned id);
 *   import "DPI-C" function int nmt_bucket_rate_check(input int meter,
 *                                                     input int unsigned id,
 *                                                     input int unsigned tolerance_ppm);
 *   import "DPI-C" function longint unsigned nmt_bucket_violations();
 *   import "DPI-C" function int nmt_bucket_final();
 *
 * Every call returns the codes above. nmt_bucket_final prints the report and
 * returns 0 only when no grant broke a bound and no call was in error. */
int nmt_bucket_init(uint32_t flows, uint32_t tenants);
int nmt_bucket_tenant(uint32_t tenant, uint32_t class_id, uint32_t rate, uint32_t burst);
int nmt_bucket_class(uint32_t class_id, uint32_t rate, uint32_t burst, uint32_t frames);
int nmt_bucket_add_flow(uint32_t flow, uint32_t tenant, uint32_t inv_rate);
int nmt_bucket_move_flow(uint32_t flow, uint32_t tenant);
int nmt_bucket_pacing(uint32_t flow, uint32_t inv_rate);
int nmt_bucket_backlog(uint32_t flow, int on, unsigned long long time_ns, uint32_t time_frac);
int nmt_bucket_grant(uint32_t flow, uint32_t class_id, uint32_t len,
                     unsigned long long time_ns);
int nmt_bucket_rate_mark(int meter, uint32_t id);
int nmt_bucket_rate_check(int meter, uint32_t id, uint32_t tolerance_ppm);
unsigned long long nmt_bucket_violations(void);
int nmt_bucket_final(void);

#ifdef __cplusplus
}
#endif

#endif
