/* ============================================================================
 * bucket_check.c : token-bucket, class-rate and pacing conformance checker
 * ============================================================================
 */
#include "bucket_check.h"

#include <stdlib.h>
#include <string.h>

typedef __int128 s128;
typedef unsigned __int128 u128;

enum window_state { WINDOW_NONE = 0, WINDOW_ARMED, WINDOW_OPEN };

typedef struct {
  uint32_t rate;
  uint32_t burst;
  uint32_t frames;
  uint32_t backlogged;

  /* Interval bound */
  uint64_t bytes;
  int      have_low;
  s128     low;
  uint64_t low_time;
  uint64_t low_bytes;
  s128     worst;
  uint64_t grants;
  uint64_t total_bytes;
  uint64_t violations;

  /* Long-run window */
  int      window;
  int      window_broken;
  uint64_t window_start;
  uint64_t window_end;
  uint64_t window_bytes;
} meter_t;

typedef struct {
  int      added;
  int      backlogged;
  uint32_t tenant;
  uint32_t inv_rate;
  u128     release;

  uint64_t grants;
  uint64_t violations;
  s128     worst_early;
  uint64_t worst_late;
} flow_t;

struct bucket_check {
  uint32_t  flows;
  uint32_t  tenants;
  flow_t   *flow;
  meter_t  *tenant;
  uint32_t *tenant_class;
  meter_t   cls[BUCKET_CLASSES];

  uint64_t grants;
  uint64_t violations;
  uint64_t errors;

  int                have_first;
  bucket_violation_t first;
};

static const double rate_unit = (double)(UINT64_C(1) << BUCKET_RATE_FRAC);
static const double pace_unit = (double)(UINT64_C(1) << BUCKET_PACE_FRAC);

static int fail(bucket_check_t *bc, int code) {
  if (bc) bc->errors++;
  return code;
}

static meter_t *meter_of(bucket_check_t *bc, int meter, uint32_t id) {
  if (meter == BUCKET_TENANT && id < bc->tenants) return &bc->tenant[id];
  if (meter == BUCKET_CLASS && id < BUCKET_CLASSES) return &bc->cls[id];
  return NULL;
}

static void record_first(bucket_check_t *bc, const bucket_violation_t *v) {
  bc->violations++;
  if (bc->have_first) return;
  bc->have_first = 1;
  bc->first = *v;
}

/* ----------------------------------------------------------------------------
 * Meters
 * ----------------------------------------------------------------------------
 */
static void meter_restart(meter_t *m, uint32_t rate, uint32_t burst, uint32_t frames) {
  m->rate = rate;
  m->burst = burst;
  m->frames = frames;
  m->bytes = 0;
  m->have_low = 0;
  m->window = WINDOW_NONE;
  m->window_broken = 0;
}

static void meter_backlog(meter_t *m, int delta) {
  if (delta < 0 && m->backlogged) m->backlogged--;
  if (delta > 0) m->backlogged++;
  if (!m->backlogged && m->window != WINDOW_NONE) m->window_broken = 1;
}

static void meter_grant(bucket_check_t *bc, meter_t *m, int meter, uint32_t id, uint32_t len,
                        uint64_t time) {
  s128 before;
  s128 after;
  s128 allowance;
  s128 excess;

  m->grants++;
  m->total_bytes += len;

  /* Long-run window */
  if (m->window == WINDOW_ARMED) {
    m->window = WINDOW_OPEN;
    m->window_start = time;
    m->window_end = time;
    m->window_bytes = 0;
  } else if (m->window == WINDOW_OPEN) {
    m->window_end = time;
    m->window_bytes += len;
  }

  if (!m->rate) return;

  /* Interval bound against the lowest earlier start */
  before = ((s128)m->bytes << BUCKET_RATE_FRAC) - (s128)m->rate * (s128)time;
  if (!m->have_low || before < m->low) {
    m->have_low = 1;
    m->low = before;
    m->low_time = time;
    m->low_bytes = m->bytes;
  }
  m->bytes += len;
  after = ((s128)m->bytes << BUCKET_RATE_FRAC) - (s128)m->rate * (s128)time;
  allowance = (s128)m->rate + ((s128)((uint64_t)m->burst + (uint64_t)m->frames * BUCKET_FRAME_MAX)
                               << BUCKET_RATE_FRAC);
  excess = after - m->low - allowance;
  if (m->grants == 1 || excess > m->worst) m->worst = excess;
  if (excess <= 0) return;

  m->violations++;
  {
    bucket_violation_t v = {BUCKET_SHAPE, meter, id, bc->grants, m->low_time, time,
                            m->bytes - m->low_bytes, (double)excess / rate_unit};

    record_first(bc, &v);
  }
}

