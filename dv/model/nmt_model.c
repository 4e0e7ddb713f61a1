/* ============================================================================
 * nmt_model.c : transaction-level reference model of Normanton-TM
 * ============================================================================
 */
#include "nmt_model.h"

#include "bucket_check.h"
#include "fluid_check.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef __int128 s128;
typedef unsigned __int128 u128;

#define NONE       UINT32_MAX
#define KEY_MASK   0xffffffu
#define KEY_HALF   0x800000u
#define TAG_FRAC   16
#define TIME_FRAC  16
#define REL_FRAC   22
#define RATE_FRAC  26
#define SIGMA_FRAC 24

/* Steps of one cycle, in the order of section 7.2 */
enum step {
  STEP_BEGIN = 0,
  STEP_REGISTER,
  STEP_COMMAND,
  STEP_REFILL,
  STEP_RELEASE,
  STEP_EVENT,
  STEP_COMPLETION,
  STEP_DECISION
};

enum input_kind {
  IN_INCREMENT,
  IN_ENABLE,
  IN_CLASS,
  IN_PAUSE,
  IN_COMMAND,
  IN_EVENT,
  IN_COMPLETION,
  IN_CLEAR
};

/* ----------------------------------------------------------------------------
 * State
 * ----------------------------------------------------------------------------
 */
typedef struct {
  int      state;
  int      removal_pending;
  uint32_t tenant;
  uint32_t rebase_from;
  uint32_t inv_weight;
  uint64_t start;
  uint64_t finish;
  uint32_t len;
  uint32_t inv_rate;
  u128     release;
  uint64_t listed_seq;
  uint64_t release_entry;
  uint32_t deferring_tenant;
  uint32_t prev;
  uint32_t next;
} mflow_t;

typedef struct {
  int      state;
  uint32_t cls;
  uint32_t inv_weight;
  uint32_t sigma;
  uint32_t rate;
  uint32_t inv_rate;
  uint32_t burst;
  s128     tokens;
  u128     fill_time;
  uint64_t vtime;
  uint64_t start;
  uint64_t finish;
  uint32_t head;
  uint64_t listed_seq;
  uint64_t release_entry;
  u128     grant_release;
  uint32_t deferred_flow;
  uint64_t refill_due;
  uint32_t flow_first;
  uint64_t weight_sum;
  uint32_t flow_count;
  uint32_t prev;
  uint32_t next;
  uint64_t outcome_listed;
} mtenant_t;

typedef struct {
  uint64_t cycle;
  uint32_t len;
} charge_t;

typedef struct {
  int      enabled;
  int      paused;
  int      shaping;
  uint32_t sigma;
  uint32_t rate;
  uint32_t burst;
  uint32_t limit;
  s128     tokens;
  uint32_t inflight;
  uint64_t decisions;
  uint64_t history[NMT_D_V + 1];
  uint64_t last_w;
  uint32_t tenant_first;
  uint64_t weight_sum;
  uint64_t last_decision;

  /* Charges waiting to land, in decision order */
  charge_t *charges;
  uint32_t  charge_head;
  uint32_t  charge_count;
  uint32_t  charge_size;
} mclass_t;

typedef struct {
  int      tenant_entry;
  uint32_t id;
  u128     release;
  uint64_t due_ns;
  uint64_t stamp;
  uint64_t due_cycle;
  uint32_t ahead;
} rentry_t;

typedef struct {
  uint64_t cycle;
  int      step;
  uint64_t seq;
  int      kind;
  uint32_t arg[9];
  int      result;
  int      done;
} input_t;

typedef struct {
  uint32_t tenant;
  uint64_t due;
} refill_t;

/* A release waiting for the decision after it, for the release bound */
typedef struct {
  int      tenant_entry;
  uint32_t id;
  uint32_t cls;
  uint64_t due_ns;
  uint32_t ahead;
  uint64_t due_cycle;
  uint64_t visible;
} armed_t;

/* A release chosen by the decision after it, handed to the scoreboard */
typedef struct {
  int      tenant_entry;
  uint32_t id;
  uint64_t due_ns;
  uint32_t ahead;
  uint64_t visible;
  uint64_t decision;
  int      gate_held;
  int      fast_time;
  int64_t  late;
} bound_t;

#define NS_RING_SIZE (1u << 18)

typedef struct {
  uint32_t flows;
  uint32_t tenants;

  mflow_t   *flow;
  mtenant_t *tenant;
  mclass_t   cls[NMT_CLASSES];
  int        block_enabled;

  /* Cycle and step last run */
  uint64_t cycle;
  int      step;
  u128     time;
  uint32_t increment;
  uint32_t inc_history[4];
  uint64_t seq;
  uint32_t errors;

  /* Release list: not yet due (heap) and due (queue) */
  rentry_t *pending;
  uint32_t  pending_count;
  uint32_t  pending_size;
  rentry_t *due;
  uint32_t  due_head;
  uint32_t  due_count;
  uint32_t  due_size;
  uint64_t  last_release;
  int       have_release;

  /* Refills in flight, in start order */
  refill_t *refill;
  uint32_t  refill_head;
  uint32_t  refill_count;
  uint32_t  refill_size;

  /* Decision bookkeeping */
  uint64_t possible_since;
  uint64_t last_wait;
  uint64_t decisions;
  uint32_t dropped;

  /* Inputs that met a decision in its own cycle, for the pipeline tests */
  uint64_t event_cycle;
  uint64_t outcome_cycle;
  uint64_t meets[NMT_MEET_KINDS];

  /* Optional fluid-share checker fed in visibility order */
  fluid_check_t *fluid;
  uint64_t       fluid_failures;

  /* Optional token-bucket and pacing checker, fed with commands and events
   * in visibility order and with the design's grants by the scoreboard */
  bucket_check_t *bucket;
  uint64_t        bucket_failures;

  /* Release bound: whole ns of recent cycles, the last cycle in which each
   * class could not take part as the highest class, releases waiting for
   * their next decision and the ones that decision chose */
  uint64_t *ns_ring;
  uint64_t  last_fast;
  uint64_t  gate_broken[NMT_CLASSES];
  armed_t  *armed;
  uint32_t  armed_count;
  uint32_t  armed_size;
  bound_t   bound[2];
  uint32_t  bound_count;

  /* Posted inputs */
  input_t  *input;
  uint64_t  input_count;
  uint64_t  input_size;
  uint64_t *heap;
  uint64_t  heap_count;
  uint64_t  heap_size;
} model_t;

static model_t model;

/* ----------------------------------------------------------------------------
 * Keys, tags and time
 * ----------------------------------------------------------------------------
 */
static uint32_t key_of(uint64_t tag) { return (uint32_t)(tag >> TAG_FRAC) & KEY_MASK; }

static int key_le(uint32_t a, uint32_t b) { return ((b - a) & KEY_MASK) < KEY_HALF; }

static int key_lt(uint32_t a, uint32_t b) { return key_le(a, b) && a != b; }

/* F is later than V only when it leads by 1 to 2^38 + 2^16 - 1 raw units,
 * so that an old tag of a long-idle child never aliases. Not yet exercised
 * beyond leads inside that window. */
static int tag_later(uint64_t tag, uint64_t vtime) {
  uint64_t lead = tag - vtime;

  return lead >= 1 && lead < ((uint64_t)1 << 38) + ((uint64_t)1 << 16);
}

static uint64_t backlog_start(uint64_t finish, uint64_t vtime) {
  return tag_later(finish, vtime) ? finish : vtime;
}

/* Later of two virtual times, wrap-safe over half the tag range */
static uint64_t vtime_max(uint64_t a, uint64_t b) {
  return b - a - 1 < ((uint64_t)1 << 63) - 1 ? b : a;
}

static uint64_t length_tag(uint32_t len, uint32_t inv_weight) {
  return (uint64_t)len * inv_weight;
}

static uint64_t sigma_tag(uint32_t len, uint32_t sigma) {
  return ((uint64_t)len * sigma) >> (SIGMA_FRAC - TAG_FRAC);
}

static uint64_t now_ns(void) { return (uint64_t)(model.time >> TIME_FRAC); }

static u128 now_release(void) { return model.time << (REL_FRAC - TIME_FRAC); }

static uint64_t ceil_release(u128 release) {
  return (uint64_t)((release + (((u128)1 << REL_FRAC) - 1)) >> REL_FRAC);
}

/* Rebase of a reference tag between two parents */
static uint64_t rebase(uint64_t tag, uint64_t v_old, uint64_t v_new) {
  return v_new + (tag_later(tag, v_old) ? tag - v_old : 0);
}

static uint64_t weight_of(uint32_t inv_weight) {
  return (((uint64_t)1 << 32) + inv_weight - 1) / inv_weight;
}

/* Class virtual time seen now, D_V decisions behind */
static uint64_t class_vtime(const mclass_t *c) {
  if (c->decisions <= NMT_D_V) return 0;
  return c->history[(c->decisions - 1 - NMT_D_V) % (NMT_D_V + 1)];
}

/* ----------------------------------------------------------------------------
 * Lists
 * ----------------------------------------------------------------------------
 */
static void flow_list_insert(mtenant_t *t, uint32_t id) {
  mflow_t *f = &model.flow[id];

  f->prev = NONE;
  f->next = t->flow_first;
  if (t->flow_first != NONE) model.flow[t->flow_first].prev = id;
  t->flow_first = id;
}

static void flow_list_remove(mtenant_t *t, uint32_t id) {
  mflow_t *f = &model.flow[id];

  if (f->prev != NONE)
    model.flow[f->prev].next = f->next;
  else
    t->flow_first = f->next;
  if (f->next != NONE) model.flow[f->next].prev = f->prev;
  f->prev = NONE;
  f->next = NONE;
}

static void tenant_list_insert(mclass_t *c, uint32_t id) {
  mtenant_t *t = &model.tenant[id];

  t->prev = NONE;
  t->next = c->tenant_first;
  if (c->tenant_first != NONE) model.tenant[c->tenant_first].prev = id;
  c->tenant_first = id;
}

static void tenant_list_remove(mclass_t *c, uint32_t id) {
  mtenant_t *t = &model.tenant[id];

  if (t->prev != NONE)
    model.tenant[t->prev].next = t->next;
  else
    c->tenant_first = t->next;
  if (t->next != NONE) model.tenant[t->next].prev = t->prev;
  t->prev = NONE;
  t->next = NONE;
}

/* ----------------------------------------------------------------------------
 * Choice of section 6.3
 * ----------------------------------------------------------------------------
 * Both levels use the same rule over (S, F, listing time) triples: clamp V
 * up to the smallest S key, then take the smallest F key among the eligible
 * children, earlier listing first.
 */
typedef struct {
  uint64_t start;
  uint64_t finish;
  uint64_t seq;
} child_t;

static uint64_t clamp_vtime(uint64_t vtime, uint32_t min_start) {
  uint64_t whole = vtime >> TAG_FRAC;

  if (!key_lt(key_of(vtime), min_start)) return vtime;
  whole += (min_start - (uint32_t)whole) & KEY_MASK;
  return whole << TAG_FRAC;
}

static int better(const child_t *a, const child_t *b) {
  uint32_t fa = key_of(a->finish);
  uint32_t fb = key_of(b->finish);

  if (fa != fb) return key_lt(fa, fb);
  return a->seq < b->seq;
}

/* Flow that the choice would take with V = vtime, and the clamped V, without
 * changing anything. NONE when no flow is listed. */
static uint32_t best_flow(const mtenant_t *t, uint64_t vtime, uint64_t *clamped) {
  uint32_t best = NONE;
  uint32_t min_start = 0;
  int      first = 1;
  child_t  best_child = {0, 0, 0};

  for (uint32_t id = t->flow_first; id != NONE; id = model.flow[id].next) {
    uint32_t s = key_of(model.flow[id].start);

    if (first || key_lt(s, min_start)) min_start = s;
    first = 0;
  }
  *clamped = vtime;
  if (first) return NONE;
  vtime = clamp_vtime(vtime, min_start);
  *clamped = vtime;

  for (uint32_t id = t->flow_first; id != NONE; id = model.flow[id].next) {
    const mflow_t *f = &model.flow[id];
    child_t        c = {f->start, f->finish, f->listed_seq};

    if (!key_le(key_of(f->start), key_of(vtime))) continue;
    if (best == NONE || better(&c, &best_child)) {
      best = id;
      best_child = c;
    }
  }
  return best;
}

static uint32_t min_start_key(const mtenant_t *t) {
  uint32_t min_start = 0;
  int      first = 1;

  for (uint32_t id = t->flow_first; id != NONE; id = model.flow[id].next) {
    uint32_t s = key_of(model.flow[id].start);

    if (first || key_lt(s, min_start)) min_start = s;
    first = 0;
  }
  return min_start;
}

