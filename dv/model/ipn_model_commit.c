/* Commit sequencer: lock check, hold, drain and flip. Compiled as part of ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Commit hold */

/* Window bits: direct and lookup-table window of port H, then those of port S */
static int window_bit(int port, int bar_hit) {
  if (bar_hit & 2) return 1 << (2 * port);
  if (bar_hit & 4) return 2 << (2 * port);
  return 0;
}

static void note_shadow_write(int offset) {
  if (offset >= 0x80) {
    m.written = 0xF;
    return;
  }
  m.written |= ((offset & 0x3F) == 0x10 ? 2 : 1) << (2 * (offset >= 0x40));
}

/* Last cycle of the flip of a commit, HOLD_OPEN while it is not bounded */
static long long flip_bound(int tag) {
  if (tag == m.commit_tag) return m.flip_known ? m.flip_hi : HOLD_OPEN;
  if (tag > 0 && tag < m.commit_tag && m.commit_tag - tag < HOLD_HISTORY)
    return m.flip_history[tag % HOLD_HISTORY];
  return -NEVER;
}

/* Last cycle in which the waiting requests of a commit may still be decided */
static long long drain_bound(int tag) {
  long long flip = flip_bound(tag);

  return flip >= HOLD_OPEN ? HOLD_OPEN : flip + HELD_SLACK;
}

/* Last cycle in which a held request may still be decided */
static long long held_until(const tlp_t *tlp) {
  long long until;

  if (!tlp->held) return -NEVER;
  until = drain_bound(tlp->hold_tag);
  return until > tlp->end + DECIDE_SLACK ? until : tlp->end + DECIDE_SLACK;
}

/* The set a request that surely waited for its commit's flip is decided by. When a later commit
 * may flip before it is decided, both sets stay open. */
static const set_t *held_set(const tlp_t *tlp) {
  if (!tlp->held || !tlp->hold_sure) return NULL;
  if (tlp->hold_tag == m.commit_tag) return &m.live;
  if (tlp->hold_tag == m.commit_tag - 1 && held_until(tlp) < m.flip_lo) return &m.live_before;
  return NULL;
}

static int held_tag(const tlp_t *tlp) {
  return tlp->held ? HELD_TAG_BASE + tlp->hold_tag : 0;
}

/* Requests that may wait behind a waiting request of their port */
static int may_chain(const tlp_t *tlp) {
  return tlp->cls == CLASS_NP && tlp->kind != KIND_RESERVED && tlp->fmt != 4 &&
         !malformed_static(tlp) && !tlp->np_overflow;
}

/* A non-posted request waits when it hits an affected window's BAR, or behind one that waits,
 * also after the flip until the waiting ones are decided. The chain of a port outlives the start
 * of the next commit, because under steady traffic its requests may still wait then. */
static void hold_check(tlp_t *tlp) {
  int port = tlp->port;
  int chained;
  int hit;

  if (!m.commit_tag || !may_chain(tlp)) return;
  chained = m.chain_tag[port] && tlp->start <= drain_bound(m.chain_tag[port]);
  hit = !m.commit_refused && tlp->end + DECIDE_SLACK >= m.commit_start &&
        !(m.flip_known && tlp->start > m.flip_hi) &&
        (m.oneway_entry || (window_bit(port, tlp->bar_hit) & m.affected));
  if (!chained && !hit) return;

  tlp->held = 1;
  if (hit) {
    tlp->hold_tag = m.commit_tag;
    tlp->hold_sure = tlp->start > m.commit_start + HOLD_ONSET;
  } else {
    /* Behind a request that surely waits for the flip, this one waits for it too */
    tlp->hold_tag = m.chain_tag[port];
    tlp->hold_sure = m.chain_sure[port];
  }
  if (m.chain_tag[port] != tlp->hold_tag) m.chain_sure[port] = 0;
  m.chain_tag[port] = tlp->hold_tag;
  m.chain_sure[port] |= tlp->hold_sure;
}

/* ------------------------------------------------------------------------------------ */
/* Lock check, start, drain and flip */

static uint64_t size_bytes(int size) {
  return 1ull << size;
}

static int overlaps_secure(const set_t *set, uint64_t base, uint64_t bytes) {
  uint64_t last = base + bytes - 1;
  int i;

  for (i = 0; i < 4; i++) {
    uint64_t range_first;
    uint64_t range_last;

    if (!(set->range[i][0] & 1)) continue;
    range_first = range_base(set->range[i]) << 12;
    range_last = (range_limit(set->range[i]) << 12) | 0xFFF;
    if (base <= range_last && range_first <= last) return 1;
  }
  return 0;
}

static int commit_refused(void) {
  const set_t *shadow = &m.shadow;
  int size;
  int i;

  if (!m.lock.after) return 0;
  size = window_size(shadow->dwin_ctrl[0]);
  if (size && (shadow->dwin_ctrl[0] & 6)) {
    uint64_t target = ((uint64_t)shadow->dwin_hi[0] << 32) | shadow->dwin_lo[0];

    if (overlaps_secure(shadow, target & ~low_mask(size), size_bytes(size))) return 1;
  }
  size = window_size(shadow->lwin_ctrl[0]);
  if (segments_present() && size && (shadow->lwin_ctrl[0] & 6)) {
    for (i = 0; i < 128; i++) {
      uint64_t target;

      if (!(shadow->segment[0][i][0] & 1)) continue;
      target = ((uint64_t)shadow->segment[0][i][1] << 32) | shadow->segment[0][i][0];
      if (overlaps_secure(shadow, target & ~low_mask(size - 7), size_bytes(size - 7))) return 1;
    }
  }
  for (i = 0; i < 4; i++) {
    if (shadow->range[i][0] != m.live.range[i][0] || shadow->range[i][1] != m.live.range[i][1] ||
        shadow->range[i][2] != m.live.range[i][2] || shadow->range[i][3] != m.live.range[i][3])
      return 1;
  }
  return 0;
}