/* ----------------------------------------------------------------------------
 * Setup
 * ----------------------------------------------------------------------------
 */
bucket_check_t *bucket_create(uint32_t flows, uint32_t tenants) {
  bucket_check_t *bc;

  if (flows == 0 || tenants == 0) return NULL;
  bc = (bucket_check_t *)calloc(1, sizeof(*bc));
  if (!bc) return NULL;
  bc->flows = flows;
  bc->tenants = tenants;
  bc->flow = (flow_t *)calloc(flows, sizeof(flow_t));
  bc->tenant = (meter_t *)calloc(tenants, sizeof(meter_t));
  bc->tenant_class = (uint32_t *)calloc(tenants, sizeof(uint32_t));
  if (!bc->flow || !bc->tenant || !bc->tenant_class) {
    bucket_destroy(bc);
    return NULL;
  }
  return bc;
}

void bucket_destroy(bucket_check_t *bc) {
  if (!bc) return;
  free(bc->flow);
  free(bc->tenant);
  free(bc->tenant_class);
  free(bc);
}

int bucket_set_tenant(bucket_check_t *bc, uint32_t tenant, uint32_t class_id, uint32_t rate,
                      uint32_t burst) {
  meter_t *m;

  if (!bc || tenant >= bc->tenants || class_id >= BUCKET_CLASSES) return fail(bc, BUCKET_ERR_ARG);
  m = &bc->tenant[tenant];

  /* Backlog moves with the tenant to its new class */
  if (bc->tenant_class[tenant] != class_id && m->backlogged) {
    meter_t *old_class = &bc->cls[bc->tenant_class[tenant]];
    meter_t *new_class = &bc->cls[class_id];

    for (uint32_t k = 0; k < m->backlogged; k++) {
      meter_backlog(old_class, -1);
      meter_backlog(new_class, 1);
    }
  }
  bc->tenant_class[tenant] = class_id;
  if (m->rate != rate || m->burst != burst) meter_restart(m, rate, burst, BUCKET_TENANT_FRAMES);
  m->frames = BUCKET_TENANT_FRAMES;
  return BUCKET_OK;
}

int bucket_set_class(bucket_check_t *bc, uint32_t class_id, uint32_t rate, uint32_t burst,
                     uint32_t frames) {
  meter_t *m;

  if (!bc || class_id >= BUCKET_CLASSES) return fail(bc, BUCKET_ERR_ARG);
  m = &bc->cls[class_id];
  if (m->rate != rate || m->burst != burst || m->frames != frames)
    meter_restart(m, rate, burst, frames);
  return BUCKET_OK;
}

int bucket_add_flow(bucket_check_t *bc, uint32_t flow, uint32_t tenant, uint32_t inv_rate) {
  flow_t *f;

  if (!bc || flow >= bc->flows || tenant >= bc->tenants) return fail(bc, BUCKET_ERR_ARG);
  f = &bc->flow[flow];
  if (f->added && f->backlogged) {
    meter_backlog(&bc->tenant[f->tenant], -1);
    meter_backlog(&bc->cls[bc->tenant_class[f->tenant]], -1);
  }
  f->added = 1;
  f->backlogged = 0;
  f->tenant = tenant;
  f->inv_rate = inv_rate;
  f->release = 0;
  return BUCKET_OK;
}

