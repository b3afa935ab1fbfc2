/* Forwarded reads, their pieces and tags. Compiled as part of ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Read path */

#define TAGS 256
#define LIVE_PIECES 128
#define TIMEOUT_SLACK 600
#define TIMEOUT_EARLY 8

/* Cycles after the end of a read in which pieces already on their way may still be issued */
#define END_SLACK 32

/* A piece is issued when the egress takes it, which can be this many cycles before its MRd
 * starts on TX, so its timer may have started that much earlier */
#define ISSUE_EARLY 64

/* Longest wait of a piece taken by the egress before its requester's port reset */
#define DISCARD_SLACK 400
#define READ_TAG_BASE 0x40000000

/* End of an event window that only an observation closes. NEVER would make the window end when
 * the event's choice is settled. */
#define OPEN_END (NEVER / 2)

typedef struct read_s read_t;

typedef struct {
  read_t *read;
  int port;
  int tag;
  int first_dw;
  int ndw;
  int next;
  uint64_t addr;
  uint32_t header[4];
  long long issued;
  long long deadline_lo;
  long long deadline_hi;
  int orphan;
  int tie_choice;
  long long track_id;
} piece_t;

static void audit_timeout(const piece_t *piece, int choice, int alt);
static void audit_timeout_maybe(const piece_t *piece);

struct read_s {
  item_t item;
  int id;
  int ingress;
  int egress;
  long long start;
  long long end;
  uint64_t addr;
  uint64_t xaddr;
  int len;
  int first_be;
  int last_be;
  int tc;
  int attr;
  int rid;
  int tag;
  int tag_high;
  uint32_t *data;
  unsigned char *have;
  unsigned char *poison;
  long long *arrival;
  long long *ready;
  int issued;
  int returned;
  unsigned mrrs_mask;
  int discarded;
  long long discarded_at;
  int finished;
  long long finished_at;
  int window;

  /* Certain end: status, the DWs that may still be returned before it, and the earliest and
   * latest cycle of the end */
  int ended;
  int end_status;
  int end_bridge;
  int fail_lo;
  int fail_hi;
  long long end_at;
  long long end_late;
  int end_dw;

  /* Uncertain ends */
  int tie_choice;
  int tie_lo;
  int tie_hi;
  long long bme_fall;
  int bme_lo;
  int loose;
  int held;
  int hold_tag;
  int late_timeout;
  int end_contained;
};

/* Error requests of the read path, matched in any order against the port's requests */
typedef struct {
  int port;
  int type;
  uint32_t header[4];
  int header_known;
  uint32_t key;
  int choice;
  int alt;
  int optional;
  int done;
  long long lo;
  read_t *read;
} floating_error_t;

static struct {
  queue_t reads[2];
  piece_t *live[2][TAGS];
  long long quarantine[2][TAGS];
  int live_count[2];
  int live_peak[2];
  long long reset_began[2];
  int fresh_piece[2];
  long long next_deadline;
  floating_error_t **errors;
  int error_count;
  int error_capacity;
  int next_id;
  long long pieces_issued[2];
  long long returned_bytes[2];
  long long outcomes[4];
  struct {
    int port;
    long long end;
    long long seq;
    read_t *read;
    int error_index;
  } recent_cpl[64];
  int recent_cpl_head;
} rp;

static int read_model(void) {
  return m.model_read && m.read_path_en;
}

static int mrrs_bytes(int code) {
  return 128 << (code > 5 ? 5 : code);
}

static int first_offset(int first_be) {
  int offset = 0;

  if (!first_be) return 0;
  while (!(first_be & (1 << offset))) offset++;
  return offset;
}

/* Bytes of DWs [from, len) of a request, as Byte Count counts them */
static int bytes_from(const read_t *read, int from) {
  int last_trailing = 0;

  if (from == 0) return memory_byte_count(read->len, read->first_be, read->last_be);
  if (read->len == 1) return 0;
  while (last_trailing < 4 && !(read->last_be & (8 >> last_trailing))) last_trailing++;
  return (read->len - from) * 4 - last_trailing;
}

static int read_lower_address(const read_t *read, int dw) {
  uint64_t byte = read->addr + 4ull * (uint64_t)dw + (dw == 0 ? first_offset(read->first_be) : 0);

  return (int)(byte & 0x7F);
}

