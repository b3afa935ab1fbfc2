/* Doorbells, scratchpads and MSI-X of the BAR0 map. Compiled as part of ipn_model.c. */

#define REGS_EVENTS 64
#define REGS_SLACK 8
#define REGS_HEAD_SLACK 32
#define REGS_MARKERS 1024
#define REGS_SETTLE 64
#define REGS_FLUSH_WALK 72
#define MSIX_VECTORS 32
#define REGS_CELLS (16 + 4 + 2 * MSIX_VECTORS * 4)
#define MSIX_HANDOVER_SLACK 64
#define BAR0_DB_STATUS 0x0000
#define BAR0_DB_MASK 0x0004
#define BAR0_MSIX_TABLE 0x2000
#define BAR0_MSIX_PBA 0x3000

/* Cells are register DWs. Each keeps the writes that may still decide a read, each landing at an
 * unknown cycle of [lo, hi]. hi is NEVER until a write queued behind posted traffic is placed.
 * when_decided marks a write that one-way mode may have taken at its decision. */
typedef struct {
  long long lo;
  long long hi;
  uint32_t value;
  uint32_t bits;
  int maybe;
  int writer;
  long long start;
  int marker;
  int choice;
  int alt;
  int when_decided;
} cell_write_t;

/* A write folded into the base while a read may still see it leaves its bits open to reads
 * whose window starts by folded_hi */
typedef struct {
  uint32_t base;
  cell_write_t write[REGS_EVENTS];
  int count;
  long long folded_hi;
  uint32_t folded0;
  uint32_t folded1;
} cell_t;

/* A BAR0 write of a port may wait behind the posted writes of that port that arrived first. A
 * marker is placed (hi known) once none of them is left. An early one may also have landed at its
 * decision, because the flip of the commit it was decided under is not yet known closely enough.
 * One found to have landed at its decision is when_decided. An early scratchpad write that a
 * reset of the other port cut in its first cycle is cut: it lands at its decision if the flip
 * takes it then, and is discarded if it turns out to have waited in the queue.
 * A DB_MASK write raises its events when it is placed. A walked one lands in the walk of a reset
 * of the other port, and a passable one was flushed by that reset, so the port's later forwarded
 * writes may leave before it lands. */
typedef struct {
  int used;
  int ingress;
  long long start;
  long long end;
  long long lo;
  long long hi;
  uint32_t ring;
  int is_ring;
  int scratch;
  int queued;
  int early;
  int commit;
  int maybe;
  int waited;
  int walked;
  int reset_hit;
  int passable;
  int cut;
  int when_decided;
  long long ahead_left;
  int has_mask;
  uint32_t mask_value;
  uint32_t mask_bits;
  uint32_t vectors;
} marker_t;

/* A BAR0 read takes its value in one cycle of [lo, hi], and only once every register write of its
 * own port that arrived before it (start) has landed. A port of -1 is a plain window. */
typedef struct {
  int port;
  long long start;
  long long lo;
  long long hi;
} sample_t;

/* Messages of one vector still allowed (owed_hi) and certainly due (owed_lo). owed_lo_from is the
 * earliest cycle of the event that made owed_lo certain, and certain_lo that of the latest certain
 * event. */
typedef struct {
  int owed_lo;
  int owed_hi;
  long long owed_since;
  long long changed_at;
  long long ring_start;
  long long certain_lo;
  long long owed_lo_from;
} vector_t;

static struct {
  int on;
  cell_t scratch[16];
  cell_t status[2];
  cell_t mask[2];
  cell_t table[2][MSIX_VECTORS][4];
  vector_t vector[2][MSIX_VECTORS];
  marker_t marker[REGS_MARKERS];
  long long reset_at[2];
  long long flush_bound[2];
  long long messages;
  long long words_checked;
} r;

static void cell_init(cell_t *cell, uint32_t value) {
  cell->base = value;
  cell->count = 0;
  cell->folded_hi = -NEVER;
  cell->folded0 = 0;
  cell->folded1 = 0;
}

static long long marker_hi(int index) {
  return index < 0 ? 0 : r.marker[index].hi;
}

static long long write_hi(const cell_write_t *write) {
  return write->marker >= 0 ? marker_hi(write->marker) : write->hi;
}

static int lands_after(const cell_write_t *later, const cell_write_t *write);

/* A later write of the other port that may have landed before the oldest one would be taken as
 * landing after it once the oldest is folded. The bits they share are split off that write as a
 * write that may not have happened, so that both values stay open. */
static void split_overlapping(cell_t *cell) {
  const cell_write_t *oldest = &cell->write[0];
  int count = cell->count;
  int j;

  for (j = 1; j < count && cell->count < REGS_EVENTS; j++) {
    cell_write_t *later = &cell->write[j];
    uint32_t shared = later->bits & oldest->bits;

    if (later->maybe || !shared || lands_after(later, oldest)) continue;
    later->bits &= ~shared;
    cell->write[cell->count] = *later;
    cell->write[cell->count].bits = shared;
    cell->write[cell->count].maybe = 1;
    cell->count++;
  }
}

/* Every bit of the oldest write is written again by later writes that surely happen and land
 * after it, all long ago */
static int oldest_hidden(const cell_t *cell) {
  const cell_write_t *oldest = &cell->write[0];
  uint32_t covered = 0;
  int j;

  for (j = 1; j < cell->count; j++) {
    const cell_write_t *later = &cell->write[j];

    if (!later->maybe && write_hi(later) < m.now - 8192 && lands_after(later, oldest))
      covered |= later->bits;
  }
  return (oldest->bits & ~covered) == 0;
}

/* Old writes whose value can no longer be read are folded into the base, and old writes that may
 * not have happened are dropped once later writes have covered them */
static void cell_fold(cell_t *cell) {
  while (cell->count == REGS_EVENTS ||
         (cell->count > 0 && write_hi(&cell->write[0]) < m.now - 8192 &&
          (!cell->write[0].maybe || oldest_hidden(cell)))) {
    cell_write_t *oldest = &cell->write[0];

    if (cell->count == REGS_EVENTS && write_hi(oldest) >= m.now - 8192) {
      if (cell->folded_hi < m.now - 8192) cell->folded0 = cell->folded1 = 0;
      cell->folded1 |= cell->base | (oldest->value & oldest->bits);
      cell->folded0 |= ~cell->base | (~oldest->value & oldest->bits);
      if (write_hi(oldest) > cell->folded_hi) cell->folded_hi = write_hi(oldest);
    } else if (!oldest->maybe) {
      split_overlapping(cell);
    }
    if (!oldest->maybe) cell->base = (cell->base & ~oldest->bits) | (oldest->value & oldest->bits);
    memmove(&cell->write[0], &cell->write[1], (size_t)(cell->count - 1) * sizeof(cell_write_t));
    cell->count--;
  }
}