static void start_commit(long long cycle) {
  m.commit_refused = commit_refused();
  ow_commit_start(cycle, m.commit_refused);
  m.commit_pending = 1;
  m.flip_history[m.commit_tag % HOLD_HISTORY] = m.flip_hi;
  m.commit_tag++;
  audit_commit(cycle, m.commit_refused);
  m.flip_known = 0;
  m.irq_watched = m.irq_enable == 1 && !m.irq_level;
  if (m.commit_refused) {
    tally_add(&m.irq[IRQ_COMMIT_REFUSED], -1, 0, cycle + 1, HOLD_OPEN, 1, 0, m.commit_tag);
    m.flip_lo = cycle;
    m.flip_hi = -NEVER;
    m.live_before = m.live;
    return;
  }
  tally_add(&m.irq[IRQ_COMMIT_DONE], -1, 0, cycle + 1, HOLD_OPEN, 1, 0, m.commit_tag);
  m.affected = m.written;
  m.written = 0;
  m.oneway_entry = oneway_mode(&m.shadow) &&
                   (!oneway_mode(&m.live) || oneway_sender(&m.shadow) != oneway_sender(&m.live));
  m.commit_start = cycle;
  m.drain_at = cycle;
  if (m.oneway_entry) {
    m.entry_before = m.live;
    m.entry_receiver = 1 - oneway_sender(&m.shadow);
    m.entry_tag = m.commit_tag;
    m.entry_lo = cycle;
    m.entry_hi = HOLD_OPEN;
  }
  m.live_before = m.live;
  m.live = m.shadow;
  if (!segments_present()) memset(m.live.segment, 0, sizeof(m.live.segment));
  m.flip_lo = cycle;
  m.flip_hi = HOLD_OPEN;
  if (m.trace)
    printf("IPN_MODEL TRACE: commit %d starts in cycle %lld, windows 0x%x affected\n", m.commit_tag,
           cycle, m.affected);
  revisit();
}

/* Once the flip is bounded, so are the events of the requests it held */
static void flip_bounded(void) {
  int tag = HELD_TAG_BASE + m.commit_tag;
  long long hi = m.flip_hi + HELD_SLACK + EVENT_LATENCY;
  int port;
  int i;

  m.flip_known = 1;
  for (port = 0; port < 2; port++)
    for (i = 0; i < CNT_COUNT; i++) tally_set_hi(&m.counter[port][i], tag, hi);
  for (i = 0; i < IRQ_COUNT; i++) tally_set_hi(&m.irq[i], tag, hi);
}

/* Commit results that only show once the commit has finished */
static void settle_commit(long long cycle) {
  m.commit_pending = 0;
  if (m.flip_hi > cycle) m.flip_hi = cycle;
  tally_set_hi(&m.irq[IRQ_COMMIT_DONE], m.commit_tag, cycle);
  tally_set_hi(&m.irq[IRQ_COMMIT_REFUSED], m.commit_tag, cycle);
  if (!m.commit_refused && !m.flip_known) {
    flip_bounded();
    ow_flip(m.flip_hi, 0);
  }
  if (m.entry_tag == m.commit_tag && m.entry_hi > m.flip_hi) m.entry_hi = m.flip_hi;
}

/* A read through an affected window that was decided before the commit must have drained */
static void note_drain(const read_t *read, long long at) {
  if (!m.commit_pending || m.commit_refused || m.flip_known || !(read->window & m.affected)) return;
  if (at > m.drain_at) m.drain_at = at;
}

static void flip_seen(long long flip) {
  long long late = flip - m.drain_at;
  int port;
  int i;

  m.flip_lo = flip - 1;
  m.flip_hi = flip;
  if (m.entry_tag == m.commit_tag) m.entry_hi = flip;
  flip_bounded();
  /* The new set is live from the cycle after the flip, and the pacer counts from there */
  ow_flip(flip + 1, 1);
  m.live_count++;
  if (late > m.live_worst) m.live_worst = late;
  if (m.drain_at > m.commit_start) {
    m.drained_count++;
    if (late > m.drained_worst) m.drained_worst = late;
  }
  if (m.trace)
    printf("IPN_MODEL TRACE: commit %d live in cycle %lld, %lld cycles after the drain\n",
           m.commit_tag, flip, late);
  if (late > COMMIT_LIMIT)
    model_error("cycle %lld: commit went live %lld cycles after its last affected read drained "
                "in cycle %lld", flip, late, m.drain_at);

  /* Reads decided before the commit through an affected window */
  for (port = 0; port < 2; port++) {
    queue_t *queue = &rp.reads[port];

    for (i = queue->head; i < queue->count; i++) {
      read_t *read = (read_t *)queue->slot[i];

      if (!(read->window & m.affected) || read_state(read) != STATE_CERTAIN) continue;
      if (read->end + DECIDE_SLACK >= m.commit_start) continue;
      if (read->discarded || read->ended || read->finished || first_incomplete(read) >= read->len)
        continue;
      model_error("cycle %lld: commit went live while the read of cycle %lld through an affected "
                  "window still waited for data",
                  flip, read->start);
    }
  }
}

static void commit_counts(void) {
  if (m.counted_tag == m.commit_tag || m.commit_pending || !m.commit_tag) return;
  m.counted_tag = m.commit_tag;
  if (m.commit_refused) {
    m.last_refused = 1;
  } else {
    m.last_refused = 0;
    m.epoch ^= 1;
    m.commits_done = (m.commits_done + 1) & 0xFFFF;
  }
}