static int read_state(const read_t *read) {
  return alt_state(read->item.choice, read->item.alt);
}

static int read_tag_of(const read_t *read) {
  return READ_TAG_BASE + read->id;
}

static floating_error_t *float_error(int port, int type, const uint32_t *header, int choice, int alt,
                                     long long lo) {
  floating_error_t *error = (floating_error_t *)calloc(1, sizeof(*error));

  if (rp.error_count == rp.error_capacity) {
    rp.error_capacity = rp.error_capacity ? 2 * rp.error_capacity : 64;
    rp.errors = (floating_error_t **)realloc(rp.errors,
                                             (size_t)rp.error_capacity * sizeof(*rp.errors));
  }
  error->port = port;
  error->type = type;
  if (header) {
    memcpy(error->header, header, sizeof(error->header));
    error->header_known = 1;
  }
  error->choice = choice;
  error->alt = alt;
  error->lo = lo;
  error->optional = pending_errors(port) >= ERR_QUEUE_DEPTH - 2;
  rp.errors[rp.error_count++] = error;
  tally_add(&m.irq[IRQ_ERR_HOST + port], choice, alt, lo, NEVER, 1, 1, 0);
  audit_report(port, type, choice, alt, lo);
  if (((m.contain_mask | (1u << 17)) >> type) & 1)
    contain_enter(alt_state(choice, alt) == STATE_CERTAIN, lo, type);
  return error;
}

static void count_event(int port, int counter, int choice, int alt, long long lo, long long hi,
                        int maybe, int tag) {
  tally_add(&m.counter[port][counter], choice, alt, lo, hi, 1, maybe, tag);
}

static void free_read(read_t *read) {
  free(read->data);
  free(read->have);
  free(read->poison);
  free(read->arrival);
  free(read->ready);
  free(read);
}

static void read_reset_all(void) {
  int port;
  int i;

  for (port = 0; port < 2; port++) {
    queue_t *queue = &rp.reads[port];

    for (i = 0; i < queue->count; i++) free_read((read_t *)queue->slot[i]);
    queue->head = 0;
    queue->count = 0;
    for (i = 0; i < TAGS; i++) {
      free(rp.live[port][i]);
      rp.live[port][i] = NULL;
      rp.quarantine[port][i] = -NEVER;
    }
    rp.live_count[port] = 0;
  }
  for (i = 0; i < rp.error_count; i++) free(rp.errors[i]);
  rp.error_count = 0;
  rp.next_deadline = NEVER;
  rp.recent_cpl_head = 0;
  memset(rp.recent_cpl, 0, sizeof(rp.recent_cpl));
}

/* ------------------------------------------------------------------------------------ */
/* Forwarded reads */

static void expect_read(tlp_t *tlp, int choice, int alt, const outcome_t *out) {
  read_t *read = (read_t *)calloc(1, sizeof(*read));
  const port_cfg_t *cfgs[4];
  int count;
  int i;

  read->item.seq = tlp->seq;
  read->item.choice = choice;
  read->item.alt = alt;
  read->id = ++rp.next_id;
  read->ingress = tlp->port;
  read->egress = out->egress;
  read->start = tlp->start;
  read->end = tlp->end;
  read->addr = tlp->addr;
  read->xaddr = out->xaddr;
  read->len = tlp->len;
  read->first_be = tlp->first_be;
  read->last_be = tlp->last_be;
  read->tc = tlp->tc;
  read->attr = tlp->attr;
  read->rid = tlp->rid;
  read->tag = tlp->tag;
  read->tag_high = tlp->tag_high;
  read->data = (uint32_t *)calloc((size_t)read->len, sizeof(uint32_t));
  read->have = (unsigned char *)calloc((size_t)read->len, 1);
  read->poison = (unsigned char *)calloc((size_t)read->len, 1);
  read->arrival = (long long *)calloc((size_t)read->len, sizeof(long long));
  read->ready = (long long *)calloc((size_t)read->len, sizeof(long long));
  read->tie_choice = -1;
  read->held = tlp->held;
  read->hold_tag = tlp->hold_tag;
  read->bme_fall = NEVER;
  read->window = window_bit(tlp->port, tlp->bar_hit);
  count = cfg_choices(read->egress, tlp->start, m.now, cfgs, 4);
  for (i = 0; i < count; i++) read->mrrs_mask |= 1u << cfgs[i]->mrrs;
  read->mrrs_mask |= 1u << cfg_now(read->egress)->mrrs;

  /* A reset that has started discards or ends the read at once */
  if (m.reset_last[read->ingress] >= tlp->start) {
    read->discarded = 1;
    read->discarded_at = m.now;
  } else if (m.reset_last[read->egress] >= tlp->start &&
             rp.reset_began[read->egress] > tlp->start) {
    /* Forwarded with a reset of the egress port in its decision window: decided before the
     * reset, which ends it with CA, or after it, as an ordinary read */
    read->loose = 1;
  } else if (m.contained.after) {
    /* Forwarded just before containment, which ends it */
    read->ended = 1;
    read->end_status = CPL_CA;
    read->end_bridge = 1;
    read->end_at = m.now;
    read->end_late = m.now + CONTAIN_SLACK;
  }
  if (!cfg_now(read->egress)->bme) {
    read->bme_fall = m.now;
    read->bme_lo = 0;
  }
  queue_insert(&rp.reads[read->ingress], &read->item);
  if (read->ended && !read->discarded)
    count_event(read->ingress, CNT_CA, choice, alt, tlp->end, OPEN_END, 0, read_tag_of(read));
}