static void cell_write(cell_t *cell, long long lo, long long hi, uint32_t value, uint32_t bits,
                       int maybe, int writer, long long start, int marker) {
  cell_write_t *write;

  if (!bits) return;
  cell_fold(cell);
  write = &cell->write[cell->count++];
  write->lo = lo;
  write->hi = hi;
  write->value = value;
  write->bits = bits;
  write->maybe = maybe;
  write->writer = writer;
  write->start = start;
  write->marker = marker;
  write->choice = -1;
  write->alt = 0;
  write->when_decided = 0;
}

static sample_t window_of(long long lo, long long hi) {
  sample_t sample;

  sample.port = -1;
  sample.start = -NEVER;
  sample.lo = lo;
  sample.hi = hi;
  return sample;
}

static int own_earlier(const cell_write_t *write, const sample_t *sample) {
  return !write->maybe && write->writer == sample->port && write->start < sample->start;
}

/* The writes of one port land in the order they arrived, whether queued or taken at once */
static int lands_after(const cell_write_t *later, const cell_write_t *write) {
  if (later->lo > write_hi(write)) return 1;
  return later->writer == write->writer && later->start > write->start;
}

/* The sample cannot come before an own earlier write could land */
static long long sample_floor(const cell_t *cell, const sample_t *sample) {
  long long lo = sample->lo;
  int i;

  for (i = 0; i < cell->count; i++)
    if (own_earlier(&cell->write[i], sample) && cell->write[i].lo > lo) lo = cell->write[i].lo;
  return lo < sample->hi ? lo : sample->hi;
}

static int landed_before(const cell_write_t *write, const sample_t *sample, long long lo) {
  return !write->maybe && (own_earlier(write, sample) || write_hi(write) < lo);
}

/* Bits of one write that the sample may still see */
static uint32_t write_live(const cell_t *cell, int i, const sample_t *sample, long long lo) {
  const cell_write_t *write = &cell->write[i];
  uint32_t live = write->bits;
  int j;

  if (write->lo > sample->hi && !own_earlier(write, sample)) return 0;
  for (j = 0; j < cell->count; j++) {
    const cell_write_t *later = &cell->write[j];

    if (j == i || later->maybe) continue;
    if (lands_after(later, write) && landed_before(later, sample, lo)) live &= ~later->bits;
  }
  return live;
}

/* Bits that may read as 1 (can1) and as 0 (can0) in the sample */
static void cell_possible(const cell_t *cell, const sample_t *sample, uint32_t *can0,
                          uint32_t *can1) {
  long long lo = sample_floor(cell, sample);
  uint32_t base_hidden = 0;
  int i;

  *can0 = 0;
  *can1 = 0;
  for (i = 0; i < cell->count; i++) {
    const cell_write_t *write = &cell->write[i];
    uint32_t live = write_live(cell, i, sample, lo);

    if (landed_before(write, sample, lo)) base_hidden |= write->bits;
    *can1 |= live & write->value;
    *can0 |= live & ~write->value;
  }
  *can1 |= ~base_hidden & cell->base;
  *can0 |= ~base_hidden & ~cell->base;
  if (lo <= cell->folded_hi) {
    *can1 |= cell->folded1;
    *can0 |= cell->folded0;
  }
}

/* Every bit read as seen could have been there */
static int cell_allows(const cell_t *cell, const sample_t *sample, uint32_t seen, uint32_t *bad) {
  uint32_t can0;
  uint32_t can1;

  cell_possible(cell, sample, &can0, &can1);
  *bad = (seen & ~can1) | (~seen & ~can0);
  return *bad == 0;
}

static int sample_certain(const cell_t *cell, const sample_t *sample, uint32_t bit, int *value) {
  uint32_t can0;
  uint32_t can1;

  cell_possible(cell, sample, &can0, &can1);
  if ((can0 & bit) && (can1 & bit)) return 0;
  *value = (can1 & bit) ? 1 : 0;
  return 1;
}

static int cell_certain(const cell_t *cell, long long lo, long long hi, uint32_t bit, int *value) {
  sample_t sample = window_of(lo, hi);

  return sample_certain(cell, &sample, bit, value);
}

/* A bit of a cell that only its own port writes, as it is when that port's write of cycle start
 * lands. The port's writes land in arrival order, so the latest earlier one decides. */
static int own_value_before(const cell_t *cell, long long start, uint32_t bit, int *value) {
  long long latest = -NEVER;
  int known = 1;
  int i;

  *value = (cell->base & bit) != 0;
  for (i = 0; i < cell->count; i++) {
    const cell_write_t *write = &cell->write[i];

    if (!(write->bits & bit) || write->start >= start || write->maybe) continue;
    if (write->start >= latest) {
      latest = write->start;
      *value = (write->value & bit) != 0;
    }
  }
  for (i = 0; i < cell->count; i++) {
    const cell_write_t *write = &cell->write[i];

    if (!(write->bits & bit) || write->start >= start || !write->maybe || write->start < latest)
      continue;
    if (((write->value & bit) != 0) != *value) known = 0;
  }
  return known;
}

/* A write that one-way mode took, or may have taken, at its decision, ahead of the data its port
 * had queued */
static int landed_when_decided(const cell_write_t *write) {
  const marker_t *marker;

  if (write->marker < 0) return write->when_decided;
  marker = &r.marker[write->marker];
  return marker->early || marker->when_decided;
}

/* The earliest start of a write from the other port that explains a seen bit no other write
 * explains, and that waited in its queue. Reads that return such a value must also follow the
 * writes before it. */
static long long cell_source(const cell_t *cell, const sample_t *sample, uint32_t seen, int other) {
  long long lo = sample_floor(cell, sample);
  long long needed = -NEVER;
  uint32_t hidden = 0;
  int b;
  int i;

  for (i = 0; i < cell->count; i++)
    if (landed_before(&cell->write[i], sample, lo)) hidden |= cell->write[i].bits;
  for (b = 0; b < 32; b++) {
    uint32_t bit = 1u << b;
    long long earliest = NEVER;
    int own = 0;

    for (i = 0; i < cell->count; i++) {
      const cell_write_t *write = &cell->write[i];

      if (((write->value ^ seen) & bit) || !(write_live(cell, i, sample, lo) & bit)) continue;
      if (write->writer != other || landed_when_decided(write)) own = 1;
      else if (write->start < earliest) earliest = write->start;
    }
    if (!(hidden & bit) && !((cell->base ^ seen) & bit)) own = 1;
    if (lo <= cell->folded_hi && ((seen & bit) ? cell->folded1 : cell->folded0) & bit) own = 1;
    if (!own && earliest != NEVER && earliest > needed) needed = earliest;
  }
  return needed;
}

/* ------------------------------------------------------------------------------------ */
/* Posted order behind a marker */

/* A write that a reset took away has left the queue, whatever became of its last piece, and so
 * has one whose last piece is on offer */
static int earlier_posted_open(int ingress, int egress, long long before) {
  queue_t *queue = &m.posted[egress];
  int i;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || record->ingress != ingress || record->start >= before) continue;
    if (record->reset_hit || record->last_offer != NEVER) continue;
    if (alt_state(record->item.choice, record->item.alt) == STATE_DEAD) continue;
    return 1;
  }
  return 0;
}