int bucket_move_flow(bucket_check_t *bc, uint32_t flow, uint32_t tenant) {
  flow_t *f;

  if (!bc || flow >= bc->flows || tenant >= bc->tenants) return fail(bc, BUCKET_ERR_ARG);
  f = &bc->flow[flow];
  if (!f->added) return fail(bc, BUCKET_ERR_STATE);
  if (f->backlogged && f->tenant != tenant) {
    meter_backlog(&bc->tenant[f->tenant], -1);
    meter_backlog(&bc->cls[bc->tenant_class[f->tenant]], -1);
    meter_backlog(&bc->tenant[tenant], 1);
    meter_backlog(&bc->cls[bc->tenant_class[tenant]], 1);
  }
  f->tenant = tenant;
  return BUCKET_OK;
}

int bucket_set_pacing(bucket_check_t *bc, uint32_t flow, uint32_t inv_rate) {
  if (!bc || flow >= bc->flows) return fail(bc, BUCKET_ERR_ARG);
  if (!bc->flow[flow].added) return fail(bc, BUCKET_ERR_STATE);
  bc->flow[flow].inv_rate = inv_rate;
  return BUCKET_OK;
}

int bucket_backlog(bucket_check_t *bc, uint32_t flow, int on, uint64_t time_ns,
                   uint32_t time_frac) {
  flow_t *f;
  int     delta;

  if (!bc || flow >= bc->flows || time_frac >> BUCKET_TIME_FRAC) return fail(bc, BUCKET_ERR_ARG);
  f = &bc->flow[flow];
  if (!f->added) return fail(bc, BUCKET_ERR_STATE);
  on = on != 0;
  if (on == f->backlogged) return BUCKET_OK;

  /* A new backlog never banks pacing credit */
  if (on) {
    u128 now = ((u128)time_ns << BUCKET_PACE_FRAC) |
               ((u128)time_frac << (BUCKET_PACE_FRAC - BUCKET_TIME_FRAC));

    if (now > f->release) f->release = now;
  }
  f->backlogged = on;
  delta = on ? 1 : -1;
  meter_backlog(&bc->tenant[f->tenant], delta);
  meter_backlog(&bc->cls[bc->tenant_class[f->tenant]], delta);
  return BUCKET_OK;
}

/* ----------------------------------------------------------------------------
 * Grant
 * ----------------------------------------------------------------------------
 */
int bucket_grant(bucket_check_t *bc, uint32_t flow, uint32_t class_id, uint32_t len,
                 uint64_t time_ns) {
  flow_t  *f;
  uint64_t before;

  if (!bc || flow >= bc->flows || class_id >= BUCKET_CLASSES || len == 0 ||
      len > BUCKET_FRAME_MAX)
    return fail(bc, BUCKET_ERR_ARG);
  f = &bc->flow[flow];
  bc->grants++;
  if (!f->added) return fail(bc, BUCKET_ERR_STATE);
  before = bc->violations;

  /* Pacing: never before the release time */
  if (f->inv_rate) {
    u128 now = (u128)time_ns << BUCKET_PACE_FRAC;

    f->grants++;
    if (f->release > now) {
      s128 early = (s128)(f->release - now);

      f->violations++;
      if (early > f->worst_early) f->worst_early = early;
      {
        bucket_violation_t v = {BUCKET_PACE, 0, flow, bc->grants,
                                (uint64_t)(f->release >> BUCKET_PACE_FRAC), time_ns, len,
                                (double)early / pace_unit};

        record_first(bc, &v);
      }
    } else {
      u128     mask = ((u128)1 << BUCKET_PACE_FRAC) - 1;
      uint64_t due = (uint64_t)((f->release + mask) >> BUCKET_PACE_FRAC);

      if (time_ns - due > f->worst_late) f->worst_late = time_ns - due;
    }
    f->release += (u128)len * f->inv_rate;
  }

  meter_grant(bc, &bc->tenant[f->tenant], BUCKET_TENANT, f->tenant, len, time_ns);
  meter_grant(bc, &bc->cls[class_id], BUCKET_CLASS, class_id, len, time_ns);
  return bc->violations == before ? BUCKET_OK : BUCKET_VIOLATION;
}

/* ----------------------------------------------------------------------------
 * Long-run rate
 * ----------------------------------------------------------------------------
 */