/* The first DW of the first piece that has not received all its data */
static int first_incomplete(const read_t *read) {
  int dw = 0;

  while (dw < read->len && read->have[dw]) dw++;
  return dw;
}

/* Where a read that ends now stops: data may still be returned from lo (the first piece not
 * complete) up to hi (the data that has arrived in order) */
static void failing_point(const read_t *read, int *lo, int *hi) {
  int port = read->egress;
  int tag;

  *lo = read->issued;
  for (tag = 0; tag < TAGS; tag++) {
    const piece_t *piece = rp.live[port][tag];

    if (piece && piece->read == read && piece->first_dw < *lo) *lo = piece->first_dw;
  }
  *hi = first_incomplete(read);
  if (*hi < *lo) *lo = *hi;
}

/* Pieces of the read from DW from on become orphans */
static void orphan_pieces(read_t *read, int from) {
  int port = read->egress;
  int tag;

  for (tag = 0; tag < TAGS; tag++)
    if (rp.live[port][tag] && rp.live[port][tag]->read == read &&
        rp.live[port][tag]->first_dw >= from)
      rp.live[port][tag]->orphan = 1;
}

static void note_drain(const read_t *read, long long at);

/* Ends a read early, somewhere from cycle at to cycle late. Only the data that has arrived in
 * order by now may be returned, and every piece still waiting becomes an orphan. A bridge CA
 * counts on the requester's port once the completion shows. */
static void end_read(read_t *read, int status, int bridge, int fail_lo, int fail_hi, long long at,
                     long long late) {
  int lo;
  int hi;

  if (read->ended || read->finished || read->discarded) return;
  if (read_state(read) == STATE_DEAD) return;
  if (first_incomplete(read) >= read->len && read->issued >= read->len) return;
  read->end_dw = fail_lo;
  failing_point(read, &lo, &hi);
  if (hi < fail_hi) fail_hi = hi;
  if (lo < fail_lo) fail_lo = lo;
  if (fail_lo > fail_hi) fail_lo = fail_hi;
  read->ended = 1;
  read->end_status = status;
  read->end_bridge = bridge;
  read->fail_lo = fail_lo;
  read->fail_hi = fail_hi;
  read->end_at = at;
  read->end_late = late > at ? late : at;
  note_drain(read, at);
  orphan_pieces(read, 0);
  if (bridge)
    count_event(read->ingress, CNT_CA, read->item.choice, read->item.alt, at, OPEN_END, 0,
                read_tag_of(read));
  if (m.trace)
    printf("IPN_MODEL TRACE: read %d from %s ends with status %d at DWs %d-%d in cycle %lld\n",
           read->id, port_names[read->ingress], status, fail_lo, fail_hi, at);
}

static void quarantine_tag(int port, int tag, long long from) {
  uint32_t period = m.cpl_timeout;
  uint32_t divider = m.tick_div ? m.tick_div : 1;
  long long until = from + (long long)(period - 1) * divider - TIMEOUT_EARLY;

  if (until > rp.quarantine[port][tag]) rp.quarantine[port][tag] = until;
}