/* A write ahead of before that must still leave: one that Bus Master Enable may have discarded
 * at egress is left out */
static int earlier_posted_due(int ingress, int egress, long long before) {
  queue_t *queue = &m.posted[egress];
  int i;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || record->ingress != ingress || record->start >= before) continue;
    if (record->reset_hit || record->bme_hit) continue;
    if (alt_state(record->item.choice, record->item.alt) == STATE_DEAD) continue;
    return 1;
  }
  return 0;
}

/* A forwarded write of the port, ahead of before, that has surely not left yet */
static int posted_surely_ahead(int ingress, long long before, long long *start) {
  queue_t *queue = &m.posted[1 - ingress];
  int i;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || record->ingress != ingress || record->start >= before) continue;
    if (record->reset_hit || record->bme_hit || record->fate >= 0) continue;
    if (record->last_offer != NEVER) continue;
    if (alt_state(record->item.choice, record->item.alt) != STATE_CERTAIN) continue;
    if (start) *start = record->start;
    return 1;
  }
  return 0;
}

static int new_marker(int ingress, long long start, long long end, uint32_t ring, int maybe) {
  int i;

  for (i = 0; i < REGS_MARKERS; i++)
    if (!r.marker[i].used) break;
  if (i == REGS_MARKERS) {
    model_error("more than %d doorbell rings and scratchpad writes waiting", REGS_MARKERS);
    return -1;
  }
  memset(&r.marker[i], 0, sizeof(r.marker[i]));
  r.marker[i].used = 1;
  r.marker[i].ingress = ingress;
  r.marker[i].start = start;
  r.marker[i].end = end;
  r.marker[i].lo = end;
  r.marker[i].hi = NEVER;
  r.marker[i].ring = ring;
  r.marker[i].maybe = maybe;
  r.marker[i].ahead_left = -NEVER;
  return i;
}

/* Every cell that a marker may write: the scratchpads, both doorbell status and mask words and
 * both MSI-X tables */
static int marker_cells(cell_t **cells) {
  int count = 0;
  int p;
  int i;

  for (i = 0; i < 16; i++) cells[count++] = &r.scratch[i];
  for (p = 0; p < 2; p++) {
    cells[count++] = &r.status[p];
    cells[count++] = &r.mask[p];
    for (i = 0; i < MSIX_VECTORS * 4; i++) cells[count++] = &r.table[p][i / 4][i % 4];
  }
  return count;
}

/* A marker that landed long ago no longer moves, so its cell writes keep its window themselves,
 * except those of a choice that a DB_STATUS read may still settle. Returns 1 while one of those
 * still refers to it. */
static int marker_release(int index) {
  cell_t *cells[REGS_CELLS];
  int count = marker_cells(cells);
  int referenced = 0;
  int c;
  int k;

  for (c = 0; c < count; c++)
    for (k = 0; k < cells[c]->count; k++) {
      cell_write_t *write = &cells[c]->write[k];

      if (write->marker != index) continue;
      if (write->choice >= 0) {
        referenced = 1;
        continue;
      }
      write->hi = r.marker[index].hi;
      write->when_decided = r.marker[index].early || r.marker[index].when_decided;
      write->marker = -1;
    }
  return referenced;
}

/* A queued register write that surely never landed is taken out of its cells */
static void marker_drop(int index) {
  cell_t *cells[REGS_CELLS];
  int count = marker_cells(cells);
  int c;
  int k;

  for (c = 0; c < count; c++) {
    cell_t *cell = cells[c];
    int kept = 0;

    for (k = 0; k < cell->count; k++)
      if (cell->write[k].marker != index) cell->write[kept++] = cell->write[k];
    cell->count = kept;
  }
}

/* A cut write found to have landed at its decision surely happened */
static void marker_settle(int index) {
  cell_t *cells[REGS_CELLS];
  int count = marker_cells(cells);
  int c;
  int k;

  r.marker[index].maybe = 0;
  r.marker[index].cut = 0;
  for (c = 0; c < count; c++)
    for (k = 0; k < cells[c]->count; k++)
      if (cells[c]->write[k].marker == index) cells[c]->write[k].maybe = 0;
}

/* A write that landed when decided may instead have been lost in the pipeline by a reset of its
 * own port, and then it never landed */
static void prompt_lost(int index) {
  const marker_t *marker = &r.marker[index];
  cell_t *cells[REGS_CELLS];
  int count = marker_cells(cells);
  int c;
  int k;

  for (c = 0; c < count; c++)
    for (k = 0; k < cells[c]->count; k++) {
      cell_write_t *write = &cells[c]->write[k];

      if (write->writer == marker->ingress && write->start == marker->start) write->maybe = 1;
    }
}

/* The write can only land after the last beat of every write ahead of it */
static void marker_raise(int index, long long lo) {
  cell_t *cells[REGS_CELLS];
  int count = marker_cells(cells);
  int c;
  int k;

  r.marker[index].lo = lo;
  for (c = 0; c < count; c++)
    for (k = 0; k < cells[c]->count; k++)
      if (cells[c]->write[k].marker == index && cells[c]->write[k].lo < lo)
        cells[c]->write[k].lo = lo;
}

/* ------------------------------------------------------------------------------------ */
/* MSI-X */

static int port_may_send(int port, long long lo, long long hi, int *certain) {
  const port_cfg_t *cfgs[4];
  int count = cfg_choices(port, lo, hi, cfgs, 4);
  int may = 0;
  int all = 1;
  int i;

  int sender;

  for (i = 0; i < count; i++) {
    int ok = cfgs[i]->msix_en && cfgs[i]->bme && !cfgs[i]->msix_mask;

    may |= ok;
    all &= ok;
  }

  /* The sender of live one-way mode sends no MSI-X write */
  sender = sender_live_states(port, lo, hi);
  if (sender & 2) all = 0;
  if (!(sender & 1)) may = 0;
  *certain = all;
  return may;
}

static void vector_event(int port, int n, long long lo, long long hi, int certain) {
  vector_t *vector = &r.vector[port][n];
  int port_certain;
  int value;
  int blocked_long = !port_may_send(port, lo - REGS_SETTLE, hi, &port_certain) ||
                     (cell_certain(&r.table[port][n][3], lo - REGS_SETTLE, hi, 1, &value) && value);

  if (certain && !vector->owed_lo) vector->owed_lo_from = lo;

  /* A masked vector keeps one pending bit, so its events merge into one message */
  if (blocked_long && vector->owed_hi >= 1) {
    if (certain) vector->owed_lo = 1;
  } else {
    vector->owed_hi++;
    if (certain) vector->owed_lo = 1;
  }
  if (certain && lo > vector->certain_lo) vector->certain_lo = lo;
  if (vector->owed_since == NEVER) vector->owed_since = lo;
  vector->changed_at = hi;
}

/* A certain event of the ring that lands from cycle lo may not have happened after all. The vector
 * is then no longer surely owed, unless another certain event made it so. */
