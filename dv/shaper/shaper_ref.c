/* ============================================================================
 * shaper_ref.c : token-bucket and pacing reference, from the specification
 * ============================================================================
 * Formats and rules follow the Normanton-TM Block Specification, sections
 * 5.6, 6.1, 6.7 and 6.8. Nothing here is taken from the RTL. Wide values are
 * held in 128-bit integers: the time base and release times are UQ64.16 and
 * UQ64.22, tokens SQ26.26.
 */
#include <stdint.h>
#include <stdlib.h>

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 u128;
typedef __int128          s128;

#define TIME_FRAC    16
#define RATE_FRAC    26
#define REL_FRAC     22
#define TOKENS_W     52
#define ELAPSED_MAX  ((u128)1 << (34 + TIME_FRAC))
#define TIME_MASK    (((u128)1 << 80) - 1)
#define RELEASE_MASK (((u128)1 << 86) - 1)

enum { OP_FILL, OP_CONFIG, OP_PACE };

/* Paths taken, so that a test can show its operands reached every one */
enum { HIT_SATURATE, HIT_CAP, HIT_NEGATIVE, HIT_ZERO, HIT_ROUND_UP, HIT_STORED, HIT_NOW, HITS };
static uint64_t hits[HITS];

typedef struct {
  uint32_t rate;
  uint32_t inv_rate;
  uint32_t burst;
  u128     filled;
  int64_t  tokens;
} bucket_t;

static bucket_t *buckets;

/* Results of the last operation */
static int64_t  out_tokens;
static int      out_wait;
static u128     out_release;
static uint32_t out_key;
static int      out_due;

/* ----------------------------------------------------------------------------
 * Arithmetic
 * ----------------------------------------------------------------------------
 */
static u128 join(uint64_t high, uint64_t low) { return ((u128)high << 64) | low; }

/* Tokens wrap at the width of SQ26.26 */
static int64_t wrap_tokens(s128 value) {
  uint64_t bits = (uint64_t)value & ((1ull << TOKENS_W) - 1);
  if (bits >> (TOKENS_W - 1)) bits |= ~((1ull << TOKENS_W) - 1);
  return (int64_t)bits;
}

/* Fill to now: add rate x elapsed truncated, cap at the burst, set u to now */
static s128 fill(const bucket_t *b, u128 now) {
  u128 elapsed = (now - b->filled) & TIME_MASK;
  s128 tokens;

  if (elapsed > ELAPSED_MAX) {
    elapsed = ELAPSED_MAX;
    hits[HIT_SATURATE]++;
  }
  tokens = (s128)b->tokens + (s128)(((u128)b->rate * elapsed) >> TIME_FRAC);
  if (tokens > ((s128)b->burst << RATE_FRAC)) {
    tokens = (s128)b->burst << RATE_FRAC;
    hits[HIT_CAP]++;
  }
  return tokens;
}

static uint64_t ceil_ns(u128 release) {
  return (uint64_t)((release >> REL_FRAC) + ((release & ((1u << REL_FRAC) - 1)) != 0));
}

static void finish_release(u128 release, u128 now, int always_due) {
  uint64_t whole = ceil_ns(release);
  out_release = release & RELEASE_MASK;
  out_key = (uint32_t)whole & 0xffffffu;
  out_due = always_due || whole <= (uint64_t)(now >> TIME_FRAC);
}

/* now + deficit x inverse rate, rounded up to the release fraction */
static void bucket_release(const bucket_t *b, u128 now) {
  u128 debt = b->tokens < 0 ? (u128)(-(s128)b->tokens) : 0;
  u128 product = debt * b->inv_rate;
  u128 unit = (u128)1 << RATE_FRAC;
  if (product % unit) hits[HIT_ROUND_UP]++;
  if (b->tokens < 0) hits[HIT_NEGATIVE]++;
  if (b->tokens == 0) hits[HIT_ZERO]++;
  finish_release((now << (REL_FRAC - TIME_FRAC)) + (product + unit - 1) / unit, now, 0);
  out_tokens = b->tokens;
  out_wait = b->rate != 0 && b->tokens < 0;
}

/* ----------------------------------------------------------------------------
 * DPI entry points
 * ----------------------------------------------------------------------------
 */
uint64_t sh_ref_hits(int path) { return hits[path]; }

void sh_ref_reset(int tenants) {
  free(buckets);
  buckets = (bucket_t *)calloc((size_t)tenants, sizeof(bucket_t));
}

void sh_ref_op(int op, int tenant, uint64_t now_high, uint64_t now_low, int len, uint32_t rate,
               uint32_t inv_rate, uint32_t burst, int init, uint64_t release_high,
               uint64_t release_low, int new_backlog) {
  u128 now = join(now_high, now_low) & TIME_MASK;

  if (op == OP_PACE) {
    u128 stored = join(release_high, release_low) & RELEASE_MASK;
    u128 now_release = now << (REL_FRAC - TIME_FRAC);
    u128 release;
    if (new_backlog) {
      release = now_release > stored ? now_release : stored;
      hits[now_release > stored ? HIT_NOW : HIT_STORED]++;
    } else {
      release = stored + (u128)(uint32_t)len * inv_rate;
    }
    finish_release(release & RELEASE_MASK, now, inv_rate == 0);
    out_tokens = 0;
    out_wait = 0;
    return;
  }

  {
    bucket_t *b = &buckets[tenant];
    if (op == OP_CONFIG) {
      if (init) {
        b->tokens = (int64_t)burst << RATE_FRAC;
      } else {
        s128 tokens = fill(b, now);
        if (tokens > ((s128)burst << RATE_FRAC)) tokens = (s128)burst << RATE_FRAC;
        b->tokens = wrap_tokens(tokens);
      }
      b->rate = rate;
      b->inv_rate = inv_rate;
      b->burst = burst;
    } else {
      b->tokens = wrap_tokens(fill(b, now) - ((s128)len << RATE_FRAC));
    }
    b->filled = now;
    bucket_release(b, now);
  }
}

int64_t  sh_ref_tokens(void) { return out_tokens; }
int      sh_ref_wait(void) { return out_wait; }
uint64_t sh_ref_release_high(void) { return (uint64_t)(out_release >> 64); }
uint64_t sh_ref_release_low(void) { return (uint64_t)out_release; }
uint32_t sh_ref_key(void) { return out_key; }
int      sh_ref_due(void) { return out_due; }

#ifdef __cplusplus
}
#endif