static void detach_piece(piece_t *piece) {
  rp.live[piece->port][piece->tag] = NULL;
  rp.live_count[piece->port]--;
}

static void drop_piece(piece_t *piece) {
  detach_piece(piece);
  free(piece);
}

static void update_next_deadline(void) {
  int port;
  int tag;

  rp.next_deadline = NEVER;
  for (port = 0; port < 2; port++)
    for (tag = 0; tag < TAGS; tag++) {
      piece_t *piece = rp.live[port][tag];

      if (piece && piece->deadline_hi < rp.next_deadline) rp.next_deadline = piece->deadline_hi;
    }
}

/* A piece timed out: counted and reported on its port, and its read ends with CA. With a choice,
 * the timeout is one alternative of a completion that came inside the timeout window. */
static void timeout_piece(piece_t *piece, int choice, int alt) {
  read_t *read = piece->read;
  int port = piece->port;

  count_event(port, CNT_CPL_TIMEOUT, choice, alt, piece->deadline_lo,
              piece->deadline_hi + EVENT_LATENCY, 0, 0);
  float_error(port, ERR_CPL_TIMEOUT, piece->header, choice, alt, piece->deadline_lo);
  audit_timeout(piece, choice, alt);
  if (m.trace)
    printf("IPN_MODEL TRACE: piece tag %d on %s of read %d times out%s\n", piece->tag,
           port_names[port], read->id, choice >= 0 ? " (one alternative)" : "");
  if (read->discarded || read->finished) return;

  /* An earlier piece whose timeout window opened before the completer's status came may have
   * ended the read first */
  if (read->ended && !read->end_bridge && piece->first_dw < read->end_dw &&
      piece->deadline_lo <= read->end_late)
    read->late_timeout = 1;
  if (piece->orphan || read->ended) return;
  if (choice < 0) {
    end_read(read, CPL_CA, 1, piece->first_dw, piece->first_dw + piece->next, piece->deadline_lo,
             m.now < piece->deadline_hi ? m.now : piece->deadline_hi);
  } else if (read->tie_choice < 0 && !read->ended) {
    read->tie_choice = choice;
    read->tie_lo = piece->first_dw;
    read->tie_hi = piece->first_dw + piece->next;
  }
}

static void read_timeouts(void) {
  int port;
  int tag;

  if (!read_model() || m.now <= rp.next_deadline) return;
  for (port = 0; port < 2; port++)
    for (tag = 0; tag < TAGS; tag++) {
      piece_t *piece = rp.live[port][tag];

      if (!piece || piece->deadline_hi >= m.now) continue;

      /* A timeout that enters containment ends every live piece, so this one leaves the
       * table first */
      detach_piece(piece);
      if (piece->tie_choice >= 0) {
        /* Still incomplete where the completion was taken, so it times out either way */
        if (alt_state(piece->tie_choice, 0) != STATE_DEAD) timeout_piece(piece, piece->tie_choice, 0);
        if (!piece->orphan)
          end_read(piece->read, CPL_CA, 1, piece->first_dw, piece->first_dw + piece->next,
                   piece->deadline_lo, piece->deadline_hi);
      } else {
        timeout_piece(piece, -1, 0);
      }
      quarantine_tag(port, tag, piece->deadline_hi);
      free(piece);
    }
  update_next_deadline();
}

/* A piece whose timeout window has opened may be timed out by the bridge at any time. When a
 * report or an outcome shows it, the piece is timed out now. read or header select the pieces. */
static int early_timeouts(int port, const read_t *read, const uint32_t *header) {
  int tag;
  int found = 0;

  for (tag = 0; tag < TAGS; tag++) {
    piece_t *piece = rp.live[port][tag];

    if (!piece || piece->tie_choice >= 0 || m.now < piece->deadline_lo) continue;
    if (read && piece->read != read) continue;
    if (header && memcmp(piece->header, header, 4 * sizeof(uint32_t))) continue;
    detach_piece(piece);
    timeout_piece(piece, -1, 0);
    quarantine_tag(port, tag, m.now);
    free(piece);
    found = 1;
  }
  if (found) update_next_deadline();
  return found;
}