static void ring_event_doubt(int port, int n, long long lo, long long cycle) {
  vector_t *vector = &r.vector[port][n];

  if (!vector->owed_lo || vector->owed_lo_from != lo || vector->certain_lo != lo) return;
  vector->owed_lo = 0;
  if (vector->changed_at < cycle) vector->changed_at = cycle;
}

/* A ring whose place in the queue is known decides its events */
static void ring_land(int port, const marker_t *marker) {
  int n;

  for (n = 0; n < MSIX_VECTORS; n++) {
    int masked;

    if (!((marker->ring >> n) & 1)) continue;
    if (cell_certain(&r.mask[port], marker->end, marker->hi, 1u << n, &masked) && masked) continue;
    vector_event(port, n, marker->end, marker->hi,
                 !marker->maybe && cell_certain(&r.mask[port], marker->end, marker->hi, 1u << n,
                                                &masked));
    if (r.vector[port][n].ring_start == NEVER) r.vector[port][n].ring_start = marker->start;
  }
}

static void mask_written(int port, long long lo, long long hi, uint32_t value, uint32_t bits,
                         int maybe, long long start);

/* Once its landing window is known, a marker decides the events of its ring and mask write */
static void marker_place(int index, long long hi) {
  marker_t *marker = &r.marker[index];
  int n;

  marker->hi = hi;
  if (marker->ring) ring_land(1 - marker->ingress, marker);
  if (marker->has_mask)
    mask_written(marker->ingress, marker->lo, hi, marker->mask_value, marker->mask_bits,
                 marker->maybe, marker->start);
  for (n = 0; n < MSIX_VECTORS; n++)
    if ((marker->vectors >> n) & 1) r.vector[marker->ingress][n].changed_at = hi;
}

/* Whether a register write of the port may wait in its queue (1) and may take effect when it is
 * decided (2). One-way mode takes the writes of both ports when they are decided. Around the flip
 * of a commit that stops the port being the sender, its start beat decides instead, because a
 * sender's write that arrived while its mode was live is taken when decided. At an entry the
 * decision decides, for the flip waits only for the new sender's writes in the last three cycles
 * before their decision. */
static int regs_prompt_states(int port, long long start, long long end) {
  int sender_before = oneway_mode(&m.live_before) ? oneway_sender(&m.live_before) : -1;
  int sender_after = oneway_mode(&m.live) ? oneway_sender(&m.live) : -1;
  int by_start = port == sender_before && port != sender_after;
  int prompt_before = port == sender_before || oneway_mode(&m.live_before);
  int prompt_after = port == sender_after || oneway_mode(&m.live);
  long long last = by_start ? start : end + DECIDE_SLACK;
  long long flip_lo = m.flip_lo;
  int states = 0;

  /* With only the commit-done interrupt enabled, a flip that irq has not shown is still to come */
  if (m.commit_pending && !m.commit_refused && !m.flip_known && m.irq_watched &&
      m.irq_enable == 1 && m.now - 2 > flip_lo)
    flip_lo = m.now - 2;
  if (start <= m.flip_hi) states |= prompt_before ? 2 : 1;
  if (last >= flip_lo) states |= prompt_after ? 2 : 1;
  return states;
}

/* An early write is settled once the flip is known closely enough: it either waits in the
 * queue like any other, or it took effect when it was decided */
static void regs_resolve(void) {
  int i;

  for (i = 0; i < REGS_MARKERS; i++) {
    marker_t *marker = &r.marker[i];
    long long decided = marker->end + DECIDE_SLACK + REGS_SLACK;
    int states;

    if (!marker->used || !marker->early || marker->commit != m.commit_tag) continue;
    states = regs_prompt_states(marker->ingress, marker->start, marker->end);
    if (states == 3) continue;
    marker->early = 0;
    if (states == 1 && marker->cut) {
      marker_drop(i);
      continue;
    }
    if (states == 1) {
      if (marker->ahead_left + 1 > marker->lo) marker_raise(i, marker->ahead_left + 1);
      continue;
    }
    if (marker->cut) marker_settle(i);
    marker->queued = 0;
    marker->when_decided = 1;
    if (marker->hi == NEVER) marker_place(i, decided);
    else if (marker->hi > decided) marker->hi = decided;
  }
}

/* A register write or ring that reaches the head while the queue still goes through the entries
 * that a reset of the other port flushed waits there until the last of them */
static long long walk_floor(const marker_t *marker) {
  long long bound = r.flush_bound[1 - marker->ingress];

  return marker->start <= bound ? bound : -NEVER;
}

/* A marker that waited is placed when the last write ahead of it has left, so it lands at the
 * head of the queue a little later. The write's record still has to leave the queue, which may take
 * REGS_HEAD_SLACK cycles after its last beat. */
static void regs_update(void) {
  int i;

  if (!r.on) return;
  regs_resolve();
  for (i = 0; i < REGS_MARKERS; i++) {
    marker_t *marker = &r.marker[i];

    if (!marker->used) continue;
    if (marker->hi == NEVER) {
      long long decided = marker->end + DECIDE_SLACK;
      long long at;

      if (earlier_posted_open(marker->ingress, 1 - marker->ingress, marker->start)) {
        marker->waited = 1;
        continue;
      }
      if (marker->waited) {
        long long head = m.now + REGS_HEAD_SLACK;

        if (!marker->early && marker->ahead_left + 1 > marker->lo)
          marker_raise(i, marker->ahead_left + 1);
        at = (head > decided ? head : decided) + REGS_SLACK;
      } else {
        at = (m.now > decided ? m.now : decided) + REGS_SLACK;
      }
      if (at < walk_floor(marker)) at = walk_floor(marker);
      marker_place(i, at);
    }
    if (marker->hi < m.now - 2048 && !marker_release(i)) marker->used = 0;
  }
}

/* The flip into one-way mode waits until neither port has a register write queued, and the
 * receiver's rings still on their way have landed by then or never will. The sender's rings
 * stay in order with its data. */
static void regs_entry_flip(int sender, long long flip) {
  int i;

  if (!r.on) return;
  regs_resolve();
  for (i = 0; i < REGS_MARKERS; i++) {
    marker_t *marker = &r.marker[i];
    long long ahead;

    if (!marker->used || marker->hi != NEVER || marker->start >= flip) continue;
    if (marker->ingress == sender && marker->is_ring) continue;
    if (marker->early) {
      long long decided = marker->end + DECIDE_SLACK + REGS_SLACK;

      marker_place(i, decided > flip ? decided : flip);
      continue;
    }
    if (!marker->maybe && posted_surely_ahead(marker->ingress, marker->start, &ahead))
      model_error("port %s cycle %lld: flip into one-way mode while the register write of cycle "
                  "%lld still waited behind the write of cycle %lld",
                  port_names[marker->ingress], flip, marker->start, ahead);
    marker_place(i, flip);
  }
}

/* The last beat of a forwarded write left the other port */
static void regs_write_left(int ingress, long long start, long long end) {
  int i;

  if (!r.on) return;
  for (i = 0; i < REGS_MARKERS; i++) {
    marker_t *marker = &r.marker[i];

    if (!marker->used || marker->hi != NEVER || marker->ingress != ingress) continue;
    if (marker->start > start && end > marker->ahead_left) marker->ahead_left = end;
  }
  regs_update();
}