/* The choice of section 6.5: the clamp is kept in V_t and the chosen flow
 * leaves the list */
static uint32_t choose_flow(mtenant_t *t) {
  uint64_t clamped;
  uint32_t best = best_flow(t, t->vtime, &clamped);

  if (best == NONE) return NONE;
  t->vtime = clamped;
  flow_list_remove(t, best);
  return best;
}

static uint32_t choose_tenant(mclass_t *c, uint64_t *vtime) {
  uint32_t best = NONE;
  uint32_t min_start = 0;
  int      first = 1;
  child_t  best_child = {0, 0, 0};

  for (uint32_t id = c->tenant_first; id != NONE; id = model.tenant[id].next) {
    uint32_t s = key_of(model.tenant[id].start);

    if (first || key_lt(s, min_start)) min_start = s;
    first = 0;
  }
  if (first) return NONE;
  *vtime = clamp_vtime(*vtime, min_start);

  for (uint32_t id = c->tenant_first; id != NONE; id = model.tenant[id].next) {
    mtenant_t *t = &model.tenant[id];
    child_t    ch = {t->start, t->finish, t->listed_seq};

    if (!key_le(key_of(t->start), key_of(*vtime))) continue;
    if (best == NONE || better(&ch, &best_child)) {
      best = id;
      best_child = ch;
    }
  }
  tenant_list_remove(c, best);
  return best;
}

/* ----------------------------------------------------------------------------
 * Release list
 * ----------------------------------------------------------------------------
 * Entries are ordered by release key (the ceiling of the release time) and
 * then by stamp. Release horizons stay below 2^23 ns, so the full-width
 * ceiling orders them as the wrap-safe key does.
 */
static int entry_before(const rentry_t *a, const rentry_t *b) {
  if (a->due_ns != b->due_ns) return a->due_ns < b->due_ns;
  return a->stamp < b->stamp;
}

static void heap_push_entry(rentry_t entry) {
  uint32_t i;

  if (model.pending_count == model.pending_size) {
    model.pending_size = model.pending_size ? 2 * model.pending_size : 1024;
    model.pending = (rentry_t *)realloc(model.pending, model.pending_size * sizeof(rentry_t));
  }
  i = model.pending_count++;
  while (i && entry_before(&entry, &model.pending[(i - 1) / 2])) {
    model.pending[i] = model.pending[(i - 1) / 2];
    i = (i - 1) / 2;
  }
  model.pending[i] = entry;
}

static rentry_t heap_pop_entry(void) {
  rentry_t top = model.pending[0];
  rentry_t last = model.pending[--model.pending_count];
  uint32_t i = 0;

  for (;;) {
    uint32_t child = 2 * i + 1;

    if (child >= model.pending_count) break;
    if (child + 1 < model.pending_count &&
        entry_before(&model.pending[child + 1], &model.pending[child]))
      child++;
    if (!entry_before(&model.pending[child], &last)) break;
    model.pending[i] = model.pending[child];
    i = child;
  }
  if (model.pending_count) model.pending[i] = last;
  return top;
}

static uint64_t release_push(int tenant_entry, uint32_t id, u128 release) {
  rentry_t entry;

  entry.tenant_entry = tenant_entry;
  entry.id = id;
  entry.release = release;
  entry.due_ns = ceil_release(release);
  entry.stamp = ++model.seq;
  entry.due_cycle = 0;
  entry.ahead = 0;
  heap_push_entry(entry);
  return entry.stamp;
}

static void mark_due(void) {
  while (model.pending_count && model.pending[0].due_ns <= now_ns()) {
    rentry_t entry = heap_pop_entry();

    entry.due_cycle = model.cycle;
    entry.ahead = model.due_count;
    if (model.due_count == model.due_size) {
      uint32_t  size = model.due_size ? 2 * model.due_size : 1024;
      rentry_t *grown = (rentry_t *)malloc(size * sizeof(rentry_t));

      for (uint32_t k = 0; k < model.due_count; k++)
        grown[k] = model.due[(model.due_head + k) % model.due_size];
      free(model.due);
      model.due = grown;
      model.due_head = 0;
      model.due_size = size;
    }
    model.due[(model.due_head + model.due_count++) % model.due_size] = entry;
  }
}

/* ----------------------------------------------------------------------------
 * Token buckets
 * ----------------------------------------------------------------------------
 */
static void bucket_fill(mtenant_t *t) {
  u128 elapsed;

  if (!t->rate) return;
  elapsed = model.time - t->fill_time;
  /* Not yet exercised: the 2^34 ns saturation */
  if (elapsed > ((u128)1 << (34 + TIME_FRAC))) elapsed = (u128)1 << (34 + TIME_FRAC);
  t->tokens += (s128)(((u128)t->rate * elapsed) >> TIME_FRAC);
  if (t->tokens > ((s128)t->burst << RATE_FRAC)) t->tokens = (s128)t->burst << RATE_FRAC;
  t->fill_time = model.time;
}

/* now + deficit x inverse rate, rounded up to the release fraction */
static u128 bucket_release(const mtenant_t *t) {
  u128 deficit = (u128)(-t->tokens) * t->inv_rate;
  u128 unit = (u128)1 << RATE_FRAC;

  return now_release() + (deficit + unit - 1) / unit;
}

/* ----------------------------------------------------------------------------
 * Tenant and flow routes
 * ----------------------------------------------------------------------------
 */
static void tenant_list(uint32_t id) {
  mtenant_t *t = &model.tenant[id];

  t->state = NMT_TENANT_LISTED;
  t->listed_seq = ++model.seq;
  tenant_list_insert(&model.cls[t->cls], id);
}

static void tenant_unlist(uint32_t id) {
  mtenant_t *t = &model.tenant[id];

  if (t->state == NMT_TENANT_LISTED) tenant_list_remove(&model.cls[t->cls], id);
}

static void tenant_tag_new_backlog(mtenant_t *t) {
  t->start = backlog_start(t->finish, class_vtime(&model.cls[t->cls]));
  t->finish = t->start + length_tag(model.flow[t->head].len, t->inv_weight);
}

static void tenant_wait(uint32_t id, u128 release) {
  mtenant_t *t = &model.tenant[id];

  t->state = NMT_TENANT_WAITING;
  t->release_entry = release_push(1, id, release);
}

/* Inactive tenant with a new head: tagged and listed with tokens not
 * negative, otherwise waiting for them and tagged at its release */
static void tenant_new_backlog(uint32_t id) {
  mtenant_t *t = &model.tenant[id];

  bucket_fill(t);
  if (!t->rate || t->tokens >= 0) {
    tenant_tag_new_backlog(t);
    tenant_list(id);
    return;
  }
  tenant_wait(id, bucket_release(t));
}

/* ----------------------------------------------------------------------------
 * Refill of section 6.5
 * ----------------------------------------------------------------------------
 * The choice is made when the refill starts, and the outcome lands N_REF
 * cycles later in the refill step, ahead of releases and events.
 */
static void refill_start(uint32_t id) {
  mtenant_t *t = &model.tenant[id];
  uint32_t   head = choose_flow(t);

  t->head = head;
  if (head != NONE) model.flow[head].state = NMT_FLOW_HEAD;
  t->state = NMT_TENANT_REFILLING;
  t->refill_due = model.cycle + NMT_N_REF;

  if (model.refill_count == model.refill_size) {
    uint32_t  size = model.refill_size ? 2 * model.refill_size : 256;
    refill_t *grown = (refill_t *)malloc(size * sizeof(refill_t));

    for (uint32_t k = 0; k < model.refill_count; k++)
      grown[k] = model.refill[(model.refill_head + k) % model.refill_size];
    free(model.refill);
    model.refill = grown;
    model.refill_head = 0;
    model.refill_size = size;
  }
  model.refill[(model.refill_head + model.refill_count++) % model.refill_size] =
      (refill_t){id, t->refill_due};
}

/* An outcome that lists the tenant tags it as a new backlog against V_c of
 * the outcome cycle, and the bucket is not filled: negative tokens send the
 * tenant to the release list with the time computed at its last grant, and
 * it is tagged at its release instead. */
static void refill_outcome(uint32_t id) {
  mtenant_t *t = &model.tenant[id];

  model.outcome_cycle = model.cycle;
  if (t->head == NONE) {
    if (t->flow_first != NONE) {
      refill_start(id);
    } else {
      t->state = NMT_TENANT_INACTIVE;
    }
    return;
  }
  if (!t->rate || t->tokens >= 0 || ceil_release(t->grant_release) <= now_ns()) {
    tenant_tag_new_backlog(t);
    tenant_list(id);
    t->outcome_listed = model.cycle;
    return;
  }
  tenant_wait(id, t->grant_release);
}

static void refill_step(void) {
  while (model.refill_count) {
    refill_t entry = model.refill[model.refill_head];

    if (entry.due != model.cycle) break;
    model.refill_head = (model.refill_head + 1) % model.refill_size;
    model.refill_count--;
    if (model.tenant[entry.tenant].state == NMT_TENANT_REFILLING &&
        model.tenant[entry.tenant].refill_due == entry.due)
      refill_outcome(entry.tenant);
  }
}

/* A deferred tenant starts its refill once the granted flow has been placed
 * by its post-grant event, wherever that flow now belongs */
static void deferral_end(uint32_t flow) {
  uint32_t id = model.flow[flow].deferring_tenant;

  if (id == NONE) return;
  model.flow[flow].deferring_tenant = NONE;
  model.tenant[id].deferred_flow = NONE;
  refill_start(id);
}

/* A ready flow is tagged and placed (section 6.7). A flow that becomes the
 * head without a choice clamps V_t to its own S. */
static void flow_ready(uint32_t id, int new_backlog) {
  mflow_t   *f = &model.flow[id];
  mtenant_t *t = &model.tenant[f->tenant];

  f->start = new_backlog ? backlog_start(f->finish, t->vtime) : f->finish;
  f->finish = f->start + length_tag(f->len, f->inv_weight);

  /* Not yet exercised: a waiting tenant without a head */
  if (t->state == NMT_TENANT_INACTIVE ||
      (t->state == NMT_TENANT_WAITING && t->head == NONE)) {
    f->state = NMT_FLOW_HEAD;
    t->head = id;
    t->vtime = clamp_vtime(t->vtime, key_of(f->start));
    if (t->state == NMT_TENANT_INACTIVE) tenant_new_backlog(f->tenant);
    return;
  }
  f->state = NMT_FLOW_LISTED;
  f->listed_seq = ++model.seq;
  flow_list_insert(t, id);
}

/* A moved flow's reference tag follows it at its deferred rebase */
static void flow_deferred_rebase(mflow_t *f) {
  if (f->rebase_from == NONE) return;
  f->finish = rebase(f->finish, model.tenant[f->rebase_from].vtime, model.tenant[f->tenant].vtime);
  f->rebase_from = NONE;
}

/* A frame counts as arrived in the fluid when its flow becomes ready: at the
 * visibility of the event that reports it as a new backlog or a post-grant
 * length, or at its release when the flow is paced and was not yet due. A
 * flow waiting for its pacing time is not eligible, so it is not owed
 * service meanwhile. */
static void fluid_arrival(uint32_t id, uint32_t len) {
  if (model.fluid && fluid_arrive(model.fluid, id, len) != FLUID_OK) model.fluid_failures++;
}

/* A backlogged flow is ready at once when its release time is due */
static void flow_backlog(uint32_t id, int new_backlog) {
  mflow_t *f = &model.flow[id];

  if (!f->inv_rate || ceil_release(f->release) <= now_ns()) {
    fluid_arrival(id, f->len);
    flow_ready(id, new_backlog);
    return;
  }
  f->state = NMT_FLOW_WAITING;
  f->release_entry = release_push(0, id, f->release);
}

/* Withdrawal of an ungranted head (section 5.4): the next head is chosen
 * without deferral, refill delay or charges, and the rank follows the new
 * head. A listed tenant left without flows goes inactive, a waiting one keeps
 * its entry, and a refilling one hands the new head to its outcome. Not yet
 * exercised. */
static void withdraw_head(uint32_t flow) {
  uint32_t   id = model.flow[flow].tenant;
  mtenant_t *t = &model.tenant[id];
  uint32_t   next = choose_flow(t);

  t->head = next;
  if (next == NONE) {
    if (t->state == NMT_TENANT_LISTED) {
      tenant_unlist(id);
      t->state = NMT_TENANT_INACTIVE;
    }
    return;
  }
  model.flow[next].state = NMT_FLOW_HEAD;
  if (t->state != NMT_TENANT_LISTED) return;
  t->finish = t->start + length_tag(model.flow[next].len, t->inv_weight);
  tenant_list_remove(&model.cls[t->cls], id);
  tenant_list(id);
}

/* ----------------------------------------------------------------------------
 * Releases
 * ----------------------------------------------------------------------------
 * A released tenant is listed without a further token check, because its
 * release time already covers the deficit.
 */