/* Containment, a reset of the issuing port: every live piece ends and its tag is quarantined */
static void end_live_pieces(int port, long long at) {
  int tag;

  for (tag = 0; tag < TAGS; tag++) {
    piece_t *piece = rp.live[port][tag];

    if (!piece) continue;
    quarantine_tag(port, tag, at);
    drop_piece(piece);
  }
}

/* Containment lands up to CONTAIN_SLACK cycles after its cause, so a piece whose timeout window
 * has opened by then may time out first. Its count, report and record are then optional. */
static void contain_race_timeouts(int port, long long at) {
  int tag;

  for (tag = 0; tag < TAGS; tag++) {
    piece_t *piece = rp.live[port][tag];

    if (!piece || piece->tie_choice >= 0 || piece->deadline_lo > at + CONTAIN_SLACK) continue;
    count_event(port, CNT_CPL_TIMEOUT, -1, 0, piece->deadline_lo,
                at + CONTAIN_SLACK + EVENT_LATENCY, 1, 0);
    float_error(port, ERR_CPL_TIMEOUT, piece->header, -1, 0, piece->deadline_lo)->optional = 1;
    audit_timeout_maybe(piece);
  }
}

static void read_contain(long long at) {
  int port;
  int i;

  if (!read_model()) return;
  for (port = 0; port < 2; port++) {
    queue_t *queue = &rp.reads[port];

    for (i = queue->head; i < queue->count; i++) {
      read_t *read = (read_t *)queue->slot[i];
      int lo;
      int hi;

      if (read->finished || read->discarded) continue;
      failing_point(read, &lo, &hi);
      end_read(read, CPL_CA, 1, lo, hi, at, (at > m.now ? at : m.now) + CONTAIN_SLACK);
      read->end_contained = read->ended;
    }
  }
  for (port = 0; port < 2; port++) {
    contain_race_timeouts(port, at);
    end_live_pieces(port, at);
  }
  tags_flush(at);
  update_next_deadline();
}

/* Containment that may or may not have been entered: the open reads may end either way */
static void read_loosen(void) {
  int port;
  int i;

  if (!read_model()) return;
  for (port = 0; port < 2; port++)
    for (i = rp.reads[port].head; i < rp.reads[port].count; i++)
      ((read_t *)rp.reads[port].slot[i])->loose = 1;
}

static void read_port_reset(int port, long long cycle) {
  queue_t *queue;
  int maybe;
  int i;

  if (!read_model()) return;
  rp.reset_began[port] = cycle;
  rp.fresh_piece[1 - port] = 0;

  /* The port's own reads: discarded, their pieces on the other port become orphans */
  queue = &rp.reads[port];
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];

    if (read->finished || read->discarded) continue;
    read->discarded = 1;
    read->discarded_at = cycle;
    orphan_pieces(read, 0);
    note_drain(read, cycle);

    /* A CA already decided for it may have been counted */
    if (tally_remove_tag(&m.counter[port][CNT_CA], read_tag_of(read), &maybe))
      count_event(port, CNT_CA, -1, 0, read->start, cycle + EVENT_LATENCY, 1, 0);
  }

  /* Reads toward the port end with CA, and the pieces issued on it end */
  queue = &rp.reads[1 - port];
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];
    int lo;
    int hi;

    if (read->finished || read->discarded) continue;

    /* Its decision may come after a short reset, or after the reset when it waited in the commit
     * hold, and then it is an ordinary read */
    if (read->issued == 0 &&
        (read->end + LOST_WINDOW >= cycle || (read->held && drain_bound(read->hold_tag) >= cycle))) {
      read->loose = 1;
      continue;
    }
    failing_point(read, &lo, &hi);
    end_read(read, CPL_CA, 1, lo, hi, cycle, cycle);
  }
  end_live_pieces(port, cycle);

  /* Read-path error requests still queued for the port are discarded with the queue */
  for (i = 0; i < rp.error_count; i++)
    if (rp.errors[i]->port == port && !rp.errors[i]->done) rp.errors[i]->optional = 1;

  /* A completion whose end beat came just before the reset may have been lost uncounted */
  for (i = 0; i < 64; i++) {
    if (rp.recent_cpl[i].port != port || rp.recent_cpl[i].end < cycle - LOST_WINDOW) continue;
    if (rp.recent_cpl[i].end >= cycle || !rp.recent_cpl[i].seq) continue;
    if (rp.recent_cpl[i].read) rp.recent_cpl[i].read->loose = 1;
    if (tally_remove_tag(&m.counter[port][CNT_RX_TLP], (int)rp.recent_cpl[i].seq, &maybe))
      count_event(port, CNT_RX_TLP, -1, 0, rp.recent_cpl[i].end - LONGEST_TLP,
                  rp.recent_cpl[i].end + EVENT_LATENCY, 1, 0);

    /* Nor is it then reported or logged, unexpected or poisoned */
    tally_maybe_tag(&m.counter[port][CNT_UNEXPECTED_CPL], (int)rp.recent_cpl[i].seq);
    tally_maybe_tag(&m.counter[port][CNT_POISONED], (int)rp.recent_cpl[i].seq);
    tally_maybe_tag(&m.irq[IRQ_ERR_HOST + port], (int)rp.recent_cpl[i].seq);
    audit_completion_lost(port, rp.recent_cpl[i].seq);
    rp.recent_cpl[i].seq = 0;
  }
  update_next_deadline();
}