/* A forwarded write of the port started on the other port's TX stream in cycle, so every earlier
 * register write of the port that it may not pass has landed. Those flushed by a reset of the
 * other port may be passed while its walk goes through them. */
static void regs_data_leaving(int ingress, long long start, long long cycle) {
  int i;

  if (!r.on) return;
  for (i = 0; i < REGS_MARKERS; i++) {
    marker_t *marker = &r.marker[i];

    if (!marker->used || marker->ingress != ingress || marker->start >= start) continue;
    if (marker->is_ring || marker->maybe || marker->early || marker->passable) continue;
    if (!marker->queued && !marker->walked) continue;
    if (marker->hi == NEVER || marker->hi <= cycle) continue;
    marker->hi = cycle;
  }
}

static int msix_header_ok(int port, const uint32_t *dws, int ndw, int poison, uint64_t *addr,
                          uint32_t *data) {
  int four = (dws[0] >> 29) & 1;
  const port_cfg_t *cfgs[4];
  int count = cfg_choices(port, m.now - 64, m.now, cfgs, 4);
  int i;
  int rid_ok = 0;

  if (ndw != (four ? 5 : 4) || poison) return 0;
  if ((dws[0] & 0xDFFFFFFFu) != 0x40000001u) return 0;
  if ((dws[1] & 0xFF) != 0x0F) return 0;
  for (i = 0; i < count; i++)
    if ((int)(dws[1] >> 16) == requester_id(cfgs[i])) rid_ok = 1;
  if (!rid_ok) return 0;
  *addr = four ? ((uint64_t)dws[2] << 32) | dws[3] : dws[2];
  if (four && *addr < (1ull << 32)) return 0;
  *data = dws[four ? 4 : 3];
  return 1;
}

static int table_allows(int port, int n, long long lo, long long hi, uint64_t addr, uint32_t data) {
  sample_t sample = window_of(lo, hi);
  uint32_t bad;

  return cell_allows(&r.table[port][n][0], &sample, (uint32_t)addr, &bad) &&
         cell_allows(&r.table[port][n][1], &sample, (uint32_t)(addr >> 32), &bad) &&
         cell_allows(&r.table[port][n][2], &sample, data, &bad);
}

/* Returns -1 when the TLP is no MSI-X write this port may send */
static int regs_tx_msix(int port, long long start, const uint32_t *dws, int ndw, int poison) {
  uint64_t addr;
  uint32_t data;
  int n;

  if (!r.on) return -1;
  regs_update();
  if (!msix_header_ok(port, dws, ndw, poison, &addr, &data)) return -1;
  for (n = 0; n < MSIX_VECTORS; n++) {
    vector_t *vector = &r.vector[port][n];
    int port_certain;
    int masked;
    long long since = vector->owed_since;

    if (vector->owed_hi == 0) continue;
    if (!table_allows(port, n, since, start, addr, data)) continue;
    if (!port_may_send(port, since, start, &port_certain) ||
        !(sender_live_states(port, start - MSIX_HANDOVER_SLACK, start) & 1) ||
        (cell_certain(&r.table[port][n][3], since, start, 1, &masked) && masked)) {
      model_error("port %s cycle %lld: MSI-X write of vector %d while it may not be sent",
                  port_names[port], start, n);
      return IPN_MODEL_MISMATCH;
    }
    if (vector->ring_start != NEVER && earlier_posted_open(1 - port, port, vector->ring_start)) {
      model_error("port %s cycle %lld: MSI-X write of vector %d passed data written before the "
                  "ring of cycle %lld",
                  port_names[port], start, n, vector->ring_start);
      return IPN_MODEL_MISMATCH;
    }
    vector->owed_hi--;
    if (vector->certain_lo <= start) vector->owed_lo = 0;
    if (vector->owed_hi == 0) {
      vector->owed_lo = 0;
      vector->owed_since = NEVER;
      vector->ring_start = NEVER;
    }
    vector->changed_at = start;
    r.messages++;
    return IPN_MODEL_OK;
  }
  return -1;
}

/* Vectors owed while the port may send them: checked after the bridge has gone quiet */
static void regs_final_check(void) {
  int port;
  int n;

  if (!r.on) return;
  regs_update();
  printf("IPN_MODEL: MSI-X writes matched %lld, doorbell and MSI-X register DWs checked %lld\n",
         r.messages, r.words_checked);
  for (port = 0; port < 2; port++)
    for (n = 0; n < MSIX_VECTORS; n++) {
      vector_t *vector = &r.vector[port][n];
      int port_certain;
      int masked;

      if (!vector->owed_lo) continue;
      port_may_send(port, m.now - REGS_SETTLE, m.now, &port_certain);
      if (!port_certain ||
          !cell_certain(&r.table[port][n][3], m.now - REGS_SETTLE, m.now, 1, &masked) || masked)
        continue;
      model_error("port %s: MSI-X write of vector %d owed since cycle %lld never sent",
                  port_names[port], n, vector->owed_since);
    }
}

/* ------------------------------------------------------------------------------------ */
/* BAR0 accesses */

/* A reset of the other port flushes the queue of a write to the writer's own doorbell or MSI-X
 * registers, which still takes effect. The queue goes through the flushed entries one per cycle,
 * from the first cycle of the reset, unless those of an earlier reset still wait. */
static long long flushed_bound(int reset_port, long long end) {
  long long decided = end + DECIDE_SLACK + REGS_SLACK;

  return decided > r.flush_bound[reset_port] ? decided : r.flush_bound[reset_port];
}

static void flushed_own(int index, int reset_port) {
  marker_t *marker = &r.marker[index];
  long long bound = flushed_bound(reset_port, marker->end);
  int n;

  marker->queued = 0;
  marker->early = 0;
  marker->walked = 1;
  marker->passable = 1;
  if (marker->hi == NEVER) {
    marker_place(index, bound);
    return;
  }
  if (marker->hi >= bound) return;
  marker->hi = bound;
  for (n = 0; n < MSIX_VECTORS; n++)
    if (((marker->vectors | marker->mask_bits) >> n) & 1)
      r.vector[marker->ingress][n].changed_at = bound;
}

