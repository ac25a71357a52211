/* Greedy FR-FCFS row-hit count */

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define FRFCFS_SUBCH 2
#define FRFCFS_BANKS 64
#define FRFCFS_QUEUE_MAX 1024

struct frfcfs_request {
  int bank;
  int row;
};

struct frfcfs_trace {
  struct frfcfs_request *requests;
  int count;
  int capacity;
};

static struct frfcfs_trace traces[FRFCFS_SUBCH];

struct open_rows {
  int open[FRFCFS_BANKS];
  int row[FRFCFS_BANKS];
};

/* Take a request to its bank and say whether it hit the open row */
static int open_and_hit(struct open_rows *rows, const struct frfcfs_request *request) {
  int hit = rows->open[request->bank] && rows->row[request->bank] == request->row;
  rows->open[request->bank] = 1;
  rows->row[request->bank] = request->row;
  return hit;
}

static int valid_subch(int subch) { return subch >= 0 && subch < FRFCFS_SUBCH; }

void lmf_frfcfs_clear(void) {
  for (int subch = 0; subch < FRFCFS_SUBCH; subch++) {
    free(traces[subch].requests);
    memset(&traces[subch], 0, sizeof(traces[subch]));
  }
}

/* Append one request in arrival order; returns -1 if it cannot be kept */
int lmf_frfcfs_push(int subch, int bank, int row) {
  struct frfcfs_trace *trace;
  if (!valid_subch(subch) || bank < 0 || bank >= FRFCFS_BANKS) return -1;
  trace = &traces[subch];
  if (trace->count == trace->capacity) {
    int capacity = trace->capacity ? 2 * trace->capacity : 4096;
    struct frfcfs_request *grown = realloc(trace->requests, capacity * sizeof(*grown));
    if (!grown) return -1;
    trace->requests = grown;
    trace->capacity = capacity;
  }
  trace->requests[trace->count].bank = bank;
  trace->requests[trace->count].row = row;
  trace->count++;
  return 0;
}

int lmf_frfcfs_length(int subch) { return valid_subch(subch) ? traces[subch].count : -1; }

/*
 * Serve the trace from a queue of queue_size requests kept full in arrival
 * order. Each step takes the oldest request that hits the open row of its
 * bank, or else the oldest request. No bank timing is modelled.
 */
int lmf_frfcfs_hits(int subch, int queue_size) {
  const struct frfcfs_trace *trace;
  int queue[FRFCFS_QUEUE_MAX];
  struct open_rows rows;
  int queued = 0;
  int next = 0;
  int hits = 0;

  if (!valid_subch(subch) || queue_size < 1 || queue_size > FRFCFS_QUEUE_MAX) return -1;
  trace = &traces[subch];
  memset(&rows, 0, sizeof(rows));

  while (next < trace->count || queued > 0) {
    int chosen = 0;

    /* Refill in arrival order */
    while (queued < queue_size && next < trace->count) queue[queued++] = next++;

    /* Oldest row hit, else oldest */
    for (int slot = 0; slot < queued; slot++) {
      const struct frfcfs_request *request = &trace->requests[queue[slot]];
      if (rows.open[request->bank] && rows.row[request->bank] == request->row) {
        chosen = slot;
        break;
      }
    }

    hits += open_and_hit(&rows, &trace->requests[queue[chosen]]);
    memmove(&queue[chosen], &queue[chosen + 1], (size_t)(queued - chosen - 1) * sizeof(queue[0]));
    queued--;
  }
  return hits;
}

/* Row hits when the trace is served strictly in arrival order */
int lmf_frfcfs_fcfs_hits(int subch) {
  struct open_rows rows;
  int hits = 0;
  if (!valid_subch(subch)) return -1;
  memset(&rows, 0, sizeof(rows));
  for (int index = 0; index < traces[subch].count; index++) {
    hits += open_and_hit(&rows, &traces[subch].requests[index]);
  }
  return hits;
}
