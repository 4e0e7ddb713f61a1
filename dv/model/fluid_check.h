/* ============================================================================
 * fluid_check.h : fluid fair-share checker for flows within tenants
 * ============================================================================
 */
#ifndef FLUID_CHECK_H
#define FLUID_CHECK_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Reference
 * ----------------------------------------------------------------------------
 * Each tenant is a GPS fluid server whose time axis is the tenant's own
 * granted bytes. Flow i has an arrived byte count Q_i, a fluid service F_i
 * and an actual service A_i. Q_i grows by each frame's length when the
 * queue manager reports the frame (fluid_arrive), or is unbounded while a
 * flow is marked backlogged with fluid_backlog. A flow is in the fluid while
 * F_i < Q_i, and it is backlogged while A_i < Q_i.
 *
 * A grant of L bytes to flow g of tenant t advances t's fluid by L bytes.
 * Every flow i in t's fluid gains service at the rate w_i / sum(w_j) over
 * the flows j in the fluid. A flow whose F_i reaches Q_i leaves at that
 * point, and the rest of the L bytes is shared among the others. A_g then
 * grows by L, and g must have been backlogged with at least L bytes.
 *
 * After every grant, each backlogged flow of the tenant must have
 * lag = F_i - A_i within [-FLUID_FRAME_MAX, +FLUID_FRAME_MAX]. A positive
 * lag is service owed (behind) and a negative lag is service taken early
 * (ahead). A flow's fluid share therefore grows only while it has bytes
 * that the fluid has not yet served. When a flow with F_i = A_i = Q_i gets
 * a new frame, its counts restart at zero.
 *
 * F_i is kept with FLUID_FRAC_BITS fraction bits and rounded down at most
 * once per grant and drain point. A violation is reported only when the lag
 * is outside the bound for every exact value that the roundings allow, so
 * a lag within n x 2^-32 bytes of the bound after n roundings passes.
 * Integer weights are used as given. An inverse weight x (the programmed
 * UQ16.16 value) becomes the weight floor(2^58 / x), whose relative error is
 * below 2^-33 for every x that the block accepts. A tenant's weights must
 * add up to less than 2^74.
 */
#define FLUID_FRAME_MAX  9216u
#define FLUID_FRAC_BITS  32
#define FLUID_WEIGHT_MAX (UINT64_C(1) << 58)
#define FLUID_INV_SCALE  58

typedef struct fluid_check fluid_check_t;

/* One lag that broke the bound */
typedef struct {
  uint64_t grant;  /* grant number, from 1 */
  uint32_t flow;
  uint32_t tenant;
  int      ahead;  /* 1 when the flow was ahead of its share */
  double   lag;    /* bytes, signed as above */
  double   excess; /* bytes beyond FLUID_FRAME_MAX */
} fluid_violation_t;

/* Per-flow summary over the whole run */
typedef struct {
  uint64_t grants;
  uint64_t bytes;
  uint64_t violations;
  double   worst_behind; /* largest positive lag, bytes */
  double   worst_ahead;  /* largest negative lag as a positive number */
} fluid_flow_stats_t;

/* Return codes */
#define FLUID_OK        0
#define FLUID_VIOLATION 1
#define FLUID_ERR_ARG   -1 /* id out of range or weight zero */
#define FLUID_ERR_STATE -2 /* grant larger than the flow's backlog */

/* ----------------------------------------------------------------------------
 * Checker calls
 * ----------------------------------------------------------------------------
 */
fluid_check_t *fluid_create(uint32_t flows, uint32_t tenants);
void fluid_destroy(fluid_check_t *fc);

/* Sets a flow's tenant and weight. A backlogged flow that changes tenant
 * ends its backlog period in the old tenant and starts a new one in the new
 * tenant. A new weight on a backlogged flow applies from the next grant and
 * keeps the lag. */
int fluid_set_flow(fluid_check_t *fc, uint32_t flow, uint32_t tenant, uint64_t weight);
int fluid_set_flow_inverse(fluid_check_t *fc, uint32_t flow, uint32_t tenant,
                           uint32_t inv_weight);

/* Queue-manager view. fluid_arrive adds one frame. fluid_backlog marks a flow
 * as holding an unbounded backlog until it is called again with on = 0, and
 * suits flows that never run dry in a test. Either must be called when the
 * block sees the change, at the visibility cycle of the event, and in cycle
 * order with the grants. */
int fluid_backlog(fluid_check_t *fc, uint32_t flow, int on);
int fluid_arrive(fluid_check_t *fc, uint32_t flow, uint32_t len);

/* One grant, applied at its decision cycle and checked. Returns
 * FLUID_VIOLATION when any lag of the tenant breaks the bound after it. */
int fluid_grant(fluid_check_t *fc, uint32_t flow, uint32_t len);

/* Results */
uint64_t fluid_grant_count(const fluid_check_t *fc);
uint64_t fluid_violation_count(const fluid_check_t *fc);
uint64_t fluid_error_count(const fluid_check_t *fc);
int fluid_first_violation(const fluid_check_t *fc, fluid_violation_t *out);
int fluid_flow_stats(const fluid_check_t *fc, uint32_t flow, fluid_flow_stats_t *out);
double fluid_lag(const fluid_check_t *fc, uint32_t flow);
void fluid_report(const fluid_check_t *fc, FILE *out, uint32_t worst_count);

/* ----------------------------------------------------------------------------
 * DPI-C entry points
 * ----------------------------------------------------------------------------
 * One checker instance per simulation. The 64-bit result is unsigned long
 * long, as Verilator declares longint unsigned. Import them as:
 *
 *   import "DPI-C" function int nmt_fluid_init(input int unsigned flows,
 *                                              input int unsigned tenants);
 *   import "DPI-C" function int nmt_fluid_flow(input int unsigned flow,
 *                                              input int unsigned tenant,
 *                                              input int unsigned inv_weight);
 *   import "DPI-C" function int nmt_fluid_flow_weight(input int unsigned flow,
 *                                                     input int unsigned tenant,
 *                                                     input int unsigned weight);
 *   import "DPI-C" function int nmt_fluid_backlog(input int unsigned flow,
 *                                                 input int on);
 *   import "DPI-C" function int nmt_fluid_arrive(input int unsigned flow,
 *                                                input int unsigned len);
 *   import "DPI-C" function int nmt_fluid_grant(input int unsigned flow,
 *                                               input int unsigned len);
 *   import "DPI-C" function longint unsigned nmt_fluid_violations();
 *   import "DPI-C" function int nmt_fluid_final(input int unsigned worst_count);
 *
 * Every call returns the codes above. nmt_fluid_final prints the report and
 * returns 0 only when no grant broke the bound and no call was in error. */
int nmt_fluid_init(uint32_t flows, uint32_t tenants);
int nmt_fluid_flow(uint32_t flow, uint32_t tenant, uint32_t inv_weight);
int nmt_fluid_flow_weight(uint32_t flow, uint32_t tenant, uint32_t weight);
int nmt_fluid_backlog(uint32_t flow, int on);
int nmt_fluid_arrive(uint32_t flow, uint32_t len);
int nmt_fluid_grant(uint32_t flow, uint32_t len);
unsigned long long nmt_fluid_violations(void);
int nmt_fluid_final(uint32_t worst_count);

#ifdef __cplusplus
}
#endif

#endif
