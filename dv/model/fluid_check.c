/* ============================================================================
 * fluid_check.c : fluid fair-share checker for flows within tenants
 * ============================================================================
 */
#include "fluid_check.h"

#include <stdlib.h>
#include <string.h>

typedef __int128 s128;
typedef unsigned __int128 u128;

#define NONE UINT32_MAX

typedef struct {
  uint32_t prev;
  uint32_t next;
} link_t;

typedef struct {
  uint32_t tenant;
  uint64_t weight;
  int      configured;
  int      unbounded;
  uint64_t queued;

  /* Fluid and backlog list membership */
  int    in_fluid;
  int    in_backlog;
  link_t fluid_link;
  link_t backlog_link;

  /* Current fluid period, fixed point */
  u128     fluid;
  u128     actual;
  uint64_t roundings;

  /* Whole run */
  uint64_t grants;
  uint64_t bytes;
  uint64_t violations;
  s128     worst_behind;
  s128     worst_ahead;
} flow_t;

typedef struct {
  uint32_t fluid_head;
  uint32_t backlog_head;
  u128     weight_sum;
} tenant_t;

struct fluid_check {
  uint32_t  flows;
  uint32_t  tenants;
  flow_t   *flow;
  tenant_t *tenant;

  uint64_t grants;
  uint64_t violations;
  uint64_t errors;

  int               have_first;
  fluid_violation_t first;
};

static const s128 frame_limit = (s128)FLUID_FRAME_MAX << FLUID_FRAC_BITS;

static double to_bytes(s128 value) {
  return (double)value / (double)((uint64_t)1 << FLUID_FRAC_BITS);
}

static int is_backlogged(const flow_t *f) { return f->unbounded || f->queued > 0; }

/* Bytes the fluid may still serve, or zero for an unbounded flow */
static u128 fluid_left(const flow_t *f) {
  u128 arrived = f->actual + ((u128)f->queued << FLUID_FRAC_BITS);

  return arrived > f->fluid ? arrived - f->fluid : 0;
}

/* ----------------------------------------------------------------------------
 * Per-tenant lists
 * ----------------------------------------------------------------------------
 */
static link_t *link_of(fluid_check_t *fc, uint32_t id, int backlog) {
  return backlog ? &fc->flow[id].backlog_link : &fc->flow[id].fluid_link;
}

static void list_insert(fluid_check_t *fc, uint32_t *head, uint32_t id, int backlog) {
  link_t *l = link_of(fc, id, backlog);

  l->prev = NONE;
  l->next = *head;
  if (*head != NONE) link_of(fc, *head, backlog)->prev = id;
  *head = id;
}

static void list_remove(fluid_check_t *fc, uint32_t *head, uint32_t id, int backlog) {
  link_t *l = link_of(fc, id, backlog);

  if (l->prev != NONE)
    link_of(fc, l->prev, backlog)->next = l->next;
  else
    *head = l->next;
  if (l->next != NONE) link_of(fc, l->next, backlog)->prev = l->prev;
  l->prev = NONE;
  l->next = NONE;
}

static void fluid_enter(fluid_check_t *fc, uint32_t id) {
  flow_t   *f = &fc->flow[id];
  tenant_t *t = &fc->tenant[f->tenant];

  /* A flow that comes back from outside the fluid starts a new period */
  if (!f->in_backlog && f->fluid == f->actual) {
    f->fluid = 0;
    f->actual = 0;
    f->roundings = 0;
  }
  list_insert(fc, &t->fluid_head, id, 0);
  t->weight_sum += f->weight;
  f->in_fluid = 1;
}

static void fluid_leave(fluid_check_t *fc, uint32_t id) {
  flow_t   *f = &fc->flow[id];
  tenant_t *t = &fc->tenant[f->tenant];

  list_remove(fc, &t->fluid_head, id, 0);
  t->weight_sum -= f->weight;
  f->in_fluid = 0;
}

/* Brings both list memberships in line with the flow's state */
static void update_lists(fluid_check_t *fc, uint32_t id) {
  flow_t   *f = &fc->flow[id];
  tenant_t *t = &fc->tenant[f->tenant];
  int       backlog = is_backlogged(f);
  int       fluid;

  fluid = f->unbounded || fluid_left(f) > 0;

  if (fluid && !f->in_fluid) fluid_enter(fc, id);
  if (!fluid && f->in_fluid) fluid_leave(fc, id);
  if (backlog && !f->in_backlog) list_insert(fc, &t->backlog_head, id, 1);
  if (!backlog && f->in_backlog) list_remove(fc, &t->backlog_head, id, 1);
  f->in_backlog = backlog;
}