/* Bus Master Enable or MRRS of a port changed */
static void read_cfg_change(int port, const port_cfg_t *before, const port_cfg_t *after,
                            long long cycle) {
  queue_t *queue = &rp.reads[1 - port];
  int i;

  if (!read_model()) return;
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];

    if (read->finished || read->discarded) continue;
    read->mrrs_mask |= 1u << after->mrrs;
    if (before->bme && !after->bme && read->issued < read->len && !read->ended &&
        read->bme_fall == NEVER) {
      int lo;
      int hi;

      /* The read ends when its next piece is due, and the data of earlier pieces that comes
       * after that is not returned, so the CA may start at the first piece still waiting */
      failing_point(read, &lo, &hi);
      read->bme_fall = cycle;
      read->bme_lo = lo;
    }
  }
}

/* ------------------------------------------------------------------------------------ */
/* Pieces issued on a port */

static int expected_piece(const read_t *read, int len, int rid, int tag, uint32_t *dw) {
  uint64_t addr = read->xaddr + 4ull * (uint64_t)read->issued;
  int first_dw = read->issued;
  int last_dw = read->issued + len - 1;
  int first_be;
  int last_be;
  int hdr = addr >> 32 ? 4 : 3;

  if (first_dw == 0) first_be = read->first_be;
  else if (first_dw == read->len - 1) first_be = read->last_be;
  else first_be = 0xF;
  if (len == 1) last_be = 0;
  else if (last_dw == read->len - 1) last_be = read->last_be;
  else last_be = 0xF;

  dw[0] = ((uint32_t)(hdr == 4 ? 1 : 0) << 29) | ((uint32_t)read->tc << 20) |
          ((uint32_t)(read->attr & 4) << 16) | ((uint32_t)(read->attr & 3) << 12) |
          (uint32_t)(len & 0x3FF);
  dw[1] = ((uint32_t)rid << 16) | ((uint32_t)tag << 8) | ((uint32_t)last_be << 4) |
          (uint32_t)first_be;
  dw[3] = 0;
  if (hdr == 4) {
    dw[2] = (uint32_t)(addr >> 32);
    dw[3] = (uint32_t)addr;
  } else {
    dw[2] = (uint32_t)addr;
  }
  return hdr;
}

/* Lengths the piece may have under the MRRS values it may have sampled, as a mask over DWs */
static int piece_fits(const read_t *read, int len) {
  uint64_t addr = read->xaddr + 4ull * (uint64_t)read->issued;
  int left = read->len - read->issued;
  int code;

  for (code = 0; code < 8; code++) {
    int bytes = mrrs_bytes(code);
    int room = (int)(((uint64_t)bytes - addr % (uint64_t)bytes) / 4);

    if (!((read->mrrs_mask >> code) & 1)) continue;
    if (len == (left < room ? left : room)) return 1;
  }
  return 0;
}

static int piece_matches(const read_t *read, int port, long long start, const uint32_t *dws,
                         int ndw, uint32_t *expected) {
  const port_cfg_t *cfgs[4];
  int count = cfg_choices(port, start, start, cfgs, 4);
  int len = (int)(dws[0] & 0x3FF);
  int tag = (int)((dws[1] >> 8) & 0xFF);
  int i;

  if (len == 0) len = 1024;
  if (!piece_fits(read, len)) len = -1;
  for (i = 0; i < count; i++) {
    int hdr = expected_piece(read, len < 0 ? 1 : len, requester_id(cfgs[i]), tag, expected);

    if (len > 0 && ndw == hdr && !memcmp(expected, dws, (size_t)hdr * sizeof(uint32_t))) return 1;
  }
  return 0;
}