int bucket_rate_mark(bucket_check_t *bc, int meter, uint32_t id) {
  meter_t *m = bc ? meter_of(bc, meter, id) : NULL;

  if (!m) return fail(bc, BUCKET_ERR_ARG);
  m->window = WINDOW_ARMED;
  m->window_broken = !m->backlogged;
  return BUCKET_OK;
}

int bucket_rate_check(bucket_check_t *bc, int meter, uint32_t id, uint32_t tolerance_ppm,
                      double *error_ppm) {
  meter_t *m = bc ? meter_of(bc, meter, id) : NULL;
  s128     expected;
  s128     measured;
  s128     error;

  if (!m || !m->rate) return fail(bc, BUCKET_ERR_ARG);
  if (m->window != WINDOW_OPEN || m->window_broken || m->window_end == m->window_start)
    return fail(bc, BUCKET_ERR_STATE);

  expected = (s128)m->rate * (s128)(m->window_end - m->window_start);
  measured = (s128)m->window_bytes << BUCKET_RATE_FRAC;
  error = measured - expected;
  if (error_ppm) *error_ppm = (double)error * 1e6 / (double)expected;

  /* The allowance of k frames must be at most half the tolerance */
  if ((s128)m->frames * BUCKET_FRAME_MAX * 2000000 * ((s128)1 << BUCKET_RATE_FRAC) >
      (s128)tolerance_ppm * expected)
    return fail(bc, BUCKET_ERR_STATE);

  if (error < 0) error = -error;
  return error * 1000000 > (s128)tolerance_ppm * expected ? BUCKET_VIOLATION : BUCKET_OK;
}

/* ----------------------------------------------------------------------------
 * Results
 * ----------------------------------------------------------------------------
 */
uint64_t bucket_violation_count(const bucket_check_t *bc) { return bc ? bc->violations : 0; }

uint64_t bucket_error_count(const bucket_check_t *bc) { return bc ? bc->errors : 0; }

int bucket_first_violation(const bucket_check_t *bc, bucket_violation_t *out) {
  if (!bc || !bc->have_first) return 0;
  *out = bc->first;
  return 1;
}

int bucket_meter_stats(const bucket_check_t *bc, int meter, uint32_t id,
                       bucket_meter_stats_t *out) {
  const meter_t *m = bc ? meter_of((bucket_check_t *)bc, meter, id) : NULL;

  if (!m) return BUCKET_ERR_ARG;
  out->grants = m->grants;
  out->bytes = m->total_bytes;
  out->violations = m->violations;
  out->worst = (double)m->worst / rate_unit;
  return BUCKET_OK;
}

int bucket_pace_stats(const bucket_check_t *bc, uint32_t flow, bucket_pace_stats_t *out) {
  const flow_t *f;

  if (!bc || flow >= bc->flows) return BUCKET_ERR_ARG;
  f = &bc->flow[flow];
  out->grants = f->grants;
  out->violations = f->violations;
  out->worst_early = (double)f->worst_early / pace_unit;
  out->worst_late = f->worst_late;
  return BUCKET_OK;
}

static void report_meter(FILE *out, const char *name, uint32_t id, const meter_t *m) {
  if (!m->rate || !m->grants) return;
  fprintf(out, "bucket: %s %u: %llu grants, %llu bytes, %llu violations, worst %+.3f bytes\n",
          name, id, (unsigned long long)m->grants, (unsigned long long)m->total_bytes,
          (unsigned long long)m->violations, (double)m->worst / rate_unit);
}