static void apply_release(const rentry_t *entry) {
  if (entry->tenant_entry) {
    mtenant_t *t = &model.tenant[entry->id];

    if (t->state != NMT_TENANT_WAITING || t->release_entry != entry->stamp) return;
    if (t->head == NONE) {
      t->state = NMT_TENANT_INACTIVE;
      return;
    }
    tenant_tag_new_backlog(t);
    tenant_list(entry->id);
    return;
  }
  {
    mflow_t *f = &model.flow[entry->id];

    if (f->state != NMT_FLOW_WAITING || f->release_entry != entry->stamp) return;
    if (f->removal_pending) {
      f->state = NMT_FLOW_FREE;
      f->removal_pending = 0;
      return;
    }
    flow_deferred_rebase(f);
    fluid_arrival(entry->id, f->len);
    flow_ready(entry->id, 1);
  }
}

/* A release that made its flow or tenant ready waits for the next decision */
static void arm_release(const rentry_t *entry) {
  armed_t record;

  if (entry->tenant_entry) {
    if (model.tenant[entry->id].state != NMT_TENANT_LISTED) return;
    record.cls = model.tenant[entry->id].cls;
  } else {
    mflow_t *f = &model.flow[entry->id];

    if (f->state != NMT_FLOW_LISTED && f->state != NMT_FLOW_HEAD) return;
    record.cls = model.tenant[f->tenant].cls;
  }
  record.tenant_entry = entry->tenant_entry;
  record.id = entry->id;
  record.due_ns = entry->due_ns;
  record.ahead = entry->ahead;
  record.due_cycle = entry->due_cycle;
  record.visible = model.cycle;
  if (model.armed_count == model.armed_size) {
    model.armed_size = model.armed_size ? 2 * model.armed_size : 256;
    model.armed = (armed_t *)realloc(model.armed, model.armed_size * sizeof(armed_t));
  }
  model.armed[model.armed_count++] = record;
}

static void release_step(void) {
  rentry_t *head;
  uint64_t  visible;

  if (!model.due_count) return;
  head = &model.due[model.due_head];
  visible = head->due_cycle + NMT_N_REL;
  if (model.have_release && model.last_release + 2 > visible) visible = model.last_release + 2;
  if (visible != model.cycle) return;

  model.last_release = model.cycle;
  model.have_release = 1;
  {
    rentry_t entry = *head;

    model.due_head = (model.due_head + 1) % model.due_size;
    model.due_count--;
    apply_release(&entry);
    arm_release(&entry);
  }
}

/* ----------------------------------------------------------------------------
 * Events and completions
 * ----------------------------------------------------------------------------
 */
static int apply_event(uint32_t id, uint32_t len, uint32_t flags) {
  mflow_t *f;
  int      post = (flags & NMT_EVT_POST_GRANT) != 0;
  int      empty = (flags & NMT_EVT_EMPTY) != 0;

  if (id >= model.flows || model.flow[id].state == NMT_FLOW_FREE) return NMT_ERR_EVT_FLOW;
  if (empty && !post) return NMT_ERR_EVT_UNEXPECTED;
  if (!empty && (len < NMT_LEN_MIN || len > NMT_LEN_MAX)) return NMT_ERR_EVT_LEN;
  f = &model.flow[id];

  switch (f->state) {
    case NMT_FLOW_IDLE:
      if (post) return NMT_ERR_EVT_UNEXPECTED;
      f->len = len;
      if (now_release() > f->release) f->release = now_release();
      flow_backlog(id, 1);
      return -1;

    case NMT_FLOW_IN_SERVICE:
      if (!post) return -1;
      if (f->removal_pending) {
        f->state = NMT_FLOW_FREE;
        f->removal_pending = 0;
      } else if (empty) {
        flow_deferred_rebase(f);
        f->state = NMT_FLOW_IDLE;
      } else {
        f->len = len;
        if (f->rebase_from != NONE) {
          flow_deferred_rebase(f);
          flow_backlog(id, 1);
        } else {
          flow_backlog(id, 0);
        }
      }
      deferral_end(id);
      return -1;

    default:
      return post ? NMT_ERR_EVT_UNEXPECTED : -1;
  }
}

static int apply_completion(uint32_t cls, uint32_t bytes) {
  mclass_t *c = &model.cls[cls];

  if (bytes > c->inflight) {
    c->inflight = 0;
    return NMT_ERR_CPL_UNDERFLOW;
  }
  c->inflight -= bytes;
  return -1;
}

static void land_charges(void) {
  for (uint32_t k = 0; k < NMT_CLASSES; k++) {
    mclass_t *c = &model.cls[k];

    while (c->charge_count && c->charges[c->charge_head].cycle == model.cycle) {
      uint32_t len = c->charges[c->charge_head].len;
      uint64_t sum = (uint64_t)c->inflight + len;

      c->tokens -= (s128)len << RATE_FRAC;
      c->inflight = sum > 0xffffff ? 0xffffff : (uint32_t)sum;
      c->charge_head = (c->charge_head + 1) % c->charge_size;
      c->charge_count--;
    }
  }
}

static void push_charge(mclass_t *c, uint32_t len) {
  if (c->charge_count == c->charge_size) {
    uint32_t  size = c->charge_size ? 2 * c->charge_size : 64;
    charge_t *grown = (charge_t *)malloc(size * sizeof(charge_t));

    for (uint32_t k = 0; k < c->charge_count; k++)
      grown[k] = c->charges[(c->charge_head + k) % c->charge_size];
    free(c->charges);
    c->charges = grown;
    c->charge_head = 0;
    c->charge_size = size;
  }
  {
    charge_t *slot = &c->charges[(c->charge_head + c->charge_count++) % c->charge_size];

    slot->cycle = model.cycle + NMT_N_VIS;
    slot->len = len;
  }
}

/* ----------------------------------------------------------------------------
 * Commands
 * ----------------------------------------------------------------------------
 */
static int rate_pair_ok(uint32_t rate, uint32_t inv_rate) {
  u128 product;
  u128 one = (u128)1 << 48;
  u128 slack = (u128)1 << 36;

  if (!rate && !inv_rate) return 1;
  if (!rate || !inv_rate) return 0;
  if (rate < NMT_RATE_MIN || rate > NMT_RATE_MAX) return 0;
  if (inv_rate < NMT_RATE_MIN || inv_rate > NMT_RATE_MAX) return 0;
  product = (u128)rate * inv_rate;
  return product >= one && product <= one + slack;
}

static int pacing_ok(uint32_t inv_rate) {
  return !inv_rate || (inv_rate >= NMT_RATE_MIN && inv_rate <= NMT_RATE_MAX);
}

static int weight_ok(uint32_t inv_weight) {
  return inv_weight && inv_weight <= NMT_INV_WEIGHT_MAX;
}

static int sigma_ok(uint32_t sigma, uint64_t weight_sum) {
  return (u128)sigma * weight_sum <= ((u128)1 << 40);
}

static int flow_is_live(uint32_t id) {
  return model.flow[id].state != NMT_FLOW_FREE && !model.flow[id].removal_pending;
}

static int command_check(const uint32_t *a, uint32_t op) {
  int flow_op = op == NMT_CMD_ADD_FLOW || op == NMT_CMD_REMOVE_FLOW || op == NMT_CMD_MOVE_FLOW ||
                op == NMT_CMD_SET_FLOW_WEIGHT || op == NMT_CMD_SET_FLOW_RATE;
  uint32_t tenant = NONE;
  int      need_configured = 0;

  if (op > NMT_CMD_FLUSH_TENANT) return NMT_CMD_ERR_OPCODE;
  if (flow_op && a[0] >= model.flows) return NMT_CMD_ERR_FLOW_ID;

  /* Tenant argument */
  switch (op) {
    case NMT_CMD_CFG_TENANT:
    case NMT_CMD_SET_TENANT_WEIGHT:
    case NMT_CMD_SET_TENANT_RATE:
    case NMT_CMD_FLUSH_TENANT:
      tenant = a[0];
      need_configured = op != NMT_CMD_CFG_TENANT;
      break;
    case NMT_CMD_ADD_FLOW:
    case NMT_CMD_MOVE_FLOW:
      tenant = a[1];
      need_configured = 1;
      break;
    default:
      break;
  }
  if (tenant != NONE && tenant >= model.tenants) return NMT_CMD_ERR_TENANT_ID;
  if (need_configured && model.tenant[tenant].state == NMT_TENANT_UNCONFIGURED)
    return NMT_CMD_ERR_TENANT_ID;

  /* A move to the flow's own tenant brings no flow, so a full tenant passes */
  if (op == NMT_CMD_ADD_FLOW || op == NMT_CMD_MOVE_FLOW) {
    int own = op == NMT_CMD_MOVE_FLOW && flow_is_live(a[0]) && model.flow[a[0]].tenant == tenant;

    if (!own && model.tenant[tenant].flow_count >= NMT_TENANT_FLOWS) return NMT_CMD_ERR_TENANT_ID;
  }
  if (op == NMT_CMD_CFG_TENANT && a[1] >= NMT_CLASSES) return NMT_CMD_ERR_CLASS;

  /* Inverse weights */
  if ((op == NMT_CMD_CFG_TENANT || op == NMT_CMD_ADD_FLOW) && !weight_ok(a[2]))
    return NMT_CMD_ERR_WEIGHT;
  if ((op == NMT_CMD_SET_FLOW_WEIGHT || op == NMT_CMD_SET_TENANT_WEIGHT) && !weight_ok(a[1]))
    return NMT_CMD_ERR_WEIGHT;

  /* Sigma rule on the state the command would leave. A command that cannot
   * change its flow (an add of a flow that is not free, or a move or reweight
   * of a free flow or one whose removal is pending) changes no weight sum and
   * passes, so the later checks decide its status. */
  switch (op) {
    case NMT_CMD_CFG_TENANT: {
      mtenant_t *t = &model.tenant[tenant];
      mclass_t  *c = &model.cls[a[1]];
      uint64_t   class_sum = c->weight_sum + weight_of(a[2]);

      if (t->state != NMT_TENANT_UNCONFIGURED && t->cls == a[1])
        class_sum -= weight_of(t->inv_weight);
      if (!sigma_ok(a[3], t->weight_sum) || !sigma_ok(c->sigma, class_sum))
        return NMT_CMD_ERR_SIGMA;
      break;
    }
    case NMT_CMD_ADD_FLOW: {
      mtenant_t *t = &model.tenant[tenant];

      if (model.flow[a[0]].state == NMT_FLOW_FREE &&
          !sigma_ok(t->sigma, t->weight_sum + weight_of(a[2])))
        return NMT_CMD_ERR_SIGMA;
      break;
    }
    case NMT_CMD_MOVE_FLOW: {
      mflow_t   *f = &model.flow[a[0]];
      mtenant_t *t = &model.tenant[tenant];

      if (flow_is_live(a[0]) && f->tenant != tenant &&
          !sigma_ok(t->sigma, t->weight_sum + weight_of(f->inv_weight)))
        return NMT_CMD_ERR_SIGMA;
      break;
    }
    case NMT_CMD_SET_FLOW_WEIGHT: {
      mflow_t *f = &model.flow[a[0]];

      if (flow_is_live(a[0])) {
        mtenant_t *t = &model.tenant[f->tenant];

        if (!sigma_ok(t->sigma, t->weight_sum - weight_of(f->inv_weight) + weight_of(a[1])))
          return NMT_CMD_ERR_SIGMA;
      }
      break;
    }
    case NMT_CMD_SET_TENANT_WEIGHT: {
      mtenant_t *t = &model.tenant[tenant];
      mclass_t  *c = &model.cls[t->cls];

      if (!sigma_ok(c->sigma, c->weight_sum - weight_of(t->inv_weight) + weight_of(a[1])))
        return NMT_CMD_ERR_SIGMA;
      break;
    }
    default:
      break;
  }

  /* Rates */
  if (op == NMT_CMD_CFG_TENANT && !rate_pair_ok(a[4], a[5])) return NMT_CMD_ERR_RATE;
  if (op == NMT_CMD_SET_TENANT_RATE && !rate_pair_ok(a[1], a[2])) return NMT_CMD_ERR_RATE;
  if (op == NMT_CMD_ADD_FLOW && !pacing_ok(a[3])) return NMT_CMD_ERR_RATE;
  if (op == NMT_CMD_SET_FLOW_RATE && !pacing_ok(a[1])) return NMT_CMD_ERR_RATE;

  /* Flow state */
  if (op == NMT_CMD_ADD_FLOW && model.flow[a[0]].state != NMT_FLOW_FREE)
    return NMT_CMD_ERR_NOT_IDLE;
  if (flow_op && op != NMT_CMD_ADD_FLOW) {
    if (model.flow[a[0]].state == NMT_FLOW_FREE) return NMT_CMD_ERR_IDLE;
    if (model.flow[a[0]].removal_pending) return NMT_CMD_ERR_NOT_READY;
  }
  return NMT_CMD_OK;
}

