/* ============================================================================
 * release_ref.c : release list reference, order and visibility cycles
 * ============================================================================
 * Entries are kept in list order (release time rounded up, then arrival). In
 * every cycle the entries that are due leave the list in that order, and
 * release i is visible in cycle r(i) = max(q(i) + n_rel, r(i - 1) + 2).
 */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  uint64_t due_ns;
  uint64_t stamp;
  int kind;
  int id;
} entry_t;

typedef struct {
  int64_t present;
  int kind;
  int id;
} release_t;

static entry_t *list;
static size_t list_size;
static size_t list_room;
static release_t *queue;
static size_t queue_head;
static size_t queue_tail;
static size_t queue_room;
static uint64_t next_stamp;
static int64_t last_visible;
static int have_last;
static int lead;
static int n_rel;

static int before(const entry_t *a, const entry_t *b) {
  if (a->due_ns != b->due_ns) return a->due_ns < b->due_ns;
  return a->stamp < b->stamp;
}

void rel_ref_reset(int release_lead, int release_latency) {
  free(list);
  free(queue);
  list = NULL;
  queue = NULL;
  list_size = list_room = 0;
  queue_head = queue_tail = queue_room = 0;
  next_stamp = 0;
  have_last = 0;
  last_visible = 0;
  lead = release_lead;
  n_rel = release_latency;
}

/* Release time in UQ64.22 ns, given as whole ns and fraction */
void rel_ref_push(int kind, int id, uint64_t whole_ns, uint32_t fraction) {
  entry_t entry;
  size_t at;
  entry.due_ns = whole_ns + (fraction != 0);
  entry.stamp = next_stamp++;
  entry.kind = kind;
  entry.id = id;
  if (list_size == list_room) {
    list_room = list_room ? 2 * list_room : 1024;
    list = (entry_t *)realloc(list, list_room * sizeof(entry_t));
  }
  at = list_size;
  while (at > 0 && before(&entry, &list[at - 1])) at--;
  memmove(&list[at + 1], &list[at], (list_size - at) * sizeof(entry_t));
  list[at] = entry;
  list_size++;
}

/* Cycle number and whole ns of the time base in that cycle */
void rel_ref_cycle(int64_t cycle, uint64_t time_ns) {
  size_t taken = 0;
  while (taken < list_size && list[taken].due_ns <= time_ns) {
    int64_t visible = cycle + n_rel;
    if (have_last && last_visible + 2 > visible) visible = last_visible + 2;
    last_visible = visible;
    have_last = 1;
    if (queue_tail == queue_room) {
      queue_room = queue_room ? 2 * queue_room : 1024;
      queue = (release_t *)realloc(queue, queue_room * sizeof(release_t));
    }
    queue[queue_tail].present = visible - lead;
    queue[queue_tail].kind = list[taken].kind;
    queue[queue_tail].id = list[taken].id;
    queue_tail++;
    taken++;
  }
  memmove(&list[0], &list[taken], (list_size - taken) * sizeof(entry_t));
  list_size -= taken;
}

/* Release expected in this cycle; also reports a release that was missed */
int rel_ref_expect(int64_t cycle, int *kind, int *id, int *missed) {
  *missed = 0;
  if (queue_head == queue_tail) return 0;
  if (queue[queue_head].present < cycle) {
    *missed = 1;
    *kind = queue[queue_head].kind;
    *id = queue[queue_head].id;
    queue_head++;
    return 0;
  }
  if (queue[queue_head].present != cycle) return 0;
  *kind = queue[queue_head].kind;
  *id = queue[queue_head].id;
  queue_head++;
  return 1;
}

int rel_ref_pending(void) { return (int)(list_size + queue_tail - queue_head); }

#ifdef __cplusplus
}
#endif