/* A forwarded read must not pass posted writes of its ingress port that arrived before it */
static int read_stamp_ok(int port, int ingress, long long before, long long cycle, const char *what) {
  queue_t *queue = &m.posted[port];
  int i;
  int status = 1;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || record->ingress != ingress || record->start >= before) continue;
    if (alt_state(record->item.choice, record->item.alt) == STATE_DEAD) continue;
    if (skip_posted(record, 1)) {
      skip_posted(record, 0);
      continue;
    }
    model_error("port %s cycle %lld: %s passed a write that started in cycle %lld (before cycle "
                "%lld)",
                port_names[port], cycle, what, record->start, before);
    printf("  write address 0x%llx, %d of %d DWs sent\n", (unsigned long long)record->addr,
           record->sent, record->len);
    status = 0;
  }
  return status;
}

/* Pieces are issued in request order, so once a later read has a piece out, an earlier read
 * that ended issues nothing more */
static int later_issued(const queue_t *queue, int index) {
  int i;

  for (i = index + 1; i < queue->count; i++)
    if (((const read_t *)queue->slot[i])->issued > 0) return 1;
  return 0;
}

/* A piece the egress took before the requester's reset still leaves, after the TLPs ahead of
 * it in the builder and as TX ready allows. Pieces leave in the order they were taken, so none
 * can follow a piece of a read that arrived after the reset. */
static int discarded_piece_may_leave(const read_t *read, int port, long long start) {
  return !rp.fresh_piece[port] && start <= read->discarded_at + DISCARD_SLACK;
}