/* Takes a flow out of its tenant's weight sum and its place (remove) */
static void remove_flow(uint32_t id) {
  mflow_t   *f = &model.flow[id];
  mtenant_t *t = &model.tenant[f->tenant];

  t->weight_sum -= weight_of(f->inv_weight);
  t->flow_count--;
  switch (f->state) {
    case NMT_FLOW_LISTED:
      flow_list_remove(t, id);
      f->state = NMT_FLOW_FREE;
      break;
    case NMT_FLOW_HEAD:
      f->state = NMT_FLOW_FREE;
      withdraw_head(id);
      break;
    case NMT_FLOW_IN_SERVICE:
    case NMT_FLOW_WAITING:
      f->removal_pending = 1;
      break;
    default:
      f->state = NMT_FLOW_FREE;
      break;
  }
}

/* Not yet exercised: moves other than of a listed flow, and the deferred
 * rebase */
static void move_flow(uint32_t id, uint32_t tenant) {
  mflow_t   *f = &model.flow[id];
  uint32_t   old = f->tenant;
  mtenant_t *from = &model.tenant[old];
  mtenant_t *to = &model.tenant[tenant];

  if (old == tenant) return;
  if (model.fluid && fluid_set_flow_inverse(model.fluid, id, tenant, f->inv_weight) != FLUID_OK)
    model.fluid_failures++;
  from->weight_sum -= weight_of(f->inv_weight);
  to->weight_sum += weight_of(f->inv_weight);
  from->flow_count--;
  to->flow_count++;

  switch (f->state) {
    case NMT_FLOW_IDLE:
      f->finish = rebase(f->finish, from->vtime, to->vtime);
      f->tenant = tenant;
      break;

    case NMT_FLOW_LISTED:
    case NMT_FLOW_HEAD: {
      /* The rebased S, taken before the withdrawal can clamp the old V_t,
       * becomes the reference of a new backlog and so the new S */
      uint64_t start = rebase(f->start, from->vtime, to->vtime);

      if (f->state == NMT_FLOW_LISTED) {
        flow_list_remove(from, id);
      } else {
        f->state = NMT_FLOW_IDLE;
        withdraw_head(id);
      }
      f->finish = start;
      f->tenant = tenant;
      flow_ready(id, 1);
      break;
    }

    default:
      /* In service or waiting: rebased at the post-grant event or release */
      if (f->rebase_from == NONE) f->rebase_from = old;
      f->tenant = tenant;
      break;
  }
}

/* The fluid-share checker takes the new weight at E and keeps the lag */
static void set_flow_weight(uint32_t id, uint32_t inv_weight) {
  mflow_t   *f = &model.flow[id];
  mtenant_t *t = &model.tenant[f->tenant];

  if (model.fluid && fluid_set_flow_inverse(model.fluid, id, f->tenant, inv_weight) != FLUID_OK)
    model.fluid_failures++;
  t->weight_sum = t->weight_sum - weight_of(f->inv_weight) + weight_of(inv_weight);
  f->inv_weight = inv_weight;
  if (f->state == NMT_FLOW_LISTED) {
    f->finish = f->start + length_tag(f->len, inv_weight);
    f->listed_seq = ++model.seq;
  } else if (f->state == NMT_FLOW_HEAD) {
    f->finish = f->start + length_tag(f->len, inv_weight);
  }
}

/* Bucket to E at the old rate, then capped at the new burst. Not yet
 * exercised. */
static void set_bucket(mtenant_t *t, uint32_t rate, uint32_t inv_rate, uint32_t burst) {
  bucket_fill(t);
  t->fill_time = model.time;
  t->rate = rate;
  t->inv_rate = inv_rate;
  t->burst = burst;
  if (t->tokens > ((s128)burst << RATE_FRAC)) t->tokens = (s128)burst << RATE_FRAC;
}

static void configure_tenant(uint32_t id, const uint32_t *a) {
  mtenant_t *t = &model.tenant[id];
  mclass_t  *c = &model.cls[a[1]];

  if (t->state == NMT_TENANT_UNCONFIGURED) {
    t->state = NMT_TENANT_INACTIVE;
    t->cls = a[1];
    t->inv_weight = a[2];
    t->sigma = a[3];
    t->rate = a[4];
    t->inv_rate = a[5];
    t->burst = a[6];
    t->tokens = (s128)a[6] << RATE_FRAC;
    t->fill_time = model.time;
    t->finish = class_vtime(c);
    t->head = NONE;
    c->weight_sum += weight_of(a[2]);
    return;
  }

  /* Reconfiguration of a configured tenant. Not yet exercised with a change
   * of class or with shaping on. */
  model.cls[t->cls].weight_sum -= weight_of(t->inv_weight);
  c->weight_sum += weight_of(a[2]);
  set_bucket(t, a[4], a[5], a[6]);
  t->sigma = a[3];
  if (t->cls != a[1]) {
    mclass_t *old = &model.cls[t->cls];
    int       listed = t->state == NMT_TENANT_LISTED;
    uint64_t  tag = listed ? t->start : t->finish;

    if (listed) tenant_list_remove(old, id);
    t->finish = rebase(tag, class_vtime(old), class_vtime(c));
    t->cls = a[1];
    t->inv_weight = a[2];
    if (listed) {
      t->start = backlog_start(t->finish, class_vtime(c));
      t->finish = t->start + length_tag(model.flow[t->head].len, t->inv_weight);
      tenant_list(id);
    }
    return;
  }
  t->inv_weight = a[2];
}

/* Not yet exercised */
static void set_tenant_weight(uint32_t id, uint32_t inv_weight) {
  mtenant_t *t = &model.tenant[id];
  mclass_t  *c = &model.cls[t->cls];

  c->weight_sum = c->weight_sum - weight_of(t->inv_weight) + weight_of(inv_weight);
  t->inv_weight = inv_weight;
  if (t->state != NMT_TENANT_LISTED) return;
  t->finish = t->start + length_tag(model.flow[t->head].len, inv_weight);
  tenant_list_remove(c, id);
  tenant_list(id);
}

/* Not yet exercised for waiting flows and tenants */
static void flush_tenant(uint32_t id) {
  mtenant_t *t = &model.tenant[id];

  /* Every flow goes at once, so no next head is chosen. A waiting tenant
   * keeps its entry and goes inactive at its release. */
  for (uint32_t k = 0; k < model.flows; k++) {
    mflow_t *f = &model.flow[k];

    if (f->tenant != id || !flow_is_live(k)) continue;
    if (f->state == NMT_FLOW_LISTED) flow_list_remove(t, k);
    if (f->state == NMT_FLOW_IN_SERVICE || f->state == NMT_FLOW_WAITING)
      f->removal_pending = 1;
    else
      f->state = NMT_FLOW_FREE;
  }
  if (t->state == NMT_TENANT_LISTED) {
    tenant_unlist(id);
    t->state = NMT_TENANT_INACTIVE;
  }
  t->head = NONE;
  t->weight_sum = 0;
  t->flow_count = 0;
}

/* The token-bucket checker follows the shaping and pacing that the commands
 * program and the backlog that the events report, never the model's tags */
static void bucket_command(uint32_t op, const uint32_t *a) {
  int rc = BUCKET_OK;

  if (!model.bucket) return;
  switch (op) {
    case NMT_CMD_CFG_TENANT:
      rc = bucket_set_tenant(model.bucket, a[0], a[1], a[4], a[6]);
      break;
    case NMT_CMD_ADD_FLOW:
      rc = bucket_add_flow(model.bucket, a[0], a[1], a[3]);
      break;
    case NMT_CMD_MOVE_FLOW:
      rc = bucket_move_flow(model.bucket, a[0], a[1]);
      break;
    case NMT_CMD_SET_FLOW_RATE:
      rc = bucket_set_pacing(model.bucket, a[0], a[1]);
      break;
    case NMT_CMD_SET_TENANT_RATE:
      rc = bucket_set_tenant(model.bucket, a[0], model.tenant[a[0]].cls, a[1], a[3]);
      break;
    default:
      break;
  }
  if (rc != BUCKET_OK) model.bucket_failures++;
}

static void bucket_event(uint32_t id, uint32_t flags) {
  int      post = (flags & NMT_EVT_POST_GRANT) != 0;
  int      empty = (flags & NMT_EVT_EMPTY) != 0;
  uint32_t frac = (uint32_t)(model.time & ((1u << TIME_FRAC) - 1));

  if (!model.bucket || (post && !empty)) return;
  if (bucket_backlog(model.bucket, id, !post, now_ns(), frac) != BUCKET_OK)
    model.bucket_failures++;
}

static int apply_command(const uint32_t *arg) {
  uint32_t        op = arg[0];
  const uint32_t *a = arg + 1;
  int             status = command_check(a, op);

  if (status != NMT_CMD_OK) {
    model.errors |= 1u << NMT_ERR_CMD_REFUSED;
    return status;
  }
  bucket_command(op, a);

  switch (op) {
    case NMT_CMD_CFG_TENANT:
      configure_tenant(a[0], a);
      break;

    case NMT_CMD_ADD_FLOW: {
      mflow_t *f = &model.flow[a[0]];

      memset(f, 0, sizeof(*f));
      f->state = NMT_FLOW_IDLE;
      f->tenant = a[1];
      f->inv_weight = a[2];
      f->inv_rate = a[3];
      f->finish = model.tenant[a[1]].vtime;
      f->release = now_release();
      f->rebase_from = NONE;
      f->deferring_tenant = NONE;
      f->prev = NONE;
      f->next = NONE;
      model.tenant[a[1]].weight_sum += weight_of(a[2]);
      model.tenant[a[1]].flow_count++;
      if (model.fluid && fluid_set_flow_inverse(model.fluid, a[0], a[1], a[2]) != FLUID_OK)
        model.fluid_failures++;
      break;
    }

    case NMT_CMD_REMOVE_FLOW:
      remove_flow(a[0]);
      break;

    case NMT_CMD_MOVE_FLOW:
      move_flow(a[0], a[1]);
      break;

    case NMT_CMD_SET_FLOW_WEIGHT:
      set_flow_weight(a[0], a[1]);
      break;

    case NMT_CMD_SET_FLOW_RATE:
      model.flow[a[0]].inv_rate = a[1];
      break;

    case NMT_CMD_SET_TENANT_WEIGHT:
      set_tenant_weight(a[0], a[1]);
      break;

    case NMT_CMD_SET_TENANT_RATE:
      set_bucket(&model.tenant[a[0]], a[1], a[2], a[3]);
      break;

    case NMT_CMD_FLUSH_TENANT:
      flush_tenant(a[0]);
      break;

    default:
      break;
  }
  return NMT_CMD_OK;
}

/* ----------------------------------------------------------------------------
 * Decision of section 6.4
 * ----------------------------------------------------------------------------
 */
static int class_may_take_part(const mclass_t *c) {
  if (!model.block_enabled || !c->enabled || c->paused) return 0;
  if (c->shaping && c->tokens < 0) return 0;
  if (c->inflight >= c->limit) return 0;
  return c->tenant_first != NONE;
}

static int any_class_may_take_part(void) {
  for (uint32_t k = 0; k < NMT_CLASSES; k++)
    if (class_may_take_part(&model.cls[k])) return 1;
  return 0;
}

/* Section 6.5: the next-head choice is deferred when the granted flow h could
 * be the next head once its post-grant event gives its new length */
static int must_defer(const mtenant_t *t, const mflow_t *h) {
  uint64_t clamped;
  uint32_t best = best_flow(t, t->vtime, &clamped);
  uint32_t min_start;
  uint32_t finish_key = key_of(h->finish);
  uint32_t shortest_key = key_of(h->finish + length_tag(NMT_LEN_MIN, h->inv_weight));

  if (best == NONE) return 1;
  min_start = min_start_key(t);
  if (key_lt(key_of(t->vtime), min_start) && key_lt(finish_key, min_start)) return 1;
  return key_le(finish_key, key_of(clamped)) &&
         key_lt(shortest_key, key_of(model.flow[best].finish));
}

/* Release bound of section 6.11 for the releases that this decision is the
 * first decision after. Only the ones it chooses are bounded, and only while
 * their class was the highest that could take part from the release on. The
 * decision is on time when the cycle 2k before it is not past ceil(R) + 60
 * ns, and otherwise late by the cycles between that cycle and the last one
 * that is not. */
static uint64_t ns_of(uint64_t cycle) { return model.ns_ring[cycle % NS_RING_SIZE]; }