/* ----------------------------------------------------------------------------
 * Setup
 * ----------------------------------------------------------------------------
 */
fluid_check_t *fluid_create(uint32_t flows, uint32_t tenants) {
  fluid_check_t *fc;

  if (flows == 0 || tenants == 0) return NULL;
  fc = (fluid_check_t *)calloc(1, sizeof(*fc));
  if (!fc) return NULL;
  fc->flows = flows;
  fc->tenants = tenants;
  fc->flow = (flow_t *)calloc(flows, sizeof(flow_t));
  fc->tenant = (tenant_t *)calloc(tenants, sizeof(tenant_t));
  if (!fc->flow || !fc->tenant) {
    fluid_destroy(fc);
    return NULL;
  }
  for (uint32_t i = 0; i < flows; i++) {
    fc->flow[i].fluid_link.prev = NONE;
    fc->flow[i].fluid_link.next = NONE;
    fc->flow[i].backlog_link.prev = NONE;
    fc->flow[i].backlog_link.next = NONE;
  }
  for (uint32_t i = 0; i < tenants; i++) {
    fc->tenant[i].fluid_head = NONE;
    fc->tenant[i].backlog_head = NONE;
  }
  return fc;
}

void fluid_destroy(fluid_check_t *fc) {
  if (!fc) return;
  free(fc->flow);
  free(fc->tenant);
  free(fc);
}

int fluid_set_flow(fluid_check_t *fc, uint32_t flow, uint32_t tenant, uint64_t weight) {
  flow_t *f;

  if (!fc || flow >= fc->flows || tenant >= fc->tenants || weight == 0 ||
      weight > FLUID_WEIGHT_MAX) {
    if (fc) fc->errors++;
    return FLUID_ERR_ARG;
  }
  f = &fc->flow[flow];

  /* Leave the old tenant's lists, then join the new one's. A move starts a
   * new period, and a new weight on its own keeps the lag. */
  if (f->in_fluid) fluid_leave(fc, flow);
  if (f->in_backlog) list_remove(fc, &fc->tenant[f->tenant].backlog_head, flow, 1);
  if (f->tenant != tenant) {
    f->fluid = 0;
    f->actual = 0;
    f->roundings = 0;
  }
  f->in_backlog = 0;
  f->tenant = tenant;
  f->weight = weight;
  f->configured = 1;
  update_lists(fc, flow);
  return FLUID_OK;
}

int fluid_set_flow_inverse(fluid_check_t *fc, uint32_t flow, uint32_t tenant,
                           uint32_t inv_weight) {
  if (inv_weight == 0) {
    if (fc) fc->errors++;
    return FLUID_ERR_ARG;
  }
  return fluid_set_flow(fc, flow, tenant, (UINT64_C(1) << FLUID_INV_SCALE) / inv_weight);
}

int fluid_backlog(fluid_check_t *fc, uint32_t flow, int on) {
  if (!fc || flow >= fc->flows || !fc->flow[flow].configured) {
    if (fc) fc->errors++;
    return FLUID_ERR_ARG;
  }
  fc->flow[flow].unbounded = on != 0;
  update_lists(fc, flow);
  return FLUID_OK;
}

int fluid_arrive(fluid_check_t *fc, uint32_t flow, uint32_t len) {
  if (!fc || flow >= fc->flows || !fc->flow[flow].configured || len == 0 ||
      len > FLUID_FRAME_MAX) {
    if (fc) fc->errors++;
    return FLUID_ERR_ARG;
  }
  fc->flow[flow].queued += len;
  update_lists(fc, flow);
  return FLUID_OK;
}

/* ----------------------------------------------------------------------------
 * Grant
 * ----------------------------------------------------------------------------
 */
/* The fluid is rounded down, so the exact lag lies between the computed lag
 * and the computed lag plus one unit per rounding. Only a lag outside the
 * bound for every value in that range counts as a violation. */
static void record(fluid_check_t *fc, uint32_t id) {
  flow_t *f = &fc->flow[id];
  s128    lag = (s128)f->fluid - (s128)f->actual;
  s128    behind = lag;
  s128    ahead = -lag - (s128)f->roundings;

  if (behind > f->worst_behind) f->worst_behind = behind;
  if (ahead > f->worst_ahead) f->worst_ahead = ahead;
  if (behind <= frame_limit && ahead <= frame_limit) return;

  f->violations++;
  fc->violations++;
  if (fc->have_first) return;
  fc->have_first = 1;
  fc->first.grant = fc->grants;
  fc->first.flow = id;
  fc->first.tenant = f->tenant;
  fc->first.ahead = ahead > frame_limit;
  fc->first.lag = to_bytes(lag);
  fc->first.excess = to_bytes((ahead > frame_limit ? ahead : behind) - frame_limit);
}