static int tx_read_piece(int port, long long start, long long end, const uint32_t *dws, int ndw) {
  queue_t *queue = &rp.reads[1 - port];
  uint32_t expected[4];
  int have_expected = 0;
  read_t *found = NULL;
  int i;
  int tag = (int)((dws[1] >> 8) & 0xFF);
  int len = (int)(dws[0] & 0x3FF);
  int status = IPN_MODEL_OK;
  piece_t *piece;
  const port_cfg_t *cfgs[4];
  int cfg_count;
  int bme = 0;
  read_t *late = NULL;
  long long track_id;

  if (len == 0) len = 1024;

  /* Every MRd counts toward the cap from its start beat. A piece that leaves while containment
   * may be in force may be flushed at once, so it is not known to be live. */
  track_id = tracker_piece(&trackers[port], tag, start, start - ISSUE_EARLY - TIMEOUT_EARLY,
                           (tbool_choices(&m.contained, start, start) & 2) != 0);
  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];
    int state = read_state(read);
    uint32_t candidate[4];

    if (state == STATE_DEAD || read->finished || read->issued >= read->len) continue;
    if (read->discarded && !discarded_piece_may_leave(read, port, start)) {
      if (!late && piece_matches(read, port, start, dws, ndw, candidate)) late = read;
      continue;
    }
    if (read->ended && (start > read->end_at + DISCARD_SLACK ||
                        (start > read->end_at + END_SLACK && later_issued(queue, i))))
      continue;
    if (piece_matches(read, port, start, dws, ndw, candidate)) {
      found = read;
      break;
    }
    if (!have_expected) {
      memcpy(expected, candidate, sizeof(expected));
      have_expected = 1;
    }

    /* A read that may not have been forwarded, or that may have ended, can be passed */
    if (state == STATE_POSSIBLE || read->bme_fall != NEVER || read->ended || read->discarded ||
        read->loose)
      continue;
    break;
  }
  if (!found && late) {
    /* Kept as an orphan, so that its completions do not repeat the report */
    model_error("port %s cycle %lld: MRd is a piece of the read of cycle %lld, which the reset of "
                "its port discarded in cycle %lld",
                port_names[port], end, late->start, late->discarded_at);
    found = late;
    status = IPN_MODEL_MISMATCH;
  }
  if (!found) {
    model_error("port %s cycle %lld: MRd does not match the next piece of any forwarded read",
                port_names[port], end);
    if (have_expected) print_header("expected", expected, (expected[0] >> 29) & 1 ? 4 : 3, 0);
    else printf("  expected: no read piece on this port\n");
    print_header("seen", dws, ndw, 0);
    return IPN_MODEL_MISMATCH;
  }

  /* Reads it passed were not forwarded */
  for (i = queue->head; i < queue->count && queue->slot[i] != &found->item; i++) {
    read_t *earlier = (read_t *)queue->slot[i];

    /* A read discarded or ended by a reset was decided all the same, and so may be one decided
     * just before a reset of Y, which ends it before its first piece */
    if (read_state(earlier) == STATE_POSSIBLE && earlier->issued == 0 && !earlier->discarded &&
        !earlier->ended && !earlier->loose && earlier->item.choice != found->item.choice)
      choice_drop(earlier->item.choice, earlier->item.alt);
  }
  choice_keep(found->item.choice, found->item.alt);

  cfg_count = cfg_choices(port, start, start, cfgs, 4);
  for (i = 0; i < cfg_count; i++) bme |= cfgs[i]->bme;
  if (!bme) {
    model_error("port %s cycle %lld: read piece issued while Bus Master Enable is clear",
                port_names[port], end);
    status = IPN_MODEL_MISMATCH;
  }
  if (found->bme_fall != NEVER && bme && start > found->bme_fall + CFG_WINDOW) found->bme_fall = NEVER;
  if (rp.live[port][tag]) {
    model_error("port %s cycle %lld: read piece reuses tag %d, which a live piece holds",
                port_names[port], end, tag);
    status = IPN_MODEL_MISMATCH;
  } else if (rp.quarantine[port][tag] > start) {
    model_error("port %s cycle %lld: read piece reuses tag %d during its quarantine (until about "
                "cycle %lld)",
                port_names[port], end, tag, rp.quarantine[port][tag]);
    status = IPN_MODEL_MISMATCH;
  }
  if (rp.live_count[port] >= LIVE_PIECES) {
    model_error("port %s cycle %lld: more than %d read pieces live", port_names[port], end,
                LIVE_PIECES);
    status = IPN_MODEL_MISMATCH;
  }
  if (!read_stamp_ok(port, found->ingress, found->start, end, "read piece"))
    status = IPN_MODEL_MISMATCH;

  piece = (piece_t *)calloc(1, sizeof(*piece));
  piece->read = found;
  piece->port = port;
  piece->tag = tag;
  piece->first_dw = found->issued;
  piece->ndw = len;
  piece->addr = found->xaddr + 4ull * (uint64_t)found->issued;
  memcpy(piece->header, dws, (size_t)(ndw < 4 ? ndw : 4) * sizeof(uint32_t));
  if (ndw < 4) piece->header[3] = 0;
  piece->issued = end;
  piece->tie_choice = -1;
  piece->track_id = track_id;
  {
    uint32_t divider = m.tick_div ? m.tick_div : 1;

    piece->deadline_lo = start - ISSUE_EARLY + (long long)(m.cpl_timeout - 1) * divider - TIMEOUT_EARLY;
    piece->deadline_hi = end + (long long)m.cpl_timeout * divider + TIMEOUT_SLACK;
  }
  piece->orphan = found->ended || found->discarded;
  if (piece->deadline_hi < rp.next_deadline) rp.next_deadline = piece->deadline_hi;

  /* Issued as containment began: containment ends it with the others */
  if (found->end_contained && start >= found->end_at && !rp.live[port][tag]) {
    tracker_retire(&trackers[port], track_id, start);
    quarantine_tag(port, tag, start);
    free(piece);
    piece = NULL;
  } else if (!rp.live[port][tag]) {
    rp.live[port][tag] = piece;
    rp.live_count[port]++;
    if (rp.live_count[port] > rp.live_peak[port]) rp.live_peak[port] = rp.live_count[port];
  } else if (piece) {
    free(piece);
  }
  found->issued += len;
  rp.pieces_issued[port]++;
  if (!found->discarded && found->start > rp.reset_began[found->ingress]) rp.fresh_piece[port] = 1;
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s cycle %lld: read %d of cycle %lld issues DWs %d-%d tag %d\n",
           port_names[port], end, found->id, found->start, found->issued - len, found->issued, tag);
  return status;
}