static void bound_releases(uint32_t cls, uint32_t tenant, uint32_t flow) {
  model.bound_count = 0;
  for (uint32_t k = 0; k < model.armed_count; k++) {
    const armed_t *r = &model.armed[k];
    bound_t       *b;
    uint64_t       limit = r->due_ns + 60;
    uint64_t       span = 2 * (uint64_t)r->ahead;
    uint64_t       last;

    if (r->tenant_entry ? r->id != tenant : r->id != flow) continue;
    if (model.bound_count == 2) break;
    b = &model.bound[model.bound_count++];
    b->tenant_entry = r->tenant_entry;
    b->id = r->id;
    b->due_ns = r->due_ns;
    b->ahead = r->ahead;
    b->visible = r->visible;
    b->decision = model.cycle;
    b->gate_held = model.gate_broken[cls] < r->visible;
    b->fast_time = model.last_fast >= r->due_cycle;
    b->late = 0;
    if (span >= model.cycle || span + 1 >= NS_RING_SIZE) continue;
    last = model.cycle - span;
    if (ns_of(last) <= limit) continue;
    while (last > 0 && model.cycle - last + 1 < NS_RING_SIZE && ns_of(last) > limit) last--;
    b->late = (int64_t)(model.cycle - span - last);
  }
  model.armed_count = 0;
}

static int decide(uint32_t *flow, uint32_t *class_id, uint32_t *len, unsigned long long *time_ns) {
  uint32_t   k;
  mclass_t  *c;
  uint64_t   clamp;
  uint32_t   tid;
  uint32_t   hid;
  mtenant_t *t;
  mflow_t   *h;
  uint64_t   w;

  for (k = 0; k < NMT_CLASSES && !class_may_take_part(&model.cls[k]); k++) continue;
  if (k == NMT_CLASSES) return NMT_MODEL_NONE;
  c = &model.cls[k];
  model.last_wait =
      model.possible_since <= model.cycle ? model.cycle - model.possible_since : 0;
  model.possible_since = UINT64_MAX;
  model.decisions++;

  /* Class and grant */
  clamp = class_vtime(c);
  tid = choose_tenant(c, &clamp);
  t = &model.tenant[tid];
  hid = t->head;
  h = &model.flow[hid];
  *flow = hid;
  *class_id = k;
  *len = h->len;
  *time_ns = now_ns();
  h->state = NMT_FLOW_IN_SERVICE;
  if (model.event_cycle == model.cycle && model.outcome_cycle == model.cycle &&
      model.have_release && model.last_release == model.cycle)
    model.meets[NMT_MEET_ALL]++;
  if (t->outcome_listed == model.cycle && c->last_decision != 0 &&
      model.cycle - c->last_decision <= 2)
    model.meets[NMT_MEET_OUTCOME]++;
  c->last_decision = model.cycle;
  if (model.fluid && fluid_grant(model.fluid, hid, h->len) != FLUID_OK) model.fluid_failures++;
  bound_releases(k, tid, hid);

  /* Tenant charges */
  t->vtime += sigma_tag(h->len, t->sigma);
  if (t->rate) {
    bucket_fill(t);
    t->tokens -= (s128)h->len << RATE_FRAC;
    if (t->tokens < 0) t->grant_release = bucket_release(t);
  }
  if (h->inv_rate) h->release += (u128)h->len * h->inv_rate;

  /* Refill, or deferral to the post-grant event of h with V_t unclamped and
   * every listed flow left where it is */
  t->head = NONE;
  if (must_defer(t, h)) {
    t->state = NMT_TENANT_DEFERRED;
    t->deferred_flow = hid;
    h->deferring_tenant = tid;
  } else {
    refill_start(tid);
  }

  /* Class charges, V_c behind by D_V decisions */
  w = vtime_max(c->last_w, clamp) + sigma_tag(h->len, c->sigma);
  c->history[c->decisions % (NMT_D_V + 1)] = w;
  c->last_w = w;
  c->decisions++;
  push_charge(c, h->len);
  return NMT_MODEL_OK;
}

/* ----------------------------------------------------------------------------
 * Cycle loop
 * ----------------------------------------------------------------------------
 */
static void begin_cycle(void) {
  model.cycle++;
  model.step = STEP_BEGIN;
  if (model.cycle >= 2) {
    uint32_t inc = model.inc_history[(model.cycle - 2) % 4];

    model.time += inc;
    if (inc > NMT_INC_BOUND) model.last_fast = model.cycle;
    for (uint32_t k = 0; k < NMT_CLASSES; k++) {
      mclass_t *c = &model.cls[k];

      c->tokens += (s128)(((uint64_t)c->rate * inc) >> TIME_FRAC);
      if (c->tokens > ((s128)c->burst << RATE_FRAC)) c->tokens = (s128)c->burst << RATE_FRAC;
    }
  }
  model.ns_ring[model.cycle % NS_RING_SIZE] = now_ns();
  mark_due();
}

static int input_before(uint64_t a, uint64_t b) {
  const input_t *x = &model.input[a];
  const input_t *y = &model.input[b];

  if (x->cycle != y->cycle) return x->cycle < y->cycle;
  if (x->step != y->step) return x->step < y->step;
  return x->seq < y->seq;
}

static void input_heap_pop(void) {
  uint64_t last = model.heap[--model.heap_count];
  uint64_t i = 0;

  for (;;) {
    uint64_t child = 2 * i + 1;

    if (child >= model.heap_count) break;
    if (child + 1 < model.heap_count && input_before(model.heap[child + 1], model.heap[child]))
      child++;
    if (!input_before(model.heap[child], last)) break;
    model.heap[i] = model.heap[child];
    i = child;
  }
  if (model.heap_count) model.heap[i] = last;
}

static void apply_input(input_t *in) {
  const uint32_t *a = in->arg;

  in->result = -1;
  switch (in->kind) {
    case IN_INCREMENT:
      model.increment = a[0];
      break;
    case IN_ENABLE:
      model.block_enabled = a[0] != 0;
      for (uint32_t k = 0; k < NMT_CLASSES; k++) model.cls[k].enabled = (a[1] >> k) & 1;
      break;
    case IN_CLASS: {
      mclass_t *c = &model.cls[a[0]];

      /* Not yet exercised: class shaping and a refused sigma. A write that
       * the block has already accepted carries a[6] set and is not checked
       * again. */
      if (a[6] || sigma_ok(a[1], c->weight_sum))
        c->sigma = a[1];
      else
        in->result = NMT_CLASS_SIGMA_REFUSED;
      c->shaping = a[2] != 0;
      c->rate = a[3];
      c->burst = a[4];
      c->limit = a[5];
      if (model.bucket &&
          bucket_set_class(model.bucket, a[0], c->shaping ? c->rate : 0, c->burst,
                           BUCKET_CLASS_FRAMES) != BUCKET_OK)
        model.bucket_failures++;
      break;
    }
    case IN_PAUSE:
      model.cls[a[0]].paused = a[1] != 0;
      break;
    case IN_CLEAR:
      model.errors &= ~a[0];
      break;
    case IN_COMMAND:
      in->result = apply_command(a);
      break;
    case IN_EVENT:
      model.event_cycle = model.cycle;
      in->result = apply_event(a[0], a[1], a[2]);
      if (in->result < 0) bucket_event(a[0], a[2]);
      break;
    case IN_COMPLETION:
      in->result = apply_completion(a[0], a[1]);
      break;
    default:
      break;
  }
  if (in->result >= 0 && (in->kind == IN_EVENT || in->kind == IN_COMPLETION))
    model.errors |= 1u << in->result;
  if (in->result >= 0 && in->kind == IN_EVENT) model.dropped++;
  in->done = 1;
}

static void run_step(int step) {
  model.step = step;
  if (step == STEP_REFILL) refill_step();
  if (step == STEP_RELEASE) release_step();
  if (step == STEP_COMPLETION) land_charges();

  while (model.heap_count) {
    input_t *in = &model.input[model.heap[0]];

    if (in->cycle != model.cycle || in->step != step) break;
    input_heap_pop();
    apply_input(in);
  }
  if (step == STEP_REGISTER) model.inc_history[model.cycle % 4] = model.increment;
  if (step == STEP_COMPLETION && model.possible_since == UINT64_MAX && any_class_may_take_part())
    model.possible_since = model.cycle;
  if (step == STEP_COMPLETION) {
    uint32_t first = NMT_CLASSES;

    for (uint32_t k = 0; k < NMT_CLASSES && first == NMT_CLASSES; k++)
      if (class_may_take_part(&model.cls[k])) first = k;
    for (uint32_t k = 0; k < NMT_CLASSES; k++)
      if (k != first) model.gate_broken[k] = model.cycle;
  }
}

/* Runs every step up to (cycle, step), the decision step excepted */
static void run_until(uint64_t cycle, int step) {
  while (model.cycle < cycle || (model.cycle == cycle && model.step < step)) {
    if (model.step >= STEP_COMPLETION) {
      begin_cycle();
      continue;
    }
    run_step(model.step + 1);
  }
}

static int too_late(uint64_t cycle, int step) {
  return cycle < model.cycle || (cycle == model.cycle && step <= model.step);
}

static int64_t post(uint64_t cycle, int step, int kind, const uint32_t *arg, int count) {
  input_t *in;

  if (!model.flow) return NMT_MODEL_ERR_ARG;
  if (too_late(cycle, step)) return NMT_MODEL_ERR_LATE;
  if (model.input_count == model.input_size) {
    model.input_size = model.input_size ? 2 * model.input_size : 4096;
    model.input = (input_t *)realloc(model.input, model.input_size * sizeof(input_t));
    model.heap = (uint64_t *)realloc(model.heap, model.input_size * sizeof(uint64_t));
  }
  in = &model.input[model.input_count];
  memset(in, 0, sizeof(*in));
  in->cycle = cycle;
  in->step = step;
  in->seq = model.input_count;
  in->kind = kind;
  memcpy(in->arg, arg, (size_t)count * sizeof(uint32_t));

  /* Heap insert */
  {
    uint64_t i = model.heap_count++;

    while (i && input_before(model.input_count, model.heap[(i - 1) / 2])) {
      model.heap[i] = model.heap[(i - 1) / 2];
      i = (i - 1) / 2;
    }
    model.heap[i] = model.input_count;
  }
  return (int64_t)model.input_count++;
}

/* ----------------------------------------------------------------------------
 * Calls
 * ----------------------------------------------------------------------------
 */
static void free_model(void) {
  free(model.flow);
  free(model.tenant);
  free(model.pending);
  free(model.due);
  free(model.refill);
  free(model.input);
  free(model.heap);
  free(model.ns_ring);
  free(model.armed);
  for (uint32_t k = 0; k < NMT_CLASSES; k++) free(model.cls[k].charges);
  memset(&model, 0, sizeof(model));
}

int nmt_model_init(uint32_t flows, uint32_t tenants) {
  free_model();
  if (!flows || !tenants || flows > 65536 || tenants > 1024) return NMT_MODEL_ERR_ARG;
  model.flows = flows;
  model.tenants = tenants;
  model.flow = (mflow_t *)calloc(flows, sizeof(mflow_t));
  model.tenant = (mtenant_t *)calloc(tenants, sizeof(mtenant_t));
  model.ns_ring = (uint64_t *)calloc(NS_RING_SIZE, sizeof(uint64_t));
  for (uint32_t i = 0; i < flows; i++) {
    model.flow[i].prev = NONE;
    model.flow[i].next = NONE;
    model.flow[i].rebase_from = NONE;
    model.flow[i].deferring_tenant = NONE;
  }
  for (uint32_t i = 0; i < tenants; i++) {
    model.tenant[i].head = NONE;
    model.tenant[i].deferred_flow = NONE;
    model.tenant[i].flow_first = NONE;
    model.tenant[i].prev = NONE;
    model.tenant[i].next = NONE;
  }
  for (uint32_t k = 0; k < NMT_CLASSES; k++) {
    model.cls[k].enabled = 1;
    model.cls[k].limit = NMT_INFLIGHT_MAX;
    model.cls[k].sigma = 1u << SIGMA_FRAC;
    model.cls[k].tenant_first = NONE;
  }
  model.block_enabled = 1;
  model.increment = NMT_INC_RESET;
  for (uint32_t k = 0; k < 4; k++) model.inc_history[k] = NMT_INC_RESET;
  model.step = STEP_BEGIN;
  model.possible_since = UINT64_MAX;
  return NMT_MODEL_OK;
}

int nmt_model_set_increment(unsigned long long cycle, uint32_t increment) {
  uint32_t arg[1] = {increment};

  if (increment < (1u << TIME_FRAC)) return NMT_MODEL_ERR_ARG;
  return post(cycle, STEP_REGISTER, IN_INCREMENT, arg, 1) < 0 ? NMT_MODEL_ERR_LATE : NMT_MODEL_OK;
}