/* Shares L bytes of tenant service among the flows in the fluid. A bounded
 * flow leaves at the point where its fluid service reaches the bytes that
 * have arrived for it, and the rest is shared among the others. */
static void share(fluid_check_t *fc, tenant_t *t, uint32_t len) {
  u128 remaining = (u128)len << FLUID_FRAC_BITS;

  for (;;) {
    uint32_t drain = NONE;
    u128     drain_left = 0;
    flow_t  *d;
    u128     used;

    /* Bounded flow that runs dry first. A flow with more left than the
     * whole grant cannot run dry in it, and skipping it keeps the products
     * below within 128 bits. */
    for (uint32_t id = t->fluid_head; id != NONE; id = fc->flow[id].fluid_link.next) {
      flow_t *f = &fc->flow[id];
      u128    left;

      if (f->unbounded) continue;
      left = fluid_left(f);
      if (left > remaining) continue;
      if (drain == NONE || left * fc->flow[drain].weight < drain_left * f->weight) {
        drain = id;
        drain_left = left;
      }
    }
    if (drain == NONE) break;
    d = &fc->flow[drain];
    if (remaining * d->weight < drain_left * t->weight_sum) break;

    /* Serve every flow up to the drain point */
    used = drain_left * t->weight_sum / d->weight;
    for (uint32_t id = t->fluid_head; id != NONE; id = fc->flow[id].fluid_link.next) {
      flow_t *f = &fc->flow[id];

      if (id == drain) continue;
      f->fluid += drain_left * f->weight / d->weight;
      f->roundings++;
    }
    d->fluid += drain_left;
    fluid_leave(fc, drain);
    remaining -= used;
    if (t->fluid_head == NONE) return;
  }

  for (uint32_t id = t->fluid_head; id != NONE; id = fc->flow[id].fluid_link.next) {
    flow_t *f = &fc->flow[id];

    f->fluid += remaining * f->weight / t->weight_sum;
    f->roundings++;
  }
}

int fluid_grant(fluid_check_t *fc, uint32_t flow, uint32_t len) {
  flow_t   *granted;
  tenant_t *t;
  uint64_t  before;

  if (!fc || flow >= fc->flows || len == 0 || len > FLUID_FRAME_MAX) {
    if (fc) fc->errors++;
    return FLUID_ERR_ARG;
  }
  granted = &fc->flow[flow];
  fc->grants++;
  if (!granted->configured || !is_backlogged(granted) ||
      (!granted->unbounded && granted->queued < len)) {
    fc->errors++;
    return FLUID_ERR_STATE;
  }
  t = &fc->tenant[granted->tenant];

  share(fc, t, len);
  granted->actual += (u128)len << FLUID_FRAC_BITS;
  if (!granted->unbounded) granted->queued -= len;
  granted->grants++;
  granted->bytes += len;

  /* Lags of every backlogged flow of the tenant, the granted one included */
  before = fc->violations;
  record(fc, flow);
  for (uint32_t id = t->backlog_head; id != NONE; id = fc->flow[id].backlog_link.next)
    if (id != flow) record(fc, id);
  update_lists(fc, flow);
  return fc->violations == before ? FLUID_OK : FLUID_VIOLATION;
}

/* ----------------------------------------------------------------------------
 * Results
 * ----------------------------------------------------------------------------
 */
uint64_t fluid_grant_count(const fluid_check_t *fc) { return fc ? fc->grants : 0; }

uint64_t fluid_violation_count(const fluid_check_t *fc) { return fc ? fc->violations : 0; }

uint64_t fluid_error_count(const fluid_check_t *fc) { return fc ? fc->errors : 0; }

int fluid_first_violation(const fluid_check_t *fc, fluid_violation_t *out) {
  if (!fc || !fc->have_first) return 0;
  *out = fc->first;
  return 1;
}

int fluid_flow_stats(const fluid_check_t *fc, uint32_t flow, fluid_flow_stats_t *out) {
  const flow_t *f;

  if (!fc || flow >= fc->flows) return FLUID_ERR_ARG;
  f = &fc->flow[flow];
  out->grants = f->grants;
  out->bytes = f->bytes;
  out->violations = f->violations;
  out->worst_behind = to_bytes(f->worst_behind);
  out->worst_ahead = to_bytes(f->worst_ahead);
  return FLUID_OK;
}

double fluid_lag(const fluid_check_t *fc, uint32_t flow) {
  const flow_t *f;

  if (!fc || flow >= fc->flows) return 0.0;
  f = &fc->flow[flow];
  return to_bytes((s128)f->fluid - (s128)f->actual);
}