static void regs_reset_port(int port, long long cycle) {
  int n;
  int k;
  int i;

  if (!r.on) return;
  regs_update();
  if (cycle == r.reset_at[port] + 1) {
    r.reset_at[port] = cycle;
    return;
  }
  r.reset_at[port] = cycle;
  if (r.flush_bound[port] < cycle) r.flush_bound[port] = cycle;
  r.flush_bound[port] += REGS_FLUSH_WALK;
  cell_write(&r.status[port], cycle, cycle + 1, 0, 0xFFFFFFFFu, 0, port, cycle, -1);
  cell_write(&r.mask[port], cycle, cycle + 1, 0xFFFFFFFFu, 0xFFFFFFFFu, 0, port, cycle, -1);
  for (n = 0; n < MSIX_VECTORS; n++) {
    for (k = 0; k < 4; k++)
      cell_write(&r.table[port][n][k], cycle, cycle + 1, k == 3 ? 1 : 0, 0xFFFFFFFFu, 0, port,
                 cycle, -1);
    memset(&r.vector[port][n], 0, sizeof(vector_t));
    r.vector[port][n].owed_since = NEVER;
    r.vector[port][n].ring_start = NEVER;
    r.vector[port][n].changed_at = cycle;
  }

  /* Rings and queued register writes through the port that may still wait are discarded with
   * the queues, but may have landed first. Only a discarded ring counts. A register write behind a
   * write that surely has not left, or whose earliest landing is still to come, never landed. The
   * other port's writes to its own doorbell and MSI-X registers are kept, also those that still
   * wait in the walk of an earlier reset. A scratchpad write in that walk is discarded by a reset
   * of either port, and a write to the writer's own registers by the writer's reset. */
  for (i = 0; i < REGS_MARKERS; i++) {
    marker_t *marker = &r.marker[i];
    int other = marker->ingress != port;

    if (!marker->used || marker->start > cycle) continue;
    /* A TLP whose end beat came just before its own port's reset may have been lost in the
     * pipeline, so a write that landed when decided or a ring that landed at once may never have
     * landed */
    if (!other && !marker->is_ring && !marker->queued && !marker->walked &&
        marker->end >= cycle - LOST_WINDOW && marker->end < cycle) {
      marker->maybe = 1;
      marker->cut = 0;
      prompt_lost(i);
      continue;
    }
    if (!other && marker->is_ring && marker->end >= cycle - LOST_WINDOW && marker->end < cycle) {
      for (n = 0; n < MSIX_VECTORS; n++) {
        if (!((marker->ring >> n) & 1)) continue;
        r.vector[1 - port][n].owed_lo = 0;
        r.vector[1 - port][n].changed_at = cycle;
      }
      marker->maybe = 1;
    }
    if (!marker->is_ring && marker->walked) {
      if (marker->hi < cycle) continue;
      if (other && !marker->scratch) {
        flushed_own(i, port);
        continue;
      }
      marker->walked = 0;
      if (marker->lo >= cycle) {
        marker_drop(i);
      } else {
        marker->maybe = 1;
      }
      marker->hi = cycle - 1;
      continue;
    }
    if (!marker->is_ring) {
      if (!marker->queued || marker->hi < cycle) continue;
      if (other && !marker->scratch) {
        flushed_own(i, port);
        continue;
      }
      if ((marker->hi == NEVER && !marker->early &&
           posted_surely_ahead(marker->ingress, marker->start, NULL)) ||
          marker->lo >= cycle) {
        marker_drop(i);
        marker->queued = 0;
        marker->hi = cycle - 1;
      } else {
        marker->maybe = 1;
        if (marker->hi == NEVER && other) marker_place(i, cycle - 1);
        else marker->hi = cycle - 1;
      }
      continue;
    }
    if (marker->hi <= cycle) continue;
    tally_add(&m.counter[port][CNT_RESET_DISCARD], -1, 0, cycle, cycle + EVENT_LATENCY, 1, 1, 0);
    marker->maybe = 1;
    marker->reset_hit = 1;
    if (marker->hi == NEVER) {
      marker->hi = cycle;
      if (1 - marker->ingress != port) ring_land(1 - marker->ingress, marker);
    } else if (!other) {
      /* A placed ring of this port that may reach the head in the reset's first cycle or later
       * may be discarded, so the events it raised on the other port may not have happened */
      for (n = 0; n < MSIX_VECTORS; n++)
        if ((marker->ring >> n) & 1) ring_event_doubt(1 - port, n, marker->end, cycle);
    }
    for (k = 0; k < r.status[1 - marker->ingress].count; k++)
      if (r.status[1 - marker->ingress].write[k].marker == i)
        r.status[1 - marker->ingress].write[k].maybe = 1;
  }
  {
    cell_t *cells[REGS_CELLS];
    int count = marker_cells(cells);
    int c;

    for (c = 0; c < count; c++)
      for (k = 0; k < cells[c]->count; k++) {
        cell_write_t *write = &cells[c]->write[k];

        if (write->marker >= 0 && r.marker[write->marker].maybe) write->maybe = 1;
      }
  }
}

static void regs_reset_all(void) {
  int p;
  int n;
  int k;

  memset(&r.marker, 0, sizeof(r.marker));
  for (n = 0; n < 16; n++) cell_init(&r.scratch[n], 0);
  for (p = 0; p < 2; p++) {
    cell_init(&r.status[p], 0);
    cell_init(&r.mask[p], 0xFFFFFFFFu);
    for (n = 0; n < MSIX_VECTORS; n++) {
      for (k = 0; k < 4; k++) cell_init(&r.table[p][n][k], k == 3 ? 1 : 0);
      memset(&r.vector[p][n], 0, sizeof(vector_t));
      r.vector[p][n].owed_since = NEVER;
      r.vector[p][n].ring_start = NEVER;
      r.vector[p][n].changed_at = -NEVER;
    }
    r.reset_at[p] = -NEVER;
    r.flush_bound[p] = -NEVER;
  }
}

static void regs_enable(int on) {
  r.on = on;
  regs_reset_all();
}

static uint32_t bytes_mask(int be) {
  uint32_t mask = 0;
  int b;

  for (b = 0; b < 4; b++)
    if ((be >> b) & 1) mask |= 0xFFu << (8 * b);
  return mask;
}

/* A ring of the other port placed before this mask write was known took its bits as unmasked.
 * When the write masks a bit and may land before the ring does, the ring may have found it
 * masked and raised nothing. */
static void ring_mask_doubt(int port, long long lo, uint32_t masked) {
  int i;
  int n;

  for (i = 0; i < REGS_MARKERS; i++) {
    const marker_t *marker = &r.marker[i];

    if (!marker->used || marker->ingress != 1 - port || !(marker->ring & masked)) continue;
    if (marker->hi == NEVER || marker->hi < lo) continue;
    for (n = 0; n < MSIX_VECTORS; n++)
      if ((marker->ring & masked) >> n & 1) ring_event_doubt(port, n, marker->end, lo);
  }
}

/* An unmask of a bit whose status may be set raises an event. The port's own earlier writes have
 * landed by then, and rings from the other side may land anywhere in the window. */
static void mask_written(int port, long long lo, long long hi, uint32_t value, uint32_t bits,
                         int maybe, long long start) {
  sample_t sample;
  int n;

  sample.port = port;
  sample.start = start;
  sample.lo = lo;
  sample.hi = hi + REGS_SLACK;
  for (n = 0; n < MSIX_VECTORS; n++) {
    uint32_t bit = 1u << n;
    int was;
    int set;
    int known_was;
    int known_set;

    if (!(bits & bit) || (value & bit)) continue;
    known_was = own_value_before(&r.mask[port], start, bit, &was);
    if (known_was && !was) continue;
    known_set = sample_certain(&r.status[port], &sample, bit, &set);
    if (known_set && !set) continue;
    vector_event(port, n, lo, hi, known_was && known_set && !maybe);
  }
}