int nmt_model_set_enable(unsigned long long cycle, uint32_t block_enable,
                         uint32_t class_mask) {
  uint32_t arg[2] = {block_enable, class_mask};

  return post(cycle + NMT_N_VIS, STEP_REGISTER, IN_ENABLE, arg, 2) < 0 ? NMT_MODEL_ERR_LATE
                                                                      : NMT_MODEL_OK;
}

long long nmt_model_set_class(unsigned long long cycle, uint32_t class_id, uint32_t sigma,
                              uint32_t shaping, uint32_t rate, uint32_t burst,
                              uint32_t inflight_limit) {
  uint32_t arg[6] = {class_id, sigma, shaping, rate, burst, inflight_limit};

  if (class_id >= NMT_CLASSES) return NMT_MODEL_ERR_ARG;
  return post(cycle + NMT_N_VIS, STEP_REGISTER, IN_CLASS, arg, 6);
}

int nmt_model_post_pause(unsigned long long seen_cycle, uint32_t class_id, uint32_t paused) {
  uint32_t arg[2] = {class_id, paused};

  if (class_id >= NMT_CLASSES) return NMT_MODEL_ERR_ARG;
  return post(seen_cycle, STEP_REGISTER, IN_PAUSE, arg, 2) < 0 ? NMT_MODEL_ERR_LATE
                                                              : NMT_MODEL_OK;
}

long long nmt_model_post_event(unsigned long long cycle, uint32_t flow, uint32_t len,
                               uint32_t flags) {
  uint32_t arg[3] = {flow, len, flags};

  return post(cycle + NMT_N_VIS, STEP_EVENT, IN_EVENT, arg, 3);
}

long long nmt_model_post_completion(unsigned long long cycle, uint32_t class_id,
                                    uint32_t bytes) {
  uint32_t arg[2] = {class_id, bytes};

  if (class_id >= NMT_CLASSES) return NMT_MODEL_ERR_ARG;
  return post(cycle + NMT_N_VIS, STEP_COMPLETION, IN_COMPLETION, arg, 2);
}

long long nmt_model_post_command(unsigned long long effect_cycle, uint32_t opcode,
                                 uint32_t a0, uint32_t a1, uint32_t a2, uint32_t a3, uint32_t a4,
                                 uint32_t a5, uint32_t a6) {
  uint32_t arg[8] = {opcode, a0, a1, a2, a3, a4, a5, a6};

  return post(effect_cycle, STEP_COMMAND, IN_COMMAND, arg, 8);
}

int nmt_model_result(long long ticket) {
  if (ticket < 0 || (uint64_t)ticket >= model.input_count) return NMT_MODEL_ERR_ARG;
  if (!model.input[ticket].done) return NMT_MODEL_PENDING;
  return model.input[ticket].result;
}

int nmt_model_decide(unsigned long long cycle, uint32_t *flow, uint32_t *class_id, uint32_t *len,
                     unsigned long long *time_ns) {
  if (!model.flow) return NMT_MODEL_ERR_ARG;
  if (too_late(cycle, STEP_DECISION)) return NMT_MODEL_ERR_LATE;
  run_until(cycle, STEP_COMPLETION);
  model.step = STEP_DECISION;
  return decide(flow, class_id, len, time_ns);
}

int nmt_model_run(unsigned long long cycle) {
  if (!model.flow) return NMT_MODEL_ERR_ARG;
  if (too_late(cycle, STEP_COMPLETION)) return NMT_MODEL_ERR_LATE;
  run_until(cycle, STEP_COMPLETION);
  return NMT_MODEL_OK;
}

uint32_t nmt_model_errors(void) { return model.errors; }

void nmt_model_clear_errors(uint32_t mask) { model.errors &= ~mask; }

int nmt_model_flow_state(uint32_t flow) {
  if (!model.flow || flow >= model.flows) return NMT_MODEL_ERR_ARG;
  return model.flow[flow].state;
}

int nmt_model_tenant_state(uint32_t tenant) {
  if (!model.tenant || tenant >= model.tenants) return NMT_MODEL_ERR_ARG;
  return model.tenant[tenant].state;
}

unsigned long long nmt_model_time_ns(unsigned long long cycle) {
  if (!model.flow || cycle != model.cycle) return UINT64_MAX;
  return now_ns();
}

uint32_t nmt_model_inflight(uint32_t class_id) {
  return class_id < NMT_CLASSES ? model.cls[class_id].inflight : 0;
}

/* ----------------------------------------------------------------------------
 * Scoreboard calls
 * ----------------------------------------------------------------------------
 * Cycles here are edge counts of the testbench clock, and the reset call
 * gives the count of cycle 0. Grants are held until every command that could
 * take effect before their decision has posted its result, because the
 * effect cycle of a command is known only from its result time.
 */
#define BOARD_WAIT_MARGIN 8

typedef struct {
  uint64_t accepted;
  uint32_t seq;
  uint32_t opcode;
  uint32_t word[6];
} doorbell_t;

typedef struct {
  long long ticket;
  uint64_t  effect;
  uint32_t  seq;
  uint32_t  opcode;
  uint32_t  status;
} posted_t;

typedef struct {
  uint32_t           flow;
  uint32_t           cls;
  uint32_t           len;
  unsigned long long time_ns;
  long long          hold_edge;
} held_t;

typedef struct {
  uint64_t cycle;
  uint32_t value;
} increment_t;

/* Growing array read from a head index */
#define QUEUE(type) \
  struct {          \
    type    *item;  \
    uint64_t head;  \
    uint64_t count; \
    uint64_t size;  \
  }

#define QUEUE_PUSH(q, value)                                                 \
  do {                                                                       \
    if ((q).count == (q).size) {                                             \
      (q).size = (q).size ? 2 * (q).size : 256;                              \
      (q).item = (__typeof__((q).item))realloc((q).item, (q).size * sizeof(*(q).item)); \
    }                                                                        \
    (q).item[(q).count++] = (value);                                         \
  } while (0)

#define QUEUE_LEFT(q) ((q).count - (q).head)

static struct {
  int                open;
  uint32_t           flows;
  uint32_t           tenants;
  unsigned long long cycle0;
  uint32_t           xoff;

  /* Register shadows */
  uint32_t ctrl;
  uint32_t class_ctrl[NMT_CLASSES];
  uint32_t class_rate[NMT_CLASSES];
  uint32_t class_burst[NMT_CLASSES];
  uint32_t class_inflight[NMT_CLASSES];
  uint32_t class_sigma[NMT_CLASSES];
  uint32_t arg[6];
  uint32_t next_seq;
  uint32_t time_inc;

  QUEUE(increment_t) increments;
  QUEUE(doorbell_t) doorbells;
  QUEUE(posted_t) posted;
  QUEUE(held_t) held;

  uint64_t last_effect;
  int      have_effect;
  uint64_t last_decision;
  int      have_decision;
  uint64_t wait_bound;
  uint64_t worst_wait;
  uint64_t held_decisions;

  fluid_check_t *fluid;
  uint64_t       fluid_reported;

  bucket_check_t *bucket;
  uint64_t        bucket_reported;
  uint64_t        bucket_errors_reported;

  /* Release bound */
  uint64_t bound_checked;
  uint64_t bound_late;
  uint64_t bound_gate;
  uint64_t bound_hold;
  uint64_t bound_fast;
  int64_t  bound_worst;

  /* Release bound as a measurement, totals kept over resets */
  int      bound_measure;
  uint64_t measure_checked;
  uint64_t measure_late;
  int64_t  measure_worst;

  uint64_t grants_checked;
  uint64_t commands_checked;
  uint64_t failures;
  char     message[512];
} board;

static void board_fail(const char *format, ...) __attribute__((format(printf, 1, 2)));
static void time_cache_clear(void);

static void board_fail(const char *format, ...) {
  va_list ap;

  va_start(ap, format);
  vsnprintf(board.message, sizeof(board.message), format, ap);
  va_end(ap);
  board.failures++;
}

static unsigned long long model_cycle(long long cycle) {
  return cycle > (long long)board.cycle0 ? (unsigned long long)cycle - board.cycle0 : 0;
}

static uint32_t merge_bytes(uint32_t old, uint32_t data, uint32_t strb) {
  uint32_t mask = 0;

  for (int k = 0; k < 4; k++)
    if (strb >> k & 1) mask |= 0xffu << (8 * k);
  return (old & ~mask) | (data & mask);
}

static void board_clear(void) {
  free(board.increments.item);
  free(board.doorbells.item);
  free(board.posted.item);
  free(board.held.item);
  memset(&board.increments, 0, sizeof(board.increments));
  memset(&board.doorbells, 0, sizeof(board.doorbells));
  memset(&board.posted, 0, sizeof(board.posted));
  memset(&board.held, 0, sizeof(board.held));
  board.xoff = 0;
  board.ctrl = 0;
  for (uint32_t k = 0; k < NMT_CLASSES; k++) {
    board.class_ctrl[k] = 1;
    board.class_rate[k] = 0;
    board.class_burst[k] = 0;
    board.class_inflight[k] = NMT_INFLIGHT_MAX;
    board.class_sigma[k] = 1u << SIGMA_FRAC;
  }
  memset(board.arg, 0, sizeof(board.arg));
  board.next_seq = 0;
  board.time_inc = NMT_INC_RESET;
  board.have_effect = 0;
  board.have_decision = 0;
  board.worst_wait = 0;
  board.held_decisions = 0;
}

/* The model starts with the block disabled, as CTRL resets to zero */
static void board_restart(void) {
  nmt_model_init(board.flows, board.tenants);
  board_clear();
  model.block_enabled = 0;
  if (board.fluid) fluid_destroy(board.fluid);
  board.fluid = fluid_create(board.flows, board.tenants);
  model.fluid = board.fluid;
  board.fluid_reported = 0;
  if (board.bucket) bucket_destroy(board.bucket);
  board.bucket = bucket_create(board.flows, board.tenants);
  model.bucket = board.bucket;
  board.bucket_reported = 0;
  board.bucket_errors_reported = 0;
  board.bound_checked = 0;
  board.bound_late = 0;
  board.bound_gate = 0;
  board.bound_hold = 0;
  board.bound_fast = 0;
  board.bound_worst = INT64_MIN;
}

int nmt_model_open(const char *seed_name, int flows, int tenants) {
  (void)seed_name;
  board.flows = (uint32_t)flows;
  board.tenants = (uint32_t)tenants;
  board.open = nmt_model_init(board.flows, board.tenants) == NMT_MODEL_OK;
  board.failures = 0;
  board.grants_checked = 0;
  board.commands_checked = 0;
  board.measure_checked = 0;
  board.measure_late = 0;
  board.measure_worst = 0;
  snprintf(board.message, sizeof(board.message), "%s", board.open ? "ok" : "bad model sizes");
  if (board.open) board_restart();
  return board.open ? NMT_MODEL_OK : NMT_MODEL_ABSENT;
}

void nmt_model_reset(long long cycle) {
  if (!board.open) return;
  time_cache_clear();
  board_restart();
  board.cycle0 = (unsigned long long)cycle;
}

void nmt_model_wait_bound(int cycles) { board.wait_bound = cycles > 0 ? (uint64_t)cycles : 0; }
void nmt_model_bound_measure(int on) { board.bound_measure = on != 0; }

void nmt_model_bound_report(void) {
  if (!board.bound_measure) return;
  printf("BOUND: checked %llu late %llu worst %lld\n", (unsigned long long)board.measure_checked,
         (unsigned long long)board.measure_late, (long long)board.measure_worst);
  fflush(stdout);
}

/* ----------------------------------------------------------------------------
 * Time base ahead of the model
 * ----------------------------------------------------------------------------
 * T(n) = T(n - 1) + I(n - 2), with I taken from the increment writes posted
 * so far. Used to find decision and effect cycles before running the model.
 */
static uint32_t increment_at(uint64_t cycle) {
  uint32_t value = NMT_INC_RESET;

  for (uint64_t k = 0; k < board.increments.count; k++) {
    if (board.increments.item[k].cycle > cycle) break;
    value = board.increments.item[k].value;
  }
  return value;
}

typedef struct {
  uint64_t cycle;
  u128     time;
} timebase_t;

/* Tests poll the time base while the model waits for grants, so the last
 * answer is kept and stepped on until an increment write or a model step
 * past it makes it stale */
static struct {
  int        valid;
  uint64_t   increments;
  timebase_t clock;
} time_cache;

static void time_cache_clear(void) { time_cache.valid = 0; }

static timebase_t clock_now(void) {
  timebase_t clock = {model.cycle, model.time};

  return clock;
}

static void clock_step(timebase_t *clock) {
  clock->cycle++;
  if (clock->cycle >= 2) clock->time += increment_at(clock->cycle - 2);
}

