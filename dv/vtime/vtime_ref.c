/* ============================================================================
 * vtime_ref.c : virtual-time reference, from the block specification
 * ============================================================================
 * Tags, virtual times and keys follow the Normanton-TM Block Specification,
 * sections 6.1, 6.3, 6.4 and 6.11. Nothing here is taken from the RTL.
 */
#include <stdint.h>
#include <stdlib.h>

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define CLASSES    8
#define D_V        16
#define KEY_MASK   0xffffffu
#define KEY_HALF   0x800000u
#define LEAD_LIMIT ((1ull << 38) + (1ull << 16))

enum { OP_READ, OP_TAG, OP_CHARGE, OP_CLAMP, OP_REBASE, OP_CHARGE_PRODUCT };
enum { LEVEL_TENANT, LEVEL_CLASS };

/* Paths taken, so that a test can show its operands reached every one */
enum { HIT_LATER, HIT_NOT_LATER, HIT_HEAD_CLAMP, HIT_KEY_WRAP, HIT_CLASS_CLAMP, HIT_TAG_WRAP, HITS };
static uint64_t hits[HITS];

static uint64_t *tenant_vtime;
static uint32_t  tenant_count;

/* Every charged value of a class, W(0), W(1), ... */
static uint64_t *class_history[CLASSES];
static uint64_t  class_charges[CLASSES];
static uint64_t  class_size[CLASSES];

/* ----------------------------------------------------------------------------
 * Arithmetic
 * ----------------------------------------------------------------------------
 */
static uint32_t key_of(uint64_t tag) { return (uint32_t)(tag >> 16) & KEY_MASK; }

static int key_le(uint32_t a, uint32_t b) { return ((b - a) & KEY_MASK) < KEY_HALF; }

static int key_lt(uint32_t a, uint32_t b) { return key_le(a, b) && a != b; }

/* F counts as later than V when it leads by 1 to 2^38 + 2^16 - 1 raw units */
static int tag_later(uint64_t tag, uint64_t vtime) {
  uint64_t lead = tag - vtime;
  return lead >= 1 && lead < LEAD_LIMIT;
}

/* V takes v + ((m - v) mod 2^24) with a zero fraction when m is later */
static uint64_t clamp(uint64_t vtime, uint32_t key) {
  uint64_t whole = vtime >> 16;
  uint32_t k = (uint32_t)whole & KEY_MASK;

  if (!key_lt(k, key)) return vtime;
  if (key < k) hits[HIT_KEY_WRAP]++;
  return (whole + ((key - k) & KEY_MASK)) << 16;
}

/* b is later than a when b - a lies in 1 to 2^63 - 1 */
static uint64_t later_of(uint64_t a, uint64_t b) {
  uint64_t diff = b - a;
  return (diff != 0 && diff < (1ull << 63)) ? b : a;
}

static uint64_t sigma_step(uint32_t len, uint64_t sigma) { return ((uint64_t)len * sigma) >> 8; }

static uint64_t length_tag(uint32_t len, uint32_t inv_weight) {
  return (uint64_t)len * inv_weight;
}

/* W(n - 1 - D_V) after n charges, or zero */
static uint64_t class_seen(int c) {
  if (class_charges[c] <= D_V) return 0;
  return class_history[c][class_charges[c] - 1 - D_V];
}

static uint64_t class_newest(int c) {
  if (class_charges[c] == 0) return 0;
  return class_history[c][class_charges[c] - 1];
}

static void class_push(int c, uint64_t value) {
  if (class_charges[c] == class_size[c]) {
    class_size[c] = class_size[c] ? 2 * class_size[c] : 1024;
    class_history[c] = (uint64_t *)realloc(class_history[c], class_size[c] * sizeof(uint64_t));
  }
  class_history[c][class_charges[c]++] = value;
}

static uint64_t parent_vtime(int level, int parent) {
  return level == LEVEL_TENANT ? tenant_vtime[parent] : class_seen(parent);
}

/* ----------------------------------------------------------------------------
 * DPI entry points
 * ----------------------------------------------------------------------------
 */
uint64_t vt_ref_hits(int path) { return hits[path]; }

void vt_ref_reset(int tenants) {
  free(tenant_vtime);
  tenant_count = (uint32_t)tenants;
  tenant_vtime = (uint64_t *)calloc(tenant_count, sizeof(uint64_t));
  for (int c = 0; c < CLASSES; c++) class_charges[c] = 0;
}

void vt_ref_poke(int tenant, uint64_t value) { tenant_vtime[tenant] = value; }

uint64_t vt_ref_peek(int level, int parent) { return parent_vtime(level, parent); }

uint64_t vt_ref_class_vtime(int c) { return class_seen(c); }

/* W(n - 1 - D_V + w), the class value w charges later, or zero */
uint64_t vt_ref_class_window(int c, int w) {
  if (class_charges[c] + w <= D_V) return 0;
  return class_history[c][class_charges[c] + w - 1 - D_V];
}

void vt_ref_op(int op, int level, int parent, int parent_new, uint64_t tag, int len,
               uint32_t inv_weight, uint64_t sigma, uint32_t key, int new_backlog, int clamp_head,
               uint64_t product, uint64_t *start, uint64_t *finish) {
  uint64_t v = parent_vtime(level, parent);

  switch (op) {
    case OP_TAG: {
      uint64_t s = (new_backlog && !tag_later(tag, v)) ? v : tag;
      hits[tag_later(tag, v) ? HIT_LATER : HIT_NOT_LATER]++;
      if (tag_later(tag, v) && tag < v) hits[HIT_TAG_WRAP]++;
      if (clamp_head && level == LEVEL_TENANT && clamp(v, key_of(s)) != v) hits[HIT_HEAD_CLAMP]++;
      *start = s;
      *finish = s + length_tag((uint32_t)len, inv_weight);
      if (clamp_head && level == LEVEL_TENANT) tenant_vtime[parent] = clamp(v, key_of(s));
      return;
    }
    case OP_CHARGE:
    case OP_CHARGE_PRODUCT:
      if (level == LEVEL_TENANT) {
        tenant_vtime[parent] += sigma_step((uint32_t)len, sigma);
        *start = *finish = tenant_vtime[parent];
      } else {
        /* The product form carries L x sigma with the request */
        uint64_t step = op == OP_CHARGE_PRODUCT ? product : sigma_step((uint32_t)len, sigma);
        uint64_t c = clamp(class_seen(parent), key);
        if (later_of(class_newest(parent), c) != class_newest(parent)) hits[HIT_CLASS_CLAMP]++;
        uint64_t w = later_of(class_newest(parent), c) + step;
        class_push(parent, w);
        *start = *finish = w;
      }
      return;
    case OP_CLAMP:
      tenant_vtime[parent] = clamp(v, key);
      *start = *finish = tenant_vtime[parent];
      return;
    case OP_REBASE: {
      uint64_t v_new = parent_vtime(level, parent_new);
      uint64_t g = v_new + (tag_later(tag, v) ? tag - v : 0);
      *start = g;
      *finish = g + length_tag((uint32_t)len, inv_weight);
      return;
    }
    default:
      *start = *finish = v;
      return;
  }
}

#ifdef __cplusplus
}
#endif
