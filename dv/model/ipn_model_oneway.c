/* One-way mode: queue entries of the sender, its paced releases and the room of its
 * queue. Compiled as part of ipn_model.c. */

/* Below this many entries that may be in use, a write of the sender surely finds room */
#define OW_ROOM_ENTRIES 48

/* Release of a queue entry after the record's last beat, or after the decision of a drop */
#define OW_LEAVE_SLACK 32
#define OW_DROP_SLACK (DECIDE_SLACK + 32)

/* A cycle is judged once every TLP whose start beat came in it has been reported */
#define OW_DEFER (LONGEST_TLP + 8)

/* The release after a flip out of the mode waits this long for the records to settle */
#define OW_SETTLE_LIMIT 20000

#define OW_SEGMENTS 32
#define OW_CAPS 16
#define OW_EXITS 8
#define OW_PRUNE_EVERY 64

/* Repeated faults of one kind on one port are counted, and only the first ones printed */
#define OW_PRINTED 12

enum { SEG_PACE, SEG_SILENT };
enum { FAULT_BETWEEN, FAULT_SILENT, FAULT_CAP, FAULT_OWED, FAULT_SLOW, FAULT_ABOVE, FAULT_BELOW,
       FAULT_KINDS };
enum { HOLD_NONE, HOLD_RECORD, HOLD_REGISTER, HOLD_DROP };

/* A posted TLP of a port. Its outcomes say how long it keeps its queue entry. A TLP of the
 * sender that may have found no room (roomless) may have no entry at all. Entries folded away
 * ahead of it leave the last cycle they may have held theirs in ahead_hi, because a drop
 * behind them still retires after them. */
typedef struct {
  long long seq;
  long long start;
  long long end;
  int ph;
  int pd;
  int roomless;
  int choice;
  long long ahead_hi;
  posted_t *record[MAX_ALTS];
} ow_entry_t;

/* A nonzero release and the totals released up to and including it */
typedef struct {
  long long cycle;
  int ph;
  int pd;
  long long total[2];
} ow_release_t;

/* Cycles of a port whose posted releases follow one rule: the pacer's ticks, or none at all */
typedef struct {
  int kind;
  long long from;
  long long until;
  long long next;
  int anchored;
  long long next_tick;
  int interval;
} ow_segment_t;

/* A flip out of the mode and the two-way releases that follow it */
typedef struct {
  long long flip;
  int judged;
  long long next;
  long long stop;
} ow_exit_t;

/* Cycles of one reset of a port */
typedef struct {
  long long first;
  long long last;
} ow_reset_t;

typedef struct {
  long long recv_hi[2];
  long long counted_lo[2];
  long long hold_lo[2];
  long long hold_hi[2];
  long long free_lo[2];
  int holding;
  int all_free;
  long long free_by;
} ow_sum_t;

static struct {
  ow_entry_t **entry[2];
  int entries[2];
  int entry_capacity[2];
  long long base[2][2];
  long long folded_hi[2];
  ow_release_t *release[2];
  int releases[2];
  int release_capacity[2];
  long long release_base[2][2];
  long long released[2][2];
  ow_segment_t segment[2][OW_SEGMENTS];
  int segments[2];
  ow_exit_t exits[2][OW_EXITS];
  int exit_count[2];
  struct {
    long long cycle;
    uint32_t before;
    uint32_t after;
  } caps[OW_CAPS];
  int cap_count;
  int leaving;
  int entering;
  long long reset_at[2];
  ow_reset_t *resets[2];
  int reset_count[2];
  int reset_capacity[2];
  long long pruned_at;
  long long faults[2][FAULT_KINDS];
  long long ticks;
  long long paced;
  long long exits_judged;
  long long entries_judged;
} ow;

static void ow_fault(int port, int kind, const char *format, ...)
    __attribute__((format(printf, 3, 4)));

