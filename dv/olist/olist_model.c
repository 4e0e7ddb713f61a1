/* ============================================================================
 * olist_model.c : sorted-list reference model of nmt_olist
 * ============================================================================
 */
#include "olist_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

struct olm_entry {
  int id;
  int rank;
  int key;
};

struct olm_list {
  int count;
  struct olm_entry *entries;
};

static int parent_count;
static int child_limit;
static int head_size;
static int location_enabled;
static struct olm_list *lists;
static int location[OLM_IDS];
static int last_position;
static int bound_valid;
static struct olm_entry bound;
static int ext_valid;
static int ext_id;
static int last_bound_won;
static int last_ext_status;
static int last_ext_defined;
static struct olm_entry last_ext_entry;
static char error_text[256];

/* ----------------------------------------------------------------------------
 * Key order
 * ----------------------------------------------------------------------------
 */
int olm_key_le(int a, int b) {
  return ((unsigned)(b - a) & OLM_KEY_MASK) < OLM_KEY_HALF;
}

int olm_key_lt(int a, int b) {
  return olm_key_le(a, b) && ((a ^ b) & OLM_KEY_MASK) != 0;
}

static int key_later(int a, int b) {
  return olm_key_le(a, b) ? b : a;
}

static int key_distance(int a, int b) {
  int diff = (b - a) & OLM_KEY_MASK;
  return diff >= OLM_KEY_HALF ? OLM_KEY_MASK + 1 - diff : diff;
}

/* ----------------------------------------------------------------------------
 * Set-up
 * ----------------------------------------------------------------------------
 */
void olm_reset(void) {
  for (int p = 0; p < parent_count; p++) lists[p].count = 0;
  for (int i = 0; i < OLM_IDS; i++) location[i] = -1;
  error_text[0] = '\0';
  bound_valid = 0;
  ext_valid = 0;
}

int olm_create(int parents, int max_children, int head_n, int loc_en) {
  if (lists) {
    for (int p = 0; p < parent_count; p++) free(lists[p].entries);
    free(lists);
  }
  if (head_n < 1 || head_n > 64 || parents < 1 || max_children < 1) return 1;
  parent_count = parents;
  child_limit = max_children;
  head_size = head_n;
  location_enabled = loc_en;
  lists = (struct olm_list *)calloc((size_t)parents, sizeof(*lists));
  if (!lists) return 1;
  for (int p = 0; p < parents; p++) {
    /* one spare place holds the pushed entry of a PUSH_DEQ */
    lists[p].entries =
        (struct olm_entry *)calloc((size_t)max_children + 1, sizeof(struct olm_entry));
    if (!lists[p].entries) return 1;
  }
  olm_reset();
  return 0;
}

/* ----------------------------------------------------------------------------
 * Preconditions
 * ----------------------------------------------------------------------------
 */
/* Ranks are checked against ranks and keys against keys, because the release
 * list carries a time as rank and an arrival stamp as key. */
/* The listed values and the new one must fit in one window shorter than
 * 2^23. Every pair is always within 2^23 one way or the other, so the test
 * takes each listed value's signed offset from the new one and checks the
 * spread of the offsets. */