/* A register write of the port decided at rule 3. A ring dropped for want of room still writes
 * the other registers it covers. Every register write waits in the writer's posted queue, except
 * in one-way mode (see regs_prompt_states) and when a reset of the other port flushes that queue,
 * and it keeps its order with the port's other register writes. */
static void regs_bar0_write(const tlp_t *tlp, int choice, int alt, int no_ring) {
  int port = tlp->port;
  int other = 1 - port;
  int maybe = alt_state(choice, alt) != STATE_CERTAIN;
  long long lo = tlp->end;
  long long hi = tlp->end + DECIDE_SLACK + REGS_SLACK;
  uint32_t ring = 0;
  int is_ring = 0;
  int scratch = 0;
  int flushed = m.reset_last[other] >= tlp->start || m.reset_last[port] >= tlp->start;
  int states = regs_prompt_states(port, tlp->start, tlp->end);
  int prompt = states == 2;
  int early = states == 3;
  int walked = 0;
  int discarded = 0;
  int early_cut = 0;
  long long cut = NEVER;
  int marker;
  int i;

  if (!r.on) return;
  regs_update();
  for (i = 0; i < tlp->len; i++) {
    int offset = (int)((tlp->addr & 0x3FFC) + 4u * (unsigned)i);

    if (offset == BAR0_DB_RING && !no_ring) {
      ring = tlp->dw[tlp->hdr + i] & bytes_mask(i == 0 ? tlp->first_be : tlp->last_be);
      is_ring = (i == 0 ? tlp->first_be : tlp->last_be) != 0;
    }
    if (offset >= BAR0_SCRATCH && offset < BAR0_SCRATCH + 64) scratch = 1;
  }

  /* A reset of the writer's port discards a write that had not landed by its first cycle, and a
   * reset of the other port does the same to a scratchpad write whose start beat came in that
   * first cycle or before. The other port's reset flushes the queue of a later scratchpad write
   * and of a write to the writer's own registers, which then land in the reset's walk. A write
   * that surely lands when decided, in live one-way mode, waits in no queue, and the receiver's
   * reset must not change what the sender sees. An early write may turn out to be either, so it
   * stays open until the flip is known. */
  if (m.reset_last[port] >= tlp->start) cut = m.reset_start[port];
  if (m.reset_last[other] >= tlp->start && scratch && !prompt &&
      tlp->start <= m.reset_start[other] && m.reset_start[other] < cut)
    cut = m.reset_start[other];
  if (cut != NEVER && early && cut == m.reset_start[other] && m.reset_last[port] < tlp->start) {
    early_cut = 1;
    maybe = 1;
  } else if (cut != NEVER) {
    if (cut - 1 < lo || posted_surely_ahead(port, tlp->start, NULL)) discarded = 1;
    prompt = 1;
    maybe = 1;
    hi = cut - 1;
  } else if (m.reset_last[other] >= tlp->start && !prompt) {
    prompt = 1;
    walked = 1;
    hi = flushed_bound(other, tlp->end);
  }
  if (prompt) early = 0;

  /* A reset of either port that has already started discards the ring at once, like a write */
  if (is_ring && flushed) {
    int reset_port = m.reset_last[other] >= tlp->start ? other : port;

    tally_add(&m.counter[reset_port][CNT_RESET_DISCARD], choice, alt, m.now,
              m.now + EVENT_LATENCY, 1, 0, 0);
    ring = 0;
    is_ring = 0;
    no_ring = 1;
  }
  marker = new_marker(port, tlp->start, tlp->end, ring, maybe);
  if (marker >= 0) {
    r.marker[marker].is_ring = is_ring;
    r.marker[marker].scratch = scratch;
    r.marker[marker].queued = is_ring;
    r.marker[marker].early = early && !is_ring;
    r.marker[marker].commit = m.commit_tag;
    if (early_cut && !is_ring) {
      r.marker[marker].cut = 1;
      r.marker[marker].hi = hi;
    }
    if (walked && !is_ring) {
      r.marker[marker].walked = 1;
      r.marker[marker].hi = hi;
    }
  }
  for (i = 0; i < tlp->len; i++) {
    int offset = (int)((tlp->addr & 0x3FFC) + 4u * (unsigned)i);
    int be = i == 0 ? tlp->first_be : tlp->last_be;
    uint32_t data = tlp->dw[tlp->hdr + i];
    uint32_t bits = bytes_mask(be);
    int queued = !prompt && !early_cut && marker >= 0;
    int at = queued || ((walked || early_cut) && marker >= 0) ? marker : -1;
    long long until = queued ? NEVER : hi;
    cell_t *cell = NULL;
    uint32_t value = data;

    if (!bits) continue;
    if (offset == BAR0_DB_RING) {
      if ((data & bits) && !no_ring) {
        cell_t *status = &r.status[other];

        cell_write(status, tlp->end, NEVER, 0xFFFFFFFFu, data & bits, maybe, port, tlp->start,
                   marker);
        status->write[status->count - 1].choice = choice;
        status->write[status->count - 1].alt = alt;
      }
      continue;
    }
    if (discarded) continue;
    if (offset == BAR0_DB_STATUS) {
      cell = &r.status[port];
      value = 0;
      bits &= data;
    } else if (offset == BAR0_DB_MASK) {
      cell = &r.mask[port];
      ring_mask_doubt(port, lo, data & bits);
      if (queued) {
        r.marker[marker].has_mask = 1;
        r.marker[marker].mask_value = data;
        r.marker[marker].mask_bits = bits;
      } else {
        mask_written(port, lo, hi, data, bits, maybe, tlp->start);
      }
    } else if (offset >= BAR0_SCRATCH && offset < BAR0_SCRATCH + 64) {
      cell = &r.scratch[(offset - BAR0_SCRATCH) / 4];
    } else if (offset >= BAR0_MSIX_TABLE && offset < BAR0_MSIX_TABLE + 16 * MSIX_VECTORS) {
      int n = (offset - BAR0_MSIX_TABLE) / 16;
      int word = (offset / 4) & 3;

      cell = &r.table[port][n][word];
      if (word == 0) bits &= ~3u;
      if (word == 3) {
        bits &= 1u;
        if (queued) r.marker[marker].vectors |= 1u << n;
        else r.vector[port][n].changed_at = hi;
      }
    }
    if (!cell || !bits) continue;
    cell_write(cell, lo, until, value, bits, maybe, port, tlp->start, at);
    if (at < 0 && (states & 2)) cell->write[cell->count - 1].when_decided = 1;
    if (queued) r.marker[marker].queued = 1;
  }
}

static int regs_owns(int offset) {
  return offset == BAR0_DB_STATUS || offset == BAR0_DB_MASK || offset == BAR0_DB_RING ||
         (offset >= BAR0_SCRATCH && offset < BAR0_SCRATCH + 64) ||
         (offset >= BAR0_MSIX_TABLE && offset < BAR0_MSIX_TABLE + 16 * MSIX_VECTORS) ||
         offset == BAR0_MSIX_PBA;
}