static const flow_t *sort_flows;

static s128 worst_of(const flow_t *f) {
  return f->worst_behind > f->worst_ahead ? f->worst_behind : f->worst_ahead;
}

static int by_worst(const void *a, const void *b) {
  s128 wa = worst_of(&sort_flows[*(const uint32_t *)a]);
  s128 wb = worst_of(&sort_flows[*(const uint32_t *)b]);

  return wa < wb ? 1 : wa > wb ? -1 : 0;
}

void fluid_report(const fluid_check_t *fc, FILE *out, uint32_t worst_count) {
  s128      behind_all = 0;
  s128      ahead_all = 0;
  uint32_t  behind_flow = 0;
  uint32_t  ahead_flow = 0;
  uint32_t *order;
  uint32_t  count = 0;

  if (!fc) return;
  for (uint32_t i = 0; i < fc->flows; i++) {
    if (fc->flow[i].worst_behind > behind_all) {
      behind_all = fc->flow[i].worst_behind;
      behind_flow = i;
    }
    if (fc->flow[i].worst_ahead > ahead_all) {
      ahead_all = fc->flow[i].worst_ahead;
      ahead_flow = i;
    }
  }
  fprintf(out, "fluid: %llu grants, %llu violations, %llu errors\n",
          (unsigned long long)fc->grants, (unsigned long long)fc->violations,
          (unsigned long long)fc->errors);
  fprintf(out,
          "fluid: worst behind %.3f bytes (flow %u), worst ahead %.3f bytes (flow %u), "
          "bound %u\n",
          to_bytes(behind_all), behind_flow, to_bytes(ahead_all), ahead_flow, FLUID_FRAME_MAX);
  if (fc->have_first)
    fprintf(out,
            "fluid: first violation at grant %llu: flow %u tenant %u %s by %.3f bytes, "
            "excess %.3f\n",
            (unsigned long long)fc->first.grant, fc->first.flow, fc->first.tenant,
            fc->first.ahead ? "ahead" : "behind", fc->first.ahead ? -fc->first.lag : fc->first.lag,
            fc->first.excess);

  /* Violating flows, worst first */
  if (!worst_count || !fc->violations) return;
  order = (uint32_t *)malloc(sizeof(uint32_t) * fc->flows);
  if (!order) return;
  for (uint32_t i = 0; i < fc->flows; i++)
    if (fc->flow[i].violations) order[count++] = i;
  sort_flows = fc->flow;
  qsort(order, count, sizeof(uint32_t), by_worst);
  for (uint32_t n = 0; n < count && n < worst_count; n++) {
    const flow_t *f = &fc->flow[order[n]];

    fprintf(out, "fluid: flow %u: %llu violations, behind %.3f, ahead %.3f\n", order[n],
            (unsigned long long)f->violations, to_bytes(f->worst_behind),
            to_bytes(f->worst_ahead));
  }
  free(order);
}

/* ----------------------------------------------------------------------------
 * DPI-C entry points
 * ----------------------------------------------------------------------------
 */
static fluid_check_t *dpi_checker;

int nmt_fluid_init(uint32_t flows, uint32_t tenants) {
  fluid_destroy(dpi_checker);
  dpi_checker = fluid_create(flows, tenants);
  return dpi_checker ? FLUID_OK : FLUID_ERR_ARG;
}

int nmt_fluid_flow(uint32_t flow, uint32_t tenant, uint32_t inv_weight) {
  return fluid_set_flow_inverse(dpi_checker, flow, tenant, inv_weight);
}

int nmt_fluid_flow_weight(uint32_t flow, uint32_t tenant, uint32_t weight) {
  return fluid_set_flow(dpi_checker, flow, tenant, weight);
}

int nmt_fluid_backlog(uint32_t flow, int on) { return fluid_backlog(dpi_checker, flow, on); }

int nmt_fluid_arrive(uint32_t flow, uint32_t len) { return fluid_arrive(dpi_checker, flow, len); }

int nmt_fluid_grant(uint32_t flow, uint32_t len) { return fluid_grant(dpi_checker, flow, len); }

unsigned long long nmt_fluid_violations(void) { return fluid_violation_count(dpi_checker); }

int nmt_fluid_final(uint32_t worst_count) {
  if (!dpi_checker) {
    printf("fluid: checker was never initialized\n");
    return FLUID_ERR_STATE;
  }
  fluid_report(dpi_checker, stdout, worst_count);
  if (dpi_checker->errors) return FLUID_ERR_STATE;
  return dpi_checker->violations ? FLUID_VIOLATION : FLUID_OK;
}
