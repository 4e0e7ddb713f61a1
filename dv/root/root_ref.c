/* ============================================================================
 * root_ref.c : cycle reference of the class root
 * ============================================================================
 */
#include <stdint.h>
#include <string.h>

#include "root_ref.h"

/* ----------------------------------------------------------------------------
 * Constants of the block specification
 * ----------------------------------------------------------------------------
 */
#define CLASSES      8
#define N_VIS        24
#define N_XOFF       3
#define HISTORY      64
#define TOKEN_BITS   52
#define TOKEN_FRAC   26
#define TIME_FRAC    16
#define INFLIGHT_MAX 0xffffffu

typedef struct {
  uint32_t enable;
  uint32_t class_enable;
  uint32_t class_shape;
  uint32_t rate[CLASSES];
  uint32_t burst[CLASSES];
  uint32_t limit[CLASSES];
} regs_t;

typedef struct {
  int      valid;
  uint32_t cls;
  uint32_t len;
} charge_t;

typedef struct {
  int      valid;
  uint32_t cls;
  uint32_t bytes;
} completion_t;

static struct {
  int64_t      cycle;
  regs_t       staged;
  regs_t       written[HISTORY];
  uint32_t     increment[HISTORY];
  uint32_t     xoff[HISTORY];
  charge_t     charge[HISTORY];
  completion_t completion[HISTORY];
  int64_t      tokens[CLASSES];
  uint32_t     inflight[CLASSES];
} ref;

static void reset_regs(regs_t *r) {
  memset(r, 0, sizeof(*r));
  r->class_enable = 0xff;
  for (int k = 0; k < CLASSES; k++) r->limit[k] = INFLIGHT_MAX;
}

/* Two's complement at the token width */
static int64_t wrap_tokens(int64_t value) {
  uint64_t bits = (uint64_t)value & ((1ull << TOKEN_BITS) - 1);

  if (bits >> (TOKEN_BITS - 1)) bits |= ~((1ull << TOKEN_BITS) - 1);
  return (int64_t)bits;
}

/* Register values written in cycle n, reset values before cycle 0 */
static const regs_t *written(int64_t n) {
  static regs_t reset;

  if (n < 0) {
    reset_regs(&reset);
    return &reset;
  }
  return &ref.written[n % HISTORY];
}

static uint32_t increment(int64_t n) {
  return n < 0 ? ROOT_REF_INC_RESET : ref.increment[n % HISTORY];
}

void root_ref_reset(void) {
  memset(&ref, 0, sizeof(ref));
  reset_regs(&ref.staged);
  ref.cycle = -1;
}

void root_ref_set_class(uint32_t cls, uint32_t rate, uint32_t burst, uint32_t limit) {
  ref.staged.rate[cls] = rate;
  ref.staged.burst[cls] = burst;
  ref.staged.limit[cls] = limit;
}

/* ----------------------------------------------------------------------------
 * One cycle
 * ----------------------------------------------------------------------------
 */
void root_ref_cycle(uint32_t enable, uint32_t class_enable, uint32_t class_shape,
                    uint32_t time_inc, uint32_t xoff, uint32_t listed, uint32_t cpl_valid,
                    uint32_t cpl_class, uint32_t cpl_bytes, uint32_t *ready,
                    uint32_t *take_valid, uint32_t *take_class, uint32_t *xoff_seen,
                    uint32_t *underflow) {
  int64_t       n = ++ref.cycle;
  const regs_t *seen;
  const regs_t *before;
  charge_t     *landing;
  completion_t *visible;
  uint32_t      paused;

  ref.staged.enable = enable & 1;
  ref.staged.class_enable = class_enable & 0xff;
  ref.staged.class_shape = class_shape & 0xff;
  ref.written[n % HISTORY] = ref.staged;
  ref.increment[n % HISTORY] = time_inc;
  ref.xoff[n % HISTORY] = xoff & 0xff;

  /* Entries of this cycle are filled in below, so clear the slots first */
  ref.charge[(n + N_VIS) % HISTORY].valid = 0;
  ref.completion[(n + N_VIS) % HISTORY].valid = cpl_valid;
  ref.completion[(n + N_VIS) % HISTORY].cls = cpl_class;
  ref.completion[(n + N_VIS) % HISTORY].bytes = cpl_bytes;

  /* Fill: rate x increment of n - 2, rate and burst as seen in n - 1 */
  before = written(n - 1 - N_VIS);
  for (int k = 0; k < CLASSES; k++) {
    uint64_t gain = 0;
    int64_t  cap = (int64_t)before->burst[k] << TOKEN_FRAC;

    if (n >= 2) gain = ((uint64_t)before->rate[k] * increment(n - 2)) >> TIME_FRAC;
    ref.tokens[k] = wrap_tokens(ref.tokens[k] + (int64_t)gain);
    if (ref.tokens[k] > cap) ref.tokens[k] = cap;
  }

  /* Charges of the decision N_VIS cycles ago, then the completion */
  *ready = 0;
  *take_valid = 0;
  *take_class = 0;
  *underflow = 0;
  landing = &ref.charge[n % HISTORY];
  if (n >= N_VIS && landing->valid) {
    uint64_t sum = (uint64_t)ref.inflight[landing->cls] + landing->len;

    ref.tokens[landing->cls] =
        wrap_tokens(ref.tokens[landing->cls] - ((int64_t)landing->len << TOKEN_FRAC));
    ref.inflight[landing->cls] = sum > INFLIGHT_MAX ? INFLIGHT_MAX : (uint32_t)sum;
  }
  visible = &ref.completion[n % HISTORY];
  if (n >= N_VIS && visible->valid) {
    if (visible->bytes > ref.inflight[visible->cls]) {
      ref.inflight[visible->cls] = 0;
      *underflow = 1;
    } else {
      ref.inflight[visible->cls] -= visible->bytes;
    }
  }

  /* Root of section 6.2 */
  seen = written(n - N_VIS);
  paused = n >= N_XOFF ? ref.xoff[(n - N_XOFF) % HISTORY] : 0;
  *xoff_seen = paused;
  for (int k = 0; k < CLASSES; k++) {
    int takes_part = seen->enable && ((seen->class_enable >> k) & 1) && !((paused >> k) & 1) &&
                     (!((seen->class_shape >> k) & 1) || ref.tokens[k] >= 0) &&
                     ref.inflight[k] < seen->limit[k] && ((listed >> k) & 1);

    if (takes_part) *ready |= 1u << k;
  }
  for (int k = CLASSES - 1; k >= 0; k--) {
    if ((*ready >> k) & 1) {
      *take_valid = 1;
      *take_class = (uint32_t)k;
    }
  }
}

/* A decision of this cycle, charged N_VIS cycles later */
void root_ref_decide(uint32_t cls, uint32_t len) {
  charge_t *slot = &ref.charge[(ref.cycle + N_VIS) % HISTORY];

  slot->valid = 1;
  slot->cls = cls;
  slot->len = len;
}

long long root_ref_tokens(uint32_t cls) { return ref.tokens[cls % CLASSES]; }

uint32_t root_ref_inflight(uint32_t cls) { return ref.inflight[cls % CLASSES]; }