/* First cycle at or after from whose whole ns satisfies the match */
static int find_cycle(uint64_t from, uint64_t ns, uint64_t mask, uint64_t *out) {
  timebase_t clock = clock_now();
  uint64_t limit;

  if (from < clock.cycle) return 0;
  while (clock.cycle < from) clock_step(&clock);
  limit = clock.cycle + 20000000;
  while (clock.cycle < limit) {
    uint64_t whole = (uint64_t)(clock.time >> TIME_FRAC);

    if ((whole & mask) == ns) {
      *out = clock.cycle;
      return 1;
    }
    if ((whole & mask) > ns && mask == UINT64_MAX) return 0;
    clock_step(&clock);
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Register writes
 * ----------------------------------------------------------------------------
 */
static void post_enables(uint64_t cycle) {
  uint32_t mask = 0;

  for (uint32_t k = 0; k < NMT_CLASSES; k++) mask |= (board.class_ctrl[k] & 1) << k;
  nmt_model_set_enable(cycle, board.ctrl & 1, mask);
}

static void post_class(uint64_t cycle, uint32_t k) {
  uint32_t arg[7] = {k,
                     board.class_sigma[k],
                     board.class_ctrl[k] >> 1 & 1,
                     board.class_rate[k],
                     board.class_burst[k] & 0xffffff,
                     board.class_inflight[k] & 0xffffff,
                     1};

  post(cycle + NMT_N_VIS, STEP_REGISTER, IN_CLASS, arg, 7);
}

void nmt_model_reg_write(long long cycle, int addr, int data, int strb) {
  uint64_t c = model_cycle(cycle);
  uint32_t a = (uint32_t)addr & 0xffcu;
  uint32_t d = (uint32_t)data;
  uint32_t s = (uint32_t)strb & 0xfu;

  if (!board.open) return;
  if (a == 0x010) {
    board.ctrl = merge_bytes(board.ctrl, d, s) & 1;
    post_enables(c);
  } else if (a == 0x020) {
    board.time_inc = merge_bytes(board.time_inc, d, s);
    QUEUE_PUSH(board.increments, ((increment_t){c, board.time_inc}));
    if (nmt_model_set_increment(c, board.time_inc) != NMT_MODEL_OK)
      board_fail("increment write of cycle %llu reached the model too late or out of range",
                 (unsigned long long)c);
  } else if (a == 0x030) {
    uint32_t arg[1] = {merge_bytes(0, d, s) & 0x7f};

    post(c, STEP_REGISTER, IN_CLEAR, arg, 1);
  } else if (a >= 0x040 && a <= 0x054) {
    uint32_t k = (a - 0x040) / 4;

    board.arg[k] = merge_bytes(board.arg[k], d, s);
  } else if (a == 0x058) {
    doorbell_t bell;

    if (!(s & 1)) return;
    bell.accepted = c;
    bell.seq = board.next_seq;
    bell.opcode = d & 0xf;
    memcpy(bell.word, board.arg, sizeof(bell.word));
    board.next_seq = (board.next_seq + 1) & 0xff;
    QUEUE_PUSH(board.doorbells, bell);
  } else if (a >= 0x100 && a < 0x200) {
    uint32_t k = (a - 0x100) >> 5;

    switch (a & 0x1c) {
      case 0x00:
        board.class_ctrl[k] = merge_bytes(board.class_ctrl[k], d, s) & 3;
        post_enables(c);
        break;
      case 0x04:
        board.class_rate[k] = merge_bytes(board.class_rate[k], d, s);
        break;
      case 0x08:
        board.class_burst[k] = merge_bytes(board.class_burst[k], d, s) & 0xffffff;
        break;
      case 0x0c:
        board.class_inflight[k] = merge_bytes(board.class_inflight[k], d, s) & 0xffffff;
        break;
      case 0x14:
        board.class_sigma[k] = merge_bytes(board.class_sigma[k], d, s);
        break;
      default:
        return;
    }
    post_class(c, k);
  }
}

void nmt_model_event(long long cycle, int flow, int len, int flags) {
  if (!board.open) return;
  if (nmt_model_post_event(model_cycle(cycle), (uint32_t)flow, (uint32_t)len, (uint32_t)flags) <
      0)
    board_fail("event of edge %lld reached the model after a cycle it already ran", cycle);
}

void nmt_model_completion(long long cycle, int cls, int bytes) {
  if (!board.open) return;
  if (nmt_model_post_completion(model_cycle(cycle), (uint32_t)cls, (uint32_t)bytes) < 0)
    board_fail("completion of edge %lld reached the model after a cycle it already ran", cycle);
}

/* A pause change driven in cycle c is seen from c + N_XOFF */
void nmt_model_xoff(long long cycle, int xoff) {
  uint32_t changed = (uint32_t)xoff ^ board.xoff;

  if (!board.open) return;
  for (uint32_t k = 0; k < NMT_CLASSES; k++)
    if (changed >> k & 1)
      if (nmt_model_post_pause(model_cycle(cycle) + NMT_N_XOFF, k, (uint32_t)xoff >> k & 1) !=
          NMT_MODEL_OK)
        board_fail("pause change of edge %lld reached the model too late", cycle);
  board.xoff = (uint32_t)xoff & 0xff;
}

/* ----------------------------------------------------------------------------
 * Command results
 * ----------------------------------------------------------------------------
 * The arguments go to the model in the order of the command table of the
 * specification, section 5.2, from the argument words of section 4.5.1.
 */
static void command_arguments(const doorbell_t *bell, uint32_t *a) {
  uint32_t flow = bell->word[0] & 0xffff;
  uint32_t tenant = bell->word[0] >> 16 & 0x3ff;
  uint32_t cls = bell->word[0] >> 28 & 0xf;
  uint32_t inv_weight = bell->word[1];
  uint32_t sigma = bell->word[2];
  uint32_t rate = bell->word[3];
  uint32_t inv_rate = bell->word[4];
  uint32_t burst = bell->word[5] & 0xffffff;

  memset(a, 0, 7 * sizeof(uint32_t));
  switch (bell->opcode) {
    case NMT_CMD_CFG_TENANT:
      a[0] = tenant;
      a[1] = cls;
      a[2] = inv_weight;
      a[3] = sigma;
      a[4] = rate;
      a[5] = inv_rate;
      a[6] = burst;
      break;
    case NMT_CMD_ADD_FLOW:
      a[0] = flow;
      a[1] = tenant;
      a[2] = inv_weight;
      a[3] = inv_rate;
      break;
    case NMT_CMD_REMOVE_FLOW:
      a[0] = flow;
      break;
    case NMT_CMD_MOVE_FLOW:
      a[0] = flow;
      a[1] = tenant;
      break;
    case NMT_CMD_SET_FLOW_WEIGHT:
      a[0] = flow;
      a[1] = inv_weight;
      break;
    case NMT_CMD_SET_FLOW_RATE:
      a[0] = flow;
      a[1] = inv_rate;
      break;
    case NMT_CMD_SET_TENANT_WEIGHT:
      a[0] = tenant;
      a[1] = inv_weight;
      break;
    case NMT_CMD_SET_TENANT_RATE:
      a[0] = tenant;
      a[1] = rate;
      a[2] = inv_rate;
      a[3] = burst;
      break;
    case NMT_CMD_FLUSH_TENANT:
      a[0] = tenant;
      break;
    default:
      break;
  }
}

/* Returns NMT_MODEL_OK, or NMT_MODEL_MISMATCH when the result cannot belong
 * to the oldest command without a result. The status is compared once the
 * model has run the effect cycle. */
int nmt_model_cmd_result(long long cycle, int result, int time_lo) {
  uint32_t   word = (uint32_t)result;
  uint32_t   opcode = word & 0xf;
  uint32_t   status = word >> 4 & 0xf;
  uint32_t   seq = word >> 8 & 0xff;
  uint64_t   from;
  uint64_t   effect;
  uint32_t   a[7];
  doorbell_t bell;
  long long  ticket;
  uint64_t   before = board.failures;

  (void)cycle;
  if (!board.open) return NMT_MODEL_ABSENT;
  if (!QUEUE_LEFT(board.doorbells)) {
    board_fail("command result 0x%08x with no doorbell waiting for it", word);
    return NMT_MODEL_MISMATCH;
  }
  bell = board.doorbells.item[board.doorbells.head++];
  if (bell.seq != seq || bell.opcode != opcode) {
    board_fail("command result 0x%08x, expected sequence %u and opcode %u", word, bell.seq,
               bell.opcode);
    return NMT_MODEL_MISMATCH;
  }

  from = bell.accepted + NMT_N_VIS;
  if (board.have_effect && board.last_effect + 1 > from) from = board.last_effect + 1;
  if (!find_cycle(from, (uint32_t)time_lo, 0xffffffffu, &effect)) {
    board_fail("command %u accepted in cycle %llu: no effect cycle from %llu has result time %u",
               seq, (unsigned long long)bell.accepted, (unsigned long long)from,
               (uint32_t)time_lo);
    return NMT_MODEL_MISMATCH;
  }
  board.last_effect = effect;
  board.have_effect = 1;

  command_arguments(&bell, a);
  ticket = nmt_model_post_command(effect, opcode, a[0], a[1], a[2], a[3], a[4], a[5], a[6]);
  if (ticket < 0) {
    board_fail("command %u with effect cycle %llu reached the model after it ran that cycle", seq,
               (unsigned long long)effect);
    return NMT_MODEL_MISMATCH;
  }
  QUEUE_PUSH(board.posted, ((posted_t){ticket, effect, seq, opcode, status}));
  return board.failures == before ? NMT_MODEL_OK : NMT_MODEL_MISMATCH;
}

static void compare_commands(void) {
  while (QUEUE_LEFT(board.posted)) {
    posted_t *p = &board.posted.item[board.posted.head];
    int       want = nmt_model_result(p->ticket);

    if (want == NMT_MODEL_PENDING) break;
    board.posted.head++;
    board.commands_checked++;
    if (want != (int)p->status)
      board_fail("command %u (opcode %u) at effect cycle %llu: status %u, model gives %d", p->seq,
                 p->opcode, (unsigned long long)p->effect, p->status, want);
  }
}

/* ----------------------------------------------------------------------------
 * Grants
 * ----------------------------------------------------------------------------
 */
static int command_could_precede(uint64_t decision) {
  return QUEUE_LEFT(board.doorbells) &&
         board.doorbells.item[board.doorbells.head].accepted + NMT_N_VIS <= decision;
}

/* Late decisions are failed one by one up to this count, and the rest once
 * in nmt_model_final, so that a design that misses the bound on every
 * release still runs its test to the end */
#define BOUND_REPORTED 4

/* The grant FIFO had room from the release on when no grant was held at the
 * channel from the cycle before the release. A time increment above
 * NMT_INC_BOUND between the due cycle and the decision leaves the bound out,
 * because the specification gives none there. */
static void release_bound(const held_t *g) {
  for (uint32_t k = 0; k < model.bound_count; k++) {
    const bound_t *b = &model.bound[k];

    if (!b->gate_held) {
      board.bound_gate++;
      continue;
    }
    if (b->fast_time) {
      board.bound_fast++;
      continue;
    }
    if (g->hold_edge >= 0 && model_cycle(g->hold_edge) + 1 >= b->visible) {
      board.bound_hold++;
      continue;
    }
    board.bound_checked++;
    board.measure_checked++;
    if (b->late > board.bound_worst) board.bound_worst = b->late;
    if (b->late > board.measure_worst) board.measure_worst = b->late;
    if (b->late <= 0) continue;
    board.bound_late++;
    board.measure_late++;
    if (board.bound_measure || board.bound_late > BOUND_REPORTED) continue;
    board_fail("release bound: %s %u due at %llu ns with %u entries ahead, visible in cycle "
               "%llu, decided in cycle %llu, %lld cycles after ceil(R) + 60 ns + 2k",
               b->tenant_entry ? "tenant" : "flow", b->id, (unsigned long long)b->due_ns,
               b->ahead, (unsigned long long)b->visible, (unsigned long long)b->decision,
               (long long)b->late);
  }
  model.bound_count = 0;
}

static void check_grant(const held_t *g, uint64_t decision) {
  uint32_t           want_flow = 0;
  uint32_t           want_class = 0;
  uint32_t           want_len = 0;
  unsigned long long want_time = 0;
  int                rc = nmt_model_decide(decision, &want_flow, &want_class, &want_len, &want_time);

  board.grants_checked++;
  board.last_decision = decision;
  board.have_decision = 1;
  if (rc == NMT_MODEL_NONE) {
    board_fail("grant %llu (flow %u, class %u, length %u, decision cycle %llu): no class may "
               "take part in that decision",
               (unsigned long long)board.grants_checked, g->flow, g->cls, g->len,
               (unsigned long long)decision);
    return;
  }
  if (rc != NMT_MODEL_OK) {
    board_fail("grant %llu: model cannot decide cycle %llu (%d)",
               (unsigned long long)board.grants_checked, (unsigned long long)decision, rc);
    return;
  }
  if (want_flow != g->flow || want_class != g->cls || want_len != g->len) {
    board_fail("grant %llu (flow %u, class %u, length %u, decision cycle %llu): the model "
               "grants flow %u, class %u, length %u",
               (unsigned long long)board.grants_checked, g->flow, g->cls, g->len,
               (unsigned long long)decision, want_flow, want_class, want_len);
    return;
  }

  /* The checker judges the design's grant once the model has confirmed its
   * flow, so that a mismatch is reported once */
  if (board.bucket && bucket_grant(board.bucket, g->flow, g->cls, g->len, g->time_ns) < 0)
    model.bucket_failures++;
  release_bound(g);

  /* A decision held back while the grant FIFO was never full. No bound is
   * specified, so this is counted and reported, not failed. */
  if (model.last_wait) {
    uint64_t since = decision - model.last_wait;
    uint64_t hold = model_cycle(g->hold_edge);

    if (g->hold_edge < 0 || hold + BOARD_WAIT_MARGIN < since) {
      if (model.last_wait > board.worst_wait) board.worst_wait = model.last_wait;
      if (board.wait_bound && model.last_wait > board.wait_bound) board.held_decisions++;
    }
  }
}

static void drain(int final) {
  while (QUEUE_LEFT(board.held)) {
    held_t  *g = &board.held.item[board.held.head];
    uint64_t from = model.cycle + (model.step == STEP_DECISION ? 1 : 0);
    uint64_t decision;

    if (board.have_decision && board.last_decision + 1 > from) from = board.last_decision + 1;
    if (!find_cycle(from, g->time_ns, UINT64_MAX, &decision)) {
      board_fail("grant of flow %u: no cycle from %llu has grant time %llu ns", g->flow,
                 (unsigned long long)from, g->time_ns);
      board.held.head++;
      continue;
    }
    if (command_could_precede(decision)) {
      if (!final) break;
      board_fail("grant of flow %u at cycle %llu checked before the result of a command "
                 "accepted in cycle %llu",
                 g->flow, (unsigned long long)decision,
                 (unsigned long long)board.doorbells.item[board.doorbells.head].accepted);
    }
    board.held.head++;
    check_grant(g, decision);
    compare_commands();
  }
  compare_commands();
  if (model.fluid_failures > board.fluid_reported) {
    fluid_violation_t v;

    board.fluid_reported = model.fluid_failures;
    if (fluid_first_violation(board.fluid, &v) == 1)
      board_fail("fluid share: %llu grants past the bound, the first flow %u of tenant %u, %s "
                 "by %.1f bytes at grant %llu",
                 (unsigned long long)fluid_violation_count(board.fluid), v.flow, v.tenant,
                 v.ahead ? "ahead" : "behind", v.ahead ? -v.lag : v.lag,
                 (unsigned long long)v.grant);
    else
      board_fail("fluid-share checker rejected a call (%llu so far)",
                 (unsigned long long)model.fluid_failures);
  }
  if (board.bucket && bucket_violation_count(board.bucket) > board.bucket_reported) {
    bucket_violation_t v;

    board.bucket_reported = bucket_violation_count(board.bucket);
    if (bucket_first_violation(board.bucket, &v) == 1 && v.kind == BUCKET_SHAPE)
      board_fail("token bucket: %llu grants past the bound, the first at grant %llu: %s %u sent "
                 "%llu bytes in [%llu, %llu] ns, %.3f bytes over",
                 (unsigned long long)board.bucket_reported, (unsigned long long)v.grant,
                 v.meter == BUCKET_CLASS ? "class" : "tenant", v.id, (unsigned long long)v.bytes,
                 (unsigned long long)v.start, (unsigned long long)v.end, v.excess);
    else if (bucket_first_violation(board.bucket, &v) == 1)
      board_fail("pacing: %llu grants past the bound, the first at grant %llu: flow %u granted "
                 "at %llu ns, %.3f ns before its release time",
                 (unsigned long long)board.bucket_reported, (unsigned long long)v.grant, v.id,
                 (unsigned long long)v.end, v.excess);
  }
  if (model.bucket_failures > board.bucket_errors_reported) {
    board.bucket_errors_reported = model.bucket_failures;
    board_fail("token-bucket checker rejected a call (%llu so far)",
               (unsigned long long)model.bucket_failures);
  }
}

/* Returns the number of failures found by this call, zero when every grant
 * checked so far agrees with the model. nmt_model_message gives the last. */
int nmt_model_grant(long long cycle, int flow, int cls, int len, long long time_ns) {
  return nmt_model_grant_held(cycle, flow, cls, len, time_ns, -1);
}

int nmt_model_grant_held(long long cycle, int flow, int cls, int len, long long time_ns,
                         long long hold_edge) {
  uint64_t before = board.failures;
  held_t   g = {(uint32_t)flow, (uint32_t)cls, (uint32_t)len, (unsigned long long)time_ns,
                hold_edge};

  (void)cycle;
  if (!board.open) {
    snprintf(board.message, sizeof(board.message), "model not open");
    return NMT_MODEL_ABSENT;
  }
  QUEUE_PUSH(board.held, g);
  drain(0);
  return (int)(board.failures - before);
}

int nmt_model_check(void) {
  uint64_t before = board.failures;

  if (!board.open) return NMT_MODEL_ABSENT;
  drain(0);
  return (int)(board.failures - before);
}

/* Checks every grant still held, runs the model to the cycle before the
 * given edge and fails when it still has a decision to make or backlog left */
int nmt_model_final(long long cycle) {
  uint64_t before = board.failures;
  uint64_t last = model_cycle(cycle);
  uint32_t flows[6] = {0};
  uint32_t tenants[6] = {0};

  if (!board.open) return NMT_MODEL_ABSENT;
  if (QUEUE_LEFT(board.doorbells))
    board_fail("%llu commands never posted a result",
               (unsigned long long)QUEUE_LEFT(board.doorbells));
  drain(1);
  if (last > model.cycle + 1) nmt_model_run(last - 1);
  compare_commands();

  if (model.possible_since != UINT64_MAX)
    board_fail("the model has a decision to make from cycle %llu that never came",
               (unsigned long long)model.possible_since);
  for (uint32_t k = 0; k < model.flows; k++)
    if (model.flow[k].state < 6) flows[model.flow[k].state]++;
  for (uint32_t k = 0; k < model.tenants; k++)
    if (model.tenant[k].state < 6) tenants[model.tenant[k].state]++;
  if (flows[NMT_FLOW_LISTED] || flows[NMT_FLOW_HEAD] || flows[NMT_FLOW_IN_SERVICE] ||
      flows[NMT_FLOW_WAITING] || tenants[NMT_TENANT_LISTED] || tenants[NMT_TENANT_REFILLING] ||
      tenants[NMT_TENANT_DEFERRED] || tenants[NMT_TENANT_WAITING])
    board_fail("backlog left in the model at cycle %llu: flows listed %u, head %u, in service "
               "%u, waiting %u; tenants listed %u, refilling %u, deferred %u, waiting %u",
               (unsigned long long)model.cycle, flows[NMT_FLOW_LISTED], flows[NMT_FLOW_HEAD],
               flows[NMT_FLOW_IN_SERVICE], flows[NMT_FLOW_WAITING], tenants[NMT_TENANT_LISTED],
               tenants[NMT_TENANT_REFILLING], tenants[NMT_TENANT_DEFERRED],
               tenants[NMT_TENANT_WAITING]);
  if (QUEUE_LEFT(board.posted))
    board_fail("%llu command results not compared", (unsigned long long)QUEUE_LEFT(board.posted));
  if (board.bucket) bucket_report(board.bucket, stdout);
  if (!board.bound_measure && board.bound_late > BOUND_REPORTED)
    board_fail("release bound: %llu decisions late in all, the worst by %lld cycles",
               (unsigned long long)board.bound_late, (long long)board.bound_worst);
  printf("model: release bound checked on %llu decisions, %llu late, worst %lld cycles against "
         "the bound; %llu not bounded as the class could not take part, %llu as a grant was "
         "held, %llu as the time increment was above 0x44924\n",
         (unsigned long long)board.bound_checked, (unsigned long long)board.bound_late,
         board.bound_checked ? (long long)board.bound_worst : 0LL,
         (unsigned long long)board.bound_gate, (unsigned long long)board.bound_hold,
         (unsigned long long)board.bound_fast);
  printf("model: %llu grants and %llu commands checked, longest wait for a decision with the "
         "grant channel ready %llu cycles, %llu decisions past the %llu-cycle bound\n",
         (unsigned long long)board.grants_checked, (unsigned long long)board.commands_checked,
         (unsigned long long)board.worst_wait, (unsigned long long)board.held_decisions,
         (unsigned long long)board.wait_bound);
  fflush(stdout);
  return (int)(board.failures - before);
}

long long nmt_model_grants_checked(void) { return (long long)board.grants_checked; }
long long nmt_model_commands_checked(void) { return (long long)board.commands_checked; }
int nmt_model_error_bits(void) { return (int)model.errors; }
int nmt_model_dropped(void) { return (int)model.dropped; }
long long nmt_model_fluid_grants(void) {
  return board.fluid ? (long long)fluid_grant_count(board.fluid) : 0;
}

void nmt_model_fluid_report(int worst_count) {
  if (board.fluid) fluid_report(board.fluid, stdout, (uint32_t)worst_count);
}

const char *nmt_model_message(void) { return board.message; }

/* ----------------------------------------------------------------------------
 * Shaping and release bound
 * ----------------------------------------------------------------------------
 */
int nmt_model_rate_mark(int tenant) {
  if (!board.bucket || tenant < 0) return NMT_MODEL_ABSENT;
  drain(0);
  return bucket_rate_mark(board.bucket, BUCKET_TENANT, (uint32_t)tenant) == BUCKET_OK
             ? NMT_MODEL_OK
             : NMT_MODEL_MISMATCH;
}

/* A long-run rate that cannot be decided fails, as a check that cannot run */
int nmt_model_rate_check(int tenant, int tolerance_ppm) {
  double error_ppm = 0;
  int    rc;

  if (!board.bucket || tenant < 0 || tolerance_ppm <= 0) return NMT_MODEL_ABSENT;
  drain(0);
  rc = bucket_rate_check(board.bucket, BUCKET_TENANT, (uint32_t)tenant, (uint32_t)tolerance_ppm,
                         &error_ppm);
  printf("model: tenant %d long-run rate %+.1f ppm against %d ppm: %s\n", tenant, error_ppm,
         tolerance_ppm, rc == BUCKET_OK ? "pass" : rc == BUCKET_VIOLATION ? "FAIL" : "cannot decide");
  fflush(stdout);
  if (rc == BUCKET_OK) return NMT_MODEL_OK;
  board_fail("tenant %d long-run rate %+.1f ppm against %d ppm%s", tenant, error_ppm,
             tolerance_ppm, rc == BUCKET_VIOLATION ? "" : ": cannot decide");
  return NMT_MODEL_MISMATCH;
}

long long nmt_model_bound_checked(void) { return (long long)board.bound_checked; }

/* Time base of the cycle that ends at the given edge, raw UQ48.16, from the
 * increments posted so far. -1 for a cycle the model has already passed. */
long long nmt_model_time_raw(long long edge) {
  uint64_t   cycle = model_cycle(edge);
  timebase_t clock = clock_now();

  if (!board.open || cycle < clock.cycle) return -1;
  if (time_cache.valid && time_cache.increments == board.increments.count &&
      time_cache.clock.cycle >= clock.cycle && time_cache.clock.cycle <= cycle)
    clock = time_cache.clock;
  while (clock.cycle < cycle) clock_step(&clock);
  time_cache.valid = 1;
  time_cache.increments = board.increments.count;
  time_cache.clock = clock;
  return (long long)clock.time;
}
long long nmt_model_bound_late(void) { return (long long)board.bound_late; }
long long nmt_model_meets(int kind) {
  if (kind < 0 || kind >= NMT_MEET_KINDS) return -1;
  return (long long)model.meets[kind];
}
long long nmt_model_paced_grants(void) {
  bucket_pace_stats_t stats;
  long long           total = 0;

  if (!board.bucket) return 0;
  for (uint32_t k = 0; k < board.flows; k++)
    if (bucket_pace_stats(board.bucket, k, &stats) == BUCKET_OK) total += (long long)stats.grants;
  return total;
}

long long nmt_model_tenant_bytes(int tenant) {
  bucket_meter_stats_t stats;

  if (!board.bucket || tenant < 0) return -1;
  if (bucket_meter_stats(board.bucket, BUCKET_TENANT, (uint32_t)tenant, &stats) != BUCKET_OK)
    return -1;
  return (long long)stats.bytes;
}