void bucket_report(const bucket_check_t *bc, FILE *out) {
  uint64_t paced = 0;
  uint64_t late = 0;

  if (!bc) return;
  fprintf(out, "bucket: %llu grants, %llu violations, %llu errors\n",
          (unsigned long long)bc->grants, (unsigned long long)bc->violations,
          (unsigned long long)bc->errors);
  for (uint32_t c = 0; c < BUCKET_CLASSES; c++) report_meter(out, "class", c, &bc->cls[c]);
  for (uint32_t t = 0; t < bc->tenants; t++) report_meter(out, "tenant", t, &bc->tenant[t]);
  for (uint32_t i = 0; i < bc->flows; i++) {
    paced += bc->flow[i].grants;
    if (bc->flow[i].worst_late > late) late = bc->flow[i].worst_late;
  }
  if (paced)
    fprintf(out, "bucket: %llu paced grants, latest %llu ns after release\n",
            (unsigned long long)paced, (unsigned long long)late);
  if (bc->have_first) {
    const bucket_violation_t *v = &bc->first;

    if (v->kind == BUCKET_SHAPE)
      fprintf(out,
              "bucket: first violation at grant %llu: %s %u sent %llu bytes in [%llu, %llu] ns, "
              "%.3f bytes over\n",
              (unsigned long long)v->grant, v->meter == BUCKET_CLASS ? "class" : "tenant", v->id,
              (unsigned long long)v->bytes, (unsigned long long)v->start,
              (unsigned long long)v->end, v->excess);
    else
      fprintf(out,
              "bucket: first violation at grant %llu: flow %u granted at %llu ns, %.3f ns early\n",
              (unsigned long long)v->grant, v->id, (unsigned long long)v->end, v->excess);
  }
}

/* ----------------------------------------------------------------------------
 * DPI-C entry points
 * ----------------------------------------------------------------------------
 */
static bucket_check_t *dpi_checker;

int nmt_bucket_init(uint32_t flows, uint32_t tenants) {
  bucket_destroy(dpi_checker);
  dpi_checker = bucket_create(flows, tenants);
  return dpi_checker ? BUCKET_OK : BUCKET_ERR_ARG;
}

int nmt_bucket_tenant(uint32_t tenant, uint32_t class_id, uint32_t rate, uint32_t burst) {
  return bucket_set_tenant(dpi_checker, tenant, class_id, rate, burst);
}

int nmt_bucket_class(uint32_t class_id, uint32_t rate, uint32_t burst, uint32_t frames) {
  return bucket_set_class(dpi_checker, class_id, rate, burst, frames);
}

int nmt_bucket_add_flow(uint32_t flow, uint32_t tenant, uint32_t inv_rate) {
  return bucket_add_flow(dpi_checker, flow, tenant, inv_rate);
}

int nmt_bucket_move_flow(uint32_t flow, uint32_t tenant) {
  return bucket_move_flow(dpi_checker, flow, tenant);
}

int nmt_bucket_pacing(uint32_t flow, uint32_t inv_rate) {
  return bucket_set_pacing(dpi_checker, flow, inv_rate);
}

int nmt_bucket_backlog(uint32_t flow, int on, unsigned long long time_ns, uint32_t time_frac) {
  return bucket_backlog(dpi_checker, flow, on, time_ns, time_frac);
}

int nmt_bucket_grant(uint32_t flow, uint32_t class_id, uint32_t len,
                     unsigned long long time_ns) {
  return bucket_grant(dpi_checker, flow, class_id, len, time_ns);
}

int nmt_bucket_rate_mark(int meter, uint32_t id) {
  return bucket_rate_mark(dpi_checker, meter, id);
}

int nmt_bucket_rate_check(int meter, uint32_t id, uint32_t tolerance_ppm) {
  double error_ppm = 0;
  int    rc = bucket_rate_check(dpi_checker, meter, id, tolerance_ppm, &error_ppm);

  printf("bucket: %s %u long-run rate %+.1f ppm against %u ppm: %s\n",
         meter == BUCKET_CLASS ? "class" : "tenant", id, error_ppm, tolerance_ppm,
         rc == BUCKET_OK ? "pass" : rc == BUCKET_VIOLATION ? "FAIL" : "cannot decide");
  return rc;
}

unsigned long long nmt_bucket_violations(void) { return bucket_violation_count(dpi_checker); }

int nmt_bucket_final(void) {
  if (!dpi_checker) {
    printf("bucket: checker was never initialized\n");
    return BUCKET_ERR_STATE;
  }
  bucket_report(dpi_checker, stdout);
  if (dpi_checker->errors) return BUCKET_ERR_STATE;
  return dpi_checker->violations ? BUCKET_VIOLATION : BUCKET_OK;
}