static int check_window(const struct olm_list *list, int value, int is_rank, const char *what) {
  int low = 0;
  int high = 0;
  int low_id = -1;
  int high_id = -1;
  for (int i = 0; i < list->count; i++) {
    const struct olm_entry *e = &list->entries[i];
    int offset = ((is_rank ? e->rank : e->key) - value) & OLM_KEY_MASK;
    if (offset >= OLM_KEY_HALF) offset -= OLM_KEY_MASK + 1;
    if (offset < low) {
      low = offset;
      low_id = e->id;
    }
    if (offset > high) {
      high = offset;
      high_id = e->id;
    }
  }
  if (high - low >= OLM_KEY_HALF) {
    snprintf(error_text, sizeof(error_text),
             "%s 0x%06x and the listed %s from id %d (0x%06x) to id %d (0x%06x) span 2^23 or more",
             what, value & OLM_KEY_MASK, is_rank ? "ranks" : "keys", low_id,
             (value + low) & OLM_KEY_MASK, high_id, (value + high) & OLM_KEY_MASK);
    return 1;
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * List steps
 * ----------------------------------------------------------------------------
 */
static void insert_entry(struct olm_list *list, int parent, struct olm_entry e) {
  int at = list->count;
  while (at > 0 && !olm_key_le(list->entries[at - 1].rank, e.rank)) at--;
  memmove(&list->entries[at + 1], &list->entries[at],
          (size_t)(list->count - at) * sizeof(e));
  list->entries[at] = e;
  list->count++;
  location[e.id] = parent;
}

static struct olm_entry remove_at(struct olm_list *list, int at) {
  struct olm_entry e = list->entries[at];
  memmove(&list->entries[at], &list->entries[at + 1],
          (size_t)(list->count - at - 1) * sizeof(e));
  list->count--;
  location[e.id] = -1;
  return e;
}

/* Place of an entry pushed after every listed entry of equal or smaller rank */
static int insert_position(const struct olm_list *list, int rank) {
  int at = list->count;
  while (at > 0 && !olm_key_le(list->entries[at - 1].rank, rank)) at--;
  return at;
}

/* Returns the position of the DEQ winner, DEQ_BOUND when the bound entry
 * wins, or DEQ_NONE when the list is empty and no bound is carried, and sets
 * the clamped key. The bound is compared as if pushed after the list, so it
 * loses every rank tie, and the clamp runs over the list and the bound. */
#define DEQ_NONE  (-1)
#define DEQ_BOUND (-2)

static int deq_position(const struct olm_list *list, int req_key, int *clamped) {
  int smallest = bound_valid ? bound.key : req_key;
  int have = bound_valid;
  int bound_at = bound_valid ? insert_position(list, bound.rank) : -1;
  for (int i = 0; i < list->count; i++) {
    if (!have || olm_key_lt(list->entries[i].key, smallest)) smallest = list->entries[i].key;
    have = 1;
  }
  *clamped = req_key;
  if (!have) return DEQ_NONE;
  *clamped = key_later(req_key, smallest);
  for (int i = 0; i <= list->count; i++) {
    if (i == bound_at && olm_key_le(bound.key, *clamped)) return DEQ_BOUND;
    if (i < list->count && olm_key_le(list->entries[i].key, *clamped)) return i;
  }
  return DEQ_NONE;
}

static int find_entry(const struct olm_list *list, int id) {
  for (int at = 0; at < list->count; at++)
    if (list->entries[at].id == id) return at;
  return -1;
}

static int head_length(const struct olm_list *list) {
  return list->count < head_size ? list->count : head_size;
}

/* ----------------------------------------------------------------------------
 * Requests
 * ----------------------------------------------------------------------------
 */
int olm_apply(int op, int parent, int id, int rank, int key, int req_key,
              int *status, int *out_id, int *out_rank, int *out_key,
              int *out_req_key, int *defined, int *head_changed,
              int *head_count) {
  struct olm_entry pushed = {id & 0xffff, rank & OLM_KEY_MASK, key & OLM_KEY_MASK};
  struct olm_entry result = {0, 0, 0};
  struct olm_entry before[64];
  int before_count;
  int clamped = req_key & OLM_KEY_MASK;
  int decision = op == OLM_DEQ || op == OLM_PUSH_DEQ;
  int with_bound = decision && bound_valid;
  int with_ext = decision && ext_valid;
  int at;

  *status = OLM_BADOP;
  *out_id = 0;
  *out_rank = 0;
  *out_key = 0;
  *out_req_key = 0;
  *defined = 0;
  *head_changed = 0;
  *head_count = 0;
  last_position = -1;
  last_bound_won = 0;
  last_ext_status = OLM_BADOP;
  last_ext_defined = 0;
  memset(&last_ext_entry, 0, sizeof(last_ext_entry));

  /* options apply to this request only, and to decisions only */
  bound_valid = with_bound;
  ext_valid = 0;

  if (parent < 0 || parent >= parent_count) {
    snprintf(error_text, sizeof(error_text), "parent %d out of range", parent);
    bound_valid = 0;
    return 1;
  }
  struct olm_list *list = &lists[parent];

  before_count = head_length(list);
  memcpy(before, list->entries, (size_t)before_count * sizeof(before[0]));

  /* preconditions of the caller */
  if (op == OLM_PUSH || op == OLM_PUSH_DEQ) {
    if (location[pushed.id] >= 0) {
      snprintf(error_text, sizeof(error_text), "id %d pushed while listed on parent %d",
               pushed.id, location[pushed.id]);
      bound_valid = 0;
      return 2;
    }
    if (check_window(list, pushed.rank, 1, "pushed rank") ||
        check_window(list, pushed.key, 0, "pushed key")) {
      bound_valid = 0;
      return 3;
    }
  }
  if (decision && check_window(list, clamped, 0, "request key")) {
    bound_valid = 0;
    return 3;
  }
  if (op == OLM_PUSH_DEQ && key_distance(pushed.key, clamped) >= OLM_KEY_HALF) {
    snprintf(error_text, sizeof(error_text), "request key 0x%06x is not within 2^23 of pushed key",
             clamped);
    bound_valid = 0;
    return 3;
  }
  if (with_bound) {
    if (check_window(list, bound.rank, 1, "bound rank") ||
        check_window(list, bound.key, 0, "bound key")) {
      bound_valid = 0;
      return 3;
    }
    if (key_distance(bound.key, clamped) >= OLM_KEY_HALF ||
        (op == OLM_PUSH_DEQ && (key_distance(bound.rank, pushed.rank) >= OLM_KEY_HALF ||
                                key_distance(bound.key, pushed.key) >= OLM_KEY_HALF))) {
      snprintf(error_text, sizeof(error_text),
               "bound (rank 0x%06x key 0x%06x) is not within 2^23 of the request", bound.rank,
               bound.key);
      bound_valid = 0;
      return 3;
    }
    if (op == OLM_PUSH_DEQ && bound.id == pushed.id) {
      snprintf(error_text, sizeof(error_text), "bound id %d equals the pushed id", bound.id);
      bound_valid = 0;
      return 4;
    }
  }
  if (with_ext && ((op == OLM_PUSH_DEQ && ext_id == pushed.id) ||
                   (with_bound && ext_id == bound.id))) {
    snprintf(error_text, sizeof(error_text), "extracted id %d equals the pushed or the bound id",
             ext_id);
    bound_valid = 0;
    return 4;
  }

  /* EXTRACT option first */
  if (with_ext) {
    last_ext_defined = OLM_DEFINED_EXT_STATUS;
    if (location_enabled) {
      last_ext_status = OLM_ABSENT;
      at = find_entry(list, ext_id);
      if (at >= 0) {
        last_ext_entry = remove_at(list, at);
        last_ext_status = OLM_OK;
        last_ext_defined |= OLM_DEFINED_EXT_ENTRY;
      }
    }
  }

  switch (op) {
    case OLM_PUSH:
      if (list->count >= child_limit) {
        *status = OLM_FULL;
        break;
      }
      insert_entry(list, parent, pushed);
      result = pushed;
      *status = OLM_OK;
      *defined = OLM_DEFINED_ENTRY;
      break;

    case OLM_DEQ:
    case OLM_PUSH_DEQ:
      if (op == OLM_PUSH_DEQ) {
        /* FULL is judged after the EXTRACT option, which then removed nothing */
        if (list->count >= child_limit) {
          *status = OLM_FULL;
          break;
        }
        insert_entry(list, parent, pushed);
      }
      *defined = OLM_DEFINED_KEY;
      at = deq_position(list, clamped, &clamped);
      if (at == DEQ_NONE) {
        *status = OLM_EMPTY;
        break;
      }
      *status = OLM_OK;
      *defined |= OLM_DEFINED_ENTRY;
      if (at == DEQ_BOUND) {
        /* nothing removed, and a pushed entry stays listed */
        last_bound_won = 1;
        result = bound;
        break;
      }
      last_position = at;
      result = remove_at(list, at);
      break;

    case OLM_EXTRACT:
      if (!location_enabled) break;
      *status = OLM_ABSENT;
      at = find_entry(list, pushed.id);
      if (at >= 0) {
        last_position = at;
        result = remove_at(list, at);
        *status = OLM_OK;
        *defined = OLM_DEFINED_ENTRY;
      }
      break;

    case OLM_DEQ_HEAD:
      if (list->count == 0) {
        *status = OLM_EMPTY;
        break;
      }
      last_position = 0;
      result = remove_at(list, 0);
      *status = OLM_OK;
      *defined = OLM_DEFINED_ENTRY;
      break;

    default:
      break;
  }

  bound_valid = 0;
  *out_id = result.id;
  *out_rank = result.rank;
  *out_key = result.key;
  *out_req_key = clamped;

  /* head report when the first entries differ */
  *head_count = head_length(list);
  if (*head_count != before_count) {
    *head_changed = 1;
  } else {
    for (int i = 0; i < before_count; i++) {
      if (memcmp(&before[i], &list->entries[i], sizeof(before[i])) != 0) *head_changed = 1;
    }
  }
  return 0;
}

void olm_option_result(int *bound_won, int *ext_status, int *ext_id_out, int *ext_rank,
                       int *ext_key, int *defined) {
  *bound_won = last_bound_won;
  *ext_status = last_ext_status;
  *ext_id_out = last_ext_entry.id;
  *ext_rank = last_ext_entry.rank;
  *ext_key = last_ext_entry.key;
  *defined = last_ext_defined;
}

/* ----------------------------------------------------------------------------
 * Queries
 * ----------------------------------------------------------------------------
 */
int olm_head(int parent, int index, int *id, int *rank, int *key) {
  if (parent < 0 || parent >= parent_count || index < 0 || index >= lists[parent].count)
    return 0;
  *id = lists[parent].entries[index].id;
  *rank = lists[parent].entries[index].rank;
  *key = lists[parent].entries[index].key;
  return 1;
}

int olm_count(int parent) {
  if (parent < 0 || parent >= parent_count) return 0;
  return lists[parent].count;
}

int olm_total(void) {
  int total = 0;
  for (int p = 0; p < parent_count; p++) total += lists[p].count;
  return total;
}

int olm_find(int id) {
  return location[id & 0xffff];
}

void olm_options(int bound_on, int bound_id, int bound_rank, int bound_key, int ext_on,
                 int ext_id_in) {
  bound_valid = bound_on != 0;
  bound.id = bound_id & 0xffff;
  bound.rank = bound_rank & OLM_KEY_MASK;
  bound.key = bound_key & OLM_KEY_MASK;
  ext_valid = ext_on != 0;
  ext_id = ext_id_in & 0xffff;
}

int olm_last_position(void) {
  return last_position;
}

int olm_min_key(int parent) {
  if (parent < 0 || parent >= parent_count || lists[parent].count == 0) return -1;
  int smallest = lists[parent].entries[0].key;
  for (int i = 1; i < lists[parent].count; i++)
    if (olm_key_lt(lists[parent].entries[i].key, smallest)) smallest = lists[parent].entries[i].key;
  return smallest;
}

int olm_spread(int parent, int ref) {
  int spread = 0;
  if (parent < 0 || parent >= parent_count) return 0;
  for (int i = 0; i < lists[parent].count; i++) {
    int d = key_distance(lists[parent].entries[i].rank, ref);
    if (d > spread) spread = d;
    d = key_distance(lists[parent].entries[i].key, ref);
    if (d > spread) spread = d;
  }
  return spread;
}

const char *olm_error(void) {
  return error_text;
}