static void ow_fault(int port, int kind, const char *format, ...) {
  va_list args;

  if (ow.faults[port][kind]++ >= OW_PRINTED) {
    m.errors++;
    return;
  }
  m.errors++;
  printf("IPN_MODEL ERROR: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static int alt_alive(int choice, int alt) {
  return choice < 0 || alt_state(choice, alt) != STATE_DEAD;
}

/* The hold bound of the entries ahead, with those already folded away */
static long long ahead_with_folded(const ow_entry_t *entry, long long ahead_hi) {
  return entry->ahead_hi > ahead_hi ? entry->ahead_hi : ahead_hi;
}

/* ------------------------------------------------------------------------------------ */
/* State of a port */

static void ow_clear_port(int port) {
  int i;

  for (i = 0; i < ow.entries[port]; i++) free(ow.entry[port][i]);
  ow.entries[port] = 0;
  ow.folded_hi[port] = -NEVER;
  ow.releases[port] = 0;
  memset(ow.base[port], 0, sizeof(ow.base[port]));
  memset(ow.release_base[port], 0, sizeof(ow.release_base[port]));
  memset(ow.released[port], 0, sizeof(ow.released[port]));
}

static void ow_reset_all(void) {
  int port;

  for (port = 0; port < 2; port++) {
    ow_clear_port(port);
    ow.segments[port] = 0;
    ow.exit_count[port] = 0;
    ow.reset_at[port] = -NEVER;
    ow.reset_count[port] = 0;
    memset(ow.faults[port], 0, sizeof(ow.faults[port]));
  }
  ow.cap_count = 0;
  ow.leaving = -1;
  ow.entering = -1;
  ow.pruned_at = -NEVER;
}

/* Whether a reset of the port in a cycle up to at met a TLP whose start beat came in cycle start,
 * while the TLP still had its entry in the queue toward the port */
static int ow_flushed(int port, long long start, long long at) {
  int i;

  for (i = ow.reset_count[port] - 1; i >= 0; i--) {
    if (ow.resets[port][i].last < start) return 0;
    if (ow.resets[port][i].first <= at) return 1;
  }
  return 0;
}

/* Whether the port may be (bit 1) or may not be (bit 0) the sender of live one-way mode for
 * something that happens in [a, b] */
static int sender_live_states(int port, long long a, long long b) {
  int before = oneway_mode(&m.live_before) && oneway_sender(&m.live_before) == port;
  int after = oneway_mode(&m.live) && oneway_sender(&m.live) == port;

  if (b < m.flip_lo) return 1 << before;
  if (a > m.flip_hi) return 1 << after;
  return (1 << before) | (1 << after);
}

/* ------------------------------------------------------------------------------------ */
/* Queue entries */

static int hold_kind(const outcome_t *out) {
  if (out->lost || out->oneway_drop || !out->credits[CRED_PH]) return HOLD_NONE;
  if (out->kind == OUT_FORWARD) return HOLD_RECORD;
  if (out->rule == 3 && out->reason == REASON_NONE) return HOLD_REGISTER;
  return HOLD_DROP;
}

/* Last cycle in which one outcome may still hold the entry. Records retire strictly in order at
 * the head of the queue, so a dropped or consumed TLP's entry is held at least one cycle past
 * every entry ahead of it, and those may hold theirs until ahead_hi. */
static long long alt_hold_hi(const ow_entry_t *entry, int alt, long long ahead_hi) {
  const outcome_t *out = &m.choice[entry->choice].alt[alt];
  const posted_t *record = entry->record[alt];
  long long hi;

  switch (hold_kind(out)) {
  case HOLD_DROP:
  case HOLD_REGISTER:
    hi = entry->end + OW_DROP_SLACK;
    if (ahead_hi >= NEVER / 2) return NEVER;
    if (ahead_hi + 1 > hi) hi = ahead_hi + 1;
    return hold_kind(out) == HOLD_REGISTER ? hi + REGS_SLACK : hi;
  case HOLD_RECORD:
    if (!record) return NEVER;
    if (record->left_at != NEVER) return record->left_at + OW_LEAVE_SLACK;
    if (record->reset_hit)
      return (record->send_deadline != NEVER ? record->send_deadline : entry->end) + OW_LEAVE_SLACK;
    return NEVER;
  default:
    return -NEVER;
  }
}

/* Whether one outcome surely still holds the entry in cycle at. The egress builder may take a
 * record's last piece, and free its entry, as soon as the TLP before it has started on TX. An
 * entry behind one that is surely held is surely held too (ahead_held). A reset of the egress
 * port discards every entry whose start beat came by its last cycle (flushed), so a drop or a
 * register write may leave its entry before its end beat. A drop or register write of the
 * sender that found no room never had one. */
static int alt_holds(const ow_entry_t *entry, int alt, long long at, int ahead_held, int flushed) {
  const outcome_t *out = &m.choice[entry->choice].alt[alt];
  const posted_t *record = entry->record[alt];

  if (entry->start > at) return 0;
  switch (hold_kind(out)) {
  case HOLD_DROP:
  case HOLD_REGISTER:
    if (flushed || entry->roomless) return 0;
    return ahead_held || at < entry->end;
  case HOLD_RECORD:
    if (!record || record->fate >= 0 || record->reset_hit || record->bme_hit) return 0;
    if (ahead_held) return 1;
    if (record->left_at != NEVER) return at < record->offered_after;
    return !record->item.done && at < m.last_tx_start[record->egress];
  default:
    return 0;
  }
}

/* Last cycle in which any live outcome of the entry may hold it, given the entries ahead */
static long long entry_hold_hi(const ow_entry_t *entry, long long ahead_hi) {
  long long hi = -NEVER;
  int k;

  if (entry->choice < 0) return NEVER;
  for (k = 0; k < m.choice[entry->choice].alt_count; k++) {
    long long alt_hi;

    if (!alt_alive(entry->choice, k)) continue;
    alt_hi = alt_hold_hi(entry, k, ahead_hi);
    if (alt_hi > hi) hi = alt_hi;
  }
  return hi;
}

static void entry_credits(const ow_entry_t *entry, long long *lo, long long *hi) {
  int k;

  if (entry->choice < 0) {
    lo[0] = hi[0] = entry->ph;
    lo[1] = hi[1] = entry->pd;
    return;
  }
  lo[0] = lo[1] = NEVER;
  hi[0] = hi[1] = 0;
  for (k = 0; k < m.choice[entry->choice].alt_count; k++) {
    const outcome_t *out = &m.choice[entry->choice].alt[k];

    if (!alt_alive(entry->choice, k)) continue;
    if (out->credits[CRED_PH] < lo[0]) lo[0] = out->credits[CRED_PH];
    if (out->credits[CRED_PD] < lo[1]) lo[1] = out->credits[CRED_PD];
    if (out->credits[CRED_PH] > hi[0]) hi[0] = out->credits[CRED_PH];
    if (out->credits[CRED_PD] > hi[1]) hi[1] = out->credits[CRED_PD];
  }
  if (lo[0] == NEVER) lo[0] = lo[1] = 0;
}

/* Credits of the port's posted TLPs as seen in cycle at: received (every TLP started, and every
 * one surely counted), and those surely or possibly holding a queue entry, or surely free */
static void ow_sum(int port, long long at, ow_sum_t *sum) {
  long long ahead_hi = -NEVER;
  int ahead_held = 0;
  int i;
  int c;

  memset(sum, 0, sizeof(*sum));
  sum->all_free = 1;
  sum->free_by = -NEVER;
  for (c = 0; c < 2; c++) {
    sum->recv_hi[c] = ow.base[port][c];
    sum->counted_lo[c] = ow.base[port][c];
    sum->free_lo[c] = ow.base[port][c];
  }
  for (i = 0; i < ow.entries[port]; i++) {
    const ow_entry_t *entry = ow.entry[port][i];
    long long lo[2];
    long long hi[2];
    long long entry_hi = -NEVER;
    int possible = entry->choice < 0;
    int certain = entry->choice >= 0;
    int flushed;
    int k;

    if (entry->start > at) break;
    ahead_hi = ahead_with_folded(entry, ahead_hi);
    flushed = ow_flushed(1 - port, entry->start, at);
    entry_credits(entry, lo, hi);
    if (entry->choice >= 0) {
      for (k = 0; k < m.choice[entry->choice].alt_count; k++) {
        long long alt_hi;

        if (!alt_alive(entry->choice, k)) continue;
        alt_hi = alt_hold_hi(entry, k, ahead_hi);
        if (alt_hi > entry_hi) entry_hi = alt_hi;
        if (alt_hi >= at) possible = 1;
        if (!alt_holds(entry, k, at, ahead_held, flushed)) certain = 0;
      }
    } else {
      entry_hi = NEVER;
    }
    if (entry_hi > ahead_hi) ahead_hi = entry_hi;
    if (certain) ahead_held = 1;
    if (entry_hi > sum->free_by) sum->free_by = entry_hi;
    for (c = 0; c < 2; c++) {
      sum->recv_hi[c] += hi[c];
      if (entry->end + DECIDE_SLACK <= at) sum->counted_lo[c] += lo[c];
      if (possible) sum->hold_hi[c] += hi[c];
      else sum->free_lo[c] += lo[c];
      if (certain) sum->hold_lo[c] += lo[c];
    }
    if (possible) {
      sum->holding++;
      sum->all_free = 0;
    }
  }
}

static ow_entry_t *find_entry(int port, long long seq) {
  int lo = 0;
  int hi = ow.entries[port] - 1;

  while (lo <= hi) {
    int mid = (lo + hi) / 2;

    if (ow.entry[port][mid]->seq == seq) return ow.entry[port][mid];
    if (ow.entry[port][mid]->seq < seq) lo = mid + 1;
    else hi = mid - 1;
  }
  return NULL;
}

/* A posted TLP arrived: whether the sender may lack room for it, then its entry */
static void ow_rx_posted(tlp_t *tlp) {
  int port = tlp->port;
  ow_entry_t *entry;

  tlp->overflow_oneway = 0;
  if (sender_live_states(port, tlp->start, tlp->end + DECIDE_SLACK) & 2) {
    ow_sum_t sum;

    ow_sum(port, tlp->start, &sum);
    tlp->overflow_oneway = sum.holding >= OW_ROOM_ENTRIES;
  }
  if (ow.entries[port] == ow.entry_capacity[port]) {
    ow.entry_capacity[port] = ow.entry_capacity[port] ? 2 * ow.entry_capacity[port] : 256;
    ow.entry[port] = (ow_entry_t **)realloc(ow.entry[port],
                                            (size_t)ow.entry_capacity[port] * sizeof(ow_entry_t *));
  }
  entry = (ow_entry_t *)calloc(1, sizeof(*entry));
  entry->seq = tlp->seq;
  entry->start = tlp->start;
  entry->end = tlp->end;
  entry->ph = 1;
  entry->pd = data_credits(tlp);
  entry->roomless = tlp->overflow_oneway;
  entry->choice = -1;
  entry->ahead_hi = ow.folded_hi[port];
  ow.folded_hi[port] = -NEVER;
  ow.entry[port][ow.entries[port]++] = entry;
}

/* A posted TLP cut off by a reset of its port, if a reset of the other port met it before the
 * cut. Its entry has no decision, so its credits count as possibly held and never as surely
 * free. The port's own reset clears it in the same cycle. */
static int ow_rx_cut(int port, long long start, long long cycle, int ph, int pd) {
  ow_entry_t *entry;

  if (!ow_flushed(1 - port, start, cycle - 1)) return 0;
  if (ow.entries[port] == ow.entry_capacity[port]) {
    ow.entry_capacity[port] = ow.entry_capacity[port] ? 2 * ow.entry_capacity[port] : 256;
    ow.entry[port] = (ow_entry_t **)realloc(ow.entry[port],
                                            (size_t)ow.entry_capacity[port] * sizeof(ow_entry_t *));
  }
  entry = (ow_entry_t *)calloc(1, sizeof(*entry));
  entry->seq = NEVER;
  entry->start = start;
  entry->end = cycle;
  entry->ph = ph;
  entry->pd = pd;
  entry->choice = -1;
  entry->ahead_hi = ow.folded_hi[port];
  ow.folded_hi[port] = -NEVER;
  ow.entry[port][ow.entries[port]++] = entry;
  return 1;
}

static void ow_rx_added(tlp_t *tlp) {
  ow_entry_t *entry = find_entry(tlp->port, tlp->seq);

  if (entry) entry->choice = tlp->choice;
}

static void ow_note_record(const tlp_t *tlp, int alt, posted_t *record) {
  ow_entry_t *entry = find_entry(tlp->port, tlp->seq);

  if (entry && alt < MAX_ALTS) entry->record[alt] = record;
}

/* ------------------------------------------------------------------------------------ */
/* Releases */

static void ow_release(int port, long long cycle, int ph, int pd) {
  ow_release_t *release;

  if (ow.releases[port] == ow.release_capacity[port]) {
    ow.release_capacity[port] = ow.release_capacity[port] ? 2 * ow.release_capacity[port] : 256;
    ow.release[port] = (ow_release_t *)realloc(
        ow.release[port], (size_t)ow.release_capacity[port] * sizeof(ow_release_t));
  }
  ow.released[port][0] += ph;
  ow.released[port][1] += pd;
  release = &ow.release[port][ow.releases[port]++];
  release->cycle = cycle;
  release->ph = ph;
  release->pd = pd;
  release->total[0] = ow.released[port][0];
  release->total[1] = ow.released[port][1];
}

/* First kept release in cycle at or later */
static int release_index(int port, long long at) {
  int lo = 0;
  int hi = ow.releases[port];

  while (lo < hi) {
    int mid = (lo + hi) / 2;

    if (ow.release[port][mid].cycle < at) lo = mid + 1;
    else hi = mid;
  }
  return lo;
}

static void released_through(int port, long long at, long long *total) {
  int index = release_index(port, at + 1) - 1;

  if (index < 0) {
    total[0] = ow.release_base[port][0];
    total[1] = ow.release_base[port][1];
    return;
  }
  total[0] = ow.release[port][index].total[0];
  total[1] = ow.release[port][index].total[1];
}

/* Posted releases in [from, to] where the rule allows none */
static void forbid_releases(int port, long long from, long long to, int kind, const char *why) {
  int i;

  for (i = release_index(port, from); i < ow.releases[port] && ow.release[port][i].cycle <= to; i++) {
    const ow_release_t *release = &ow.release[port][i];

    if (!release->ph && !release->pd) continue;
    ow_fault(port, kind, "port %s cycle %lld: %d PH and %d PD credits released %s",
             port_names[port], release->cycle, release->ph, release->pd, why);
  }
}

/* ------------------------------------------------------------------------------------ */
/* Pacer */

/* PACER_CREDITS values a tick in cycle at may have used */
static void cap_range(long long at, int *lo, int *hi) {
  uint32_t value = m.pacer_credits;
  int i;

  for (i = ow.cap_count - 1; i >= 0; i--)
    if (ow.caps[i].cycle > at - 3) value = ow.caps[i].before;
  lo[0] = hi[0] = (int)(value & 0xFF);
  lo[1] = hi[1] = (int)((value >> 12) & 0xFFF);
  for (i = 0; i < ow.cap_count; i++) {
    int field[2];
    int c;

    if (ow.caps[i].cycle <= at - 3 || ow.caps[i].cycle > at) continue;
    field[0] = (int)(ow.caps[i].after & 0xFF);
    field[1] = (int)((ow.caps[i].after >> 12) & 0xFFF);
    for (c = 0; c < 2; c++) {
      if (field[c] < lo[c]) lo[c] = field[c];
      if (field[c] > hi[c]) hi[c] = field[c];
    }
  }
}

/* A tick releases the smaller of the cap and what the sender is owed, for headers and data */
static void judge_tick(int port, long long tick, int near_reset) {
  static const char *const names[2] = {"PH", "PD"};
  long long before[2];
  long long after[2];
  int cap_lo[2];
  int cap_hi[2];
  ow_sum_t sum;
  int c;

  released_through(port, tick - 1, before);
  released_through(port, tick, after);
  ow_sum(port, tick, &sum);
  cap_range(tick, cap_lo, cap_hi);
  ow.ticks++;
  for (c = 0; c < 2; c++) {
    long long released = after[c] - before[c];
    long long owed_hi = sum.recv_hi[c] - before[c];
    long long owed_lo = sum.counted_lo[c] - before[c];
    long long least = owed_lo < cap_lo[c] ? owed_lo : cap_lo[c];

    if (released > cap_hi[c])
      ow_fault(port, FAULT_CAP, "port %s cycle %lld: pacer tick released %lld %s credits, above "
               "PACER_CREDITS (%d)", port_names[port], tick, released, names[c], cap_hi[c]);
    else if (released > owed_hi && !near_reset)
      ow_fault(port, FAULT_OWED, "port %s cycle %lld: pacer tick released %lld %s credits, the "
               "sender was owed only %lld", port_names[port], tick, released, names[c], owed_hi);
    if (released < least)
      ow_fault(port, FAULT_SLOW, "port %s cycle %lld: pacer tick released %lld %s credits, "
               "expected at least %lld (owed at least %lld, PACER_CREDITS %d)", port_names[port],
               tick, released, names[c], least, owed_lo, cap_lo[c]);
  }
}

/* Judges the segments of a port up to cycle upto. A tick from the start beat of a TLP that a
 * reset of the port cut off (cut) may have counted it, so its owed bound is not checked. */
static void ow_judge(int port, long long upto, long long cut) {
  int i;

  for (i = 0; i < ow.segments[port]; i++) {
    ow_segment_t *segment = &ow.segment[port][i];
    long long limit = segment->until < upto ? segment->until : upto;
    long long at = segment->next;

    if (at > limit) continue;
    if (segment->kind == SEG_SILENT) {
      forbid_releases(port, at, limit, FAULT_SILENT,
                      "while a commit leaving one-way mode runs, before its flip");
      segment->next = limit + 1;
      continue;
    }
    while (at <= limit) {
      long long tick;

      if (!segment->anchored) {
        int k;

        for (k = release_index(port, at); k < ow.releases[port]; k++)
          if (ow.release[port][k].cycle > limit ||
              ow.release[port][k].ph || ow.release[port][k].pd)
            break;
        if (k == ow.releases[port] || ow.release[port][k].cycle > limit) break;
        segment->anchored = 1;
        segment->next_tick = ow.release[port][k].cycle;
      }
      while (segment->next_tick < at) segment->next_tick += segment->interval;
      tick = segment->next_tick;
      forbid_releases(port, at, tick - 1 < limit ? tick - 1 : limit, FAULT_BETWEEN,
                      "between pacer ticks of one-way mode");
      if (tick > limit) break;
      judge_tick(port, tick, tick >= cut);
      segment->next_tick = tick + segment->interval;
      at = tick + 1;
    }
    ow.paced += limit + 1 - segment->next;
    segment->next = limit + 1;
  }
}

static void ow_open(int port, int kind, long long from, int anchored, long long first_tick) {
  ow_segment_t *segment;

  if (ow.segments[port] == OW_SEGMENTS) {
    ow_judge(port, m.now - OW_DEFER, NEVER);
    memmove(&ow.segment[port][0], &ow.segment[port][1], (OW_SEGMENTS - 1) * sizeof(ow_segment_t));
    ow.segments[port]--;
  }
  segment = &ow.segment[port][ow.segments[port]++];
  memset(segment, 0, sizeof(*segment));
  segment->kind = kind;
  segment->from = from;
  segment->next = from;
  segment->until = NEVER;
  segment->interval = m.pacer_interval ? (int)m.pacer_interval : 1;
  segment->anchored = anchored;
  segment->next_tick = first_tick;
}

static ow_segment_t *ow_open_segment(int port, int kind) {
  int i;

  for (i = ow.segments[port] - 1; i >= 0; i--)
    if (ow.segment[port][i].until == NEVER && ow.segment[port][i].kind == kind)
      return &ow.segment[port][i];
  return NULL;
}

static void ow_close(int port, int kind, long long until) {
  ow_segment_t *segment = ow_open_segment(port, kind);

  if (segment) segment->until = until;
}
