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
static int pend_valid;
static int pend_eligible;
static int pend_key;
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
  pend_valid = 0;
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
static int check_window(const struct olm_list *list, int value, int is_rank, const char *what) {
  for (int i = 0; i < list->count; i++) {
    const struct olm_entry *e = &list->entries[i];
    if (key_distance(is_rank ? e->rank : e->key, value) >= OLM_KEY_HALF) {
      snprintf(error_text, sizeof(error_text),
               "%s 0x%06x is not within 2^23 of listed id %d (rank 0x%06x, key 0x%06x)",
               what, value & OLM_KEY_MASK, e->id, e->rank, e->key);
      return 1;
    }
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

/* Returns the position of the DEQ winner, or -1 when no listed entry is
 * eligible, and sets the clamped key. The clamp runs over the list and the
 * caller's pending set, and not at all when a pending entry is eligible. */
static int deq_position(const struct olm_list *list, int req_key, int *clamped) {
  int smallest = pend_valid ? pend_key : req_key;
  int have = pend_valid;
  for (int i = 0; i < list->count; i++) {
    if (!have || olm_key_lt(list->entries[i].key, smallest)) smallest = list->entries[i].key;
    have = 1;
  }
  *clamped = req_key;
  if (have && !(pend_valid && pend_eligible)) *clamped = key_later(req_key, smallest);
  for (int i = 0; i < list->count; i++)
    if (olm_key_le(list->entries[i].key, *clamped)) return i;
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

  if (parent < 0 || parent >= parent_count) {
    snprintf(error_text, sizeof(error_text), "parent %d out of range", parent);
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
      return 2;
    }
    if (check_window(list, pushed.rank, 1, "pushed rank") ||
        check_window(list, pushed.key, 0, "pushed key"))
      return 3;
  }
  if ((op == OLM_DEQ || op == OLM_PUSH_DEQ) && check_window(list, clamped, 0, "request key"))
    return 3;
  if ((op == OLM_DEQ || op == OLM_PUSH_DEQ) && pend_valid &&
      (check_window(list, pend_key, 0, "pending key") ||
       key_distance(pend_key, clamped) >= OLM_KEY_HALF)) {
    pend_valid = 0;
    return 3;
  }
  if (op == OLM_PUSH_DEQ && key_distance(pushed.key, clamped) >= OLM_KEY_HALF) {
    snprintf(error_text, sizeof(error_text), "request key 0x%06x is not within 2^23 of pushed key",
             clamped);
    return 3;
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
      *defined = OLM_DEFINED_KEY;
      at = deq_position(list, clamped, &clamped);
      if (at < 0) {
        *status = OLM_EMPTY;
        break;
      }
      last_position = at;
      result = remove_at(list, at);
      *status = OLM_OK;
      *defined |= OLM_DEFINED_ENTRY;
      break;

    case OLM_PUSH_DEQ:
      if (list->count >= child_limit) {
        *status = OLM_FULL;
        break;
      }
      insert_entry(list, parent, pushed);
      at = deq_position(list, clamped, &clamped);
      if (at < 0) {
        /* a pending entry wins and the pushed entry stays listed */
        *status = OLM_EMPTY;
        *defined = OLM_DEFINED_KEY;
        break;
      }
      last_position = at;
      result = remove_at(list, at);
      *status = OLM_OK;
      *defined = OLM_DEFINED_ENTRY | OLM_DEFINED_KEY;
      break;

    case OLM_EXTRACT:
      if (!location_enabled) break;
      *status = OLM_ABSENT;
      for (at = 0; at < list->count; at++) {
        if (list->entries[at].id == pushed.id) {
          last_position = at;
          result = remove_at(list, at);
          *status = OLM_OK;
          *defined = OLM_DEFINED_ENTRY;
          break;
        }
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

  pend_valid = 0;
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

void olm_pending(int valid, int eligible, int key) {
  pend_valid = valid != 0;
  pend_eligible = eligible != 0;
  pend_key = key & OLM_KEY_MASK;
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