/* The model's prediction leaves these offsets open, the check runs when the completion leaves */
static int regs_bar0_mask(int offset, uint32_t *mask) {
  if (!r.on || !regs_owns(offset)) return 0;
  *mask = offset == BAR0_DB_RING ? 0xFFFFFFFFu : 0;
  return 1;
}

static uint32_t pba_expect(int port, long long lo, long long hi, uint32_t *known) {
  uint32_t value = 0;
  int n;

  *known = 0;
  for (n = 0; n < MSIX_VECTORS; n++) {
    vector_t *vector = &r.vector[port][n];
    int port_certain;
    int masked;
    int pending_marker = 0;
    int i;

    for (i = 0; i < REGS_MARKERS; i++) {
      const marker_t *marker = &r.marker[i];
      uint32_t touched = marker->ingress == port ? marker->vectors | marker->mask_bits : 0;

      if (1 - marker->ingress == port) touched |= marker->ring;
      if (marker->used && (touched >> n & 1) && marker->end <= hi &&
          (marker->hi == NEVER || marker->hi >= lo - REGS_SETTLE))
        pending_marker = 1;
    }
    if (pending_marker || vector->changed_at >= lo - REGS_SETTLE) continue;
    if (vector->owed_hi == 0) {
      *known |= 1u << n;
      continue;
    }
    port_may_send(port, lo - REGS_SETTLE, hi, &port_certain);
    if (port_certain && cell_certain(&r.table[port][n][3], lo - REGS_SETTLE, hi, 1, &masked) &&
        !masked)
      continue;
    if (vector->owed_lo && vector->owed_hi == 1 && vector->owed_since < lo - REGS_SETTLE) {
      int may_send = port_may_send(port, vector->owed_since, hi, &port_certain);

      if (!may_send || (cell_certain(&r.table[port][n][3], vector->owed_since, hi, 1, &masked) &&
                        masked)) {
        *known |= 1u << n;
        value |= 1u << n;
      }
    }
  }
  return value;
}

/* A DB_STATUS read settles whether a ring that may not have happened, a ring without room for
 * one, landed: a bit that no other write can have set shows that it did, and a bit that it would
 * have left set shows that it did not */
static void ring_settle(int port, long long lo, long long hi, uint32_t seen) {
  cell_t *cell = &r.status[port];
  int i;
  int j;

  for (i = 0; i < cell->count; i++) {
    cell_write_t *write = &cell->write[i];
    uint32_t set_by_others = cell->base;
    uint32_t cleared = 0;
    int alone = 1;

    if (!write->maybe || write->choice < 0 || write->marker < 0) continue;
    if (alt_state(write->choice, write->alt) != STATE_POSSIBLE || write_hi(write) >= lo) continue;
    for (j = 0; j < cell->count; j++) {
      const cell_write_t *other = &cell->write[j];

      if (j == i || other->lo > hi) continue;
      if (other->choice == write->choice) alone = 0;
      set_by_others |= other->bits & other->value;
      if (write_hi(other) >= write->lo) cleared |= other->bits & ~other->value;
    }
    if (!alone) continue;
    /* A clear bit does not show an overflow drop when a reset may have discarded the ring */
    if (seen & write->bits & ~set_by_others) choice_keep(write->choice, write->alt);
    else if (~seen & write->bits & ~cleared && !r.marker[write->marker].reset_hit)
      choice_drop(write->choice, write->alt);
  }
}

/* A BAR0 read completion left the port. start is the read's start beat, sent its first TX beat */
static int regs_bar0_read_check(int port, long long start, long long sent, int offset, int len,
                                const uint32_t *data) {
  sample_t sample;
  int status = IPN_MODEL_OK;
  int i;

  if (!r.on) return IPN_MODEL_OK;
  regs_update();
  sample.port = port;
  sample.start = start;
  sample.lo = start;
  sample.hi = sent;

  /* The read executes only after the queued register writes of its port that came before it.
   * A ring is not waited for: the port cannot read what it sets, and a one-way sender's rings
   * travel behind its data at the receiver's pace. */
  for (i = 0; i < REGS_MARKERS; i++) {
    const marker_t *marker = &r.marker[i];
    long long ahead;

    if (!marker->used || !marker->queued || marker->maybe || marker->early ||
        marker->is_ring || marker->ingress != port)
      continue;
    if (marker->start >= start || marker->hi != NEVER) continue;
    if (!posted_surely_ahead(port, marker->start, &ahead)) continue;
    model_error("port %s cycle %lld: BAR0 read completion (request from cycle %lld) left before "
                "the register write of cycle %lld took effect, which waits behind the write of "
                "cycle %lld", port_names[port], sent, start, marker->start, ahead);
    status = IPN_MODEL_MISMATCH;
    break;
  }

  for (i = 0; i < len; i++) {
    int at = offset + 4 * i;
    const cell_t *cell = NULL;
    uint32_t bad = 0;
    uint32_t expected = 0;
    uint32_t known = 0xFFFFFFFFu;

    if (at == BAR0_DB_STATUS) cell = &r.status[port];
    else if (at == BAR0_DB_MASK) cell = &r.mask[port];
    else if (at >= BAR0_SCRATCH && at < BAR0_SCRATCH + 64)
      cell = &r.scratch[(at - BAR0_SCRATCH) / 4];
    else if (at >= BAR0_MSIX_TABLE && at < BAR0_MSIX_TABLE + 16 * MSIX_VECTORS)
      cell = &r.table[port][(at - BAR0_MSIX_TABLE) / 16][(at / 4) & 3];
    else if (at == BAR0_MSIX_PBA) expected = pba_expect(port, start, sent, &known);
    else continue;
    r.words_checked++;

    if (cell ? !cell_allows(cell, &sample, data[i], &bad)
             : ((data[i] ^ expected) & known) != 0) {
      model_error("port %s cycle %lld: BAR0 read of 0x%04x (request from cycle %lld) returned "
                  "0x%08x%s",
                  port_names[port], sent, at, start, data[i], cell ? "" : ", PBA differs");
      if (cell) printf("  bits 0x%08x cannot hold that value\n", bad);
      else printf("  expected 0x%08x under mask 0x%08x\n", expected, known);
      status = IPN_MODEL_MISMATCH;
      continue;
    }
    if (at == BAR0_DB_STATUS) ring_settle(port, start, sent, data[i]);
    if (cell && at >= BAR0_SCRATCH && at < BAR0_SCRATCH + 64) {
      long long source = cell_source(cell, &sample, data[i], 1 - port);

      if (source != -NEVER && earlier_posted_due(1 - port, port, source)) {
        model_error("port %s cycle %lld: scratchpad 0x%04x read returns the value written in "
                    "cycle %lld ahead of data the writer sent before it",
                    port_names[port], sent, at, source);
        status = IPN_MODEL_MISMATCH;
      }
    }
  }
  return status;
}
