/* Audit log: the records each event writes, matched in order per source */

/* Records reach the log a little after the counters, behind the merge and slow queues */
#define AUDIT_SLACK 64
#define AUDIT_TIMEOUT_SLACK 2000
#define AUDIT_EPOCH_SLOTS 8192

/* Sources whose records keep their order. The first five are per port. */
enum {
  LANE_DECIDE, LANE_HELD, LANE_PARSER, LANE_INTAKE, LANE_TIMEOUT,
  LANE_CONTAIN = 10, LANE_COMMIT, LANE_COUNT
};

static const char *const lane_names[LANE_COUNT] = {
  "decisions of H", "decisions of S", "held requests of H", "held requests of S",
  "malformed completions of H", "malformed completions of S", "completions of H",
  "completions of S", "timeouts of H", "timeouts of S", "containment entries", "commits"
};

typedef struct {
  long long key;
  int choice;
  unsigned alts;
  int optional;
  int commit_tag;
  uint32_t word[5];
  uint32_t mask[5];
  long long lo;
  long long hi;
} audit_entry_t;

typedef struct {
  audit_entry_t *entry;
  int head;
  int count;
  int capacity;
} audit_lane_t;

static struct {
  audit_lane_t lane[LANE_COUNT];
  int epoch_live;
  int epoch_before;
  struct {
    long long seq;
    int epochs;
  } read_epoch[AUDIT_EPOCH_SLOTS];
  tally_t discards[2];
  long long discard_read[2];
  long long dropped_seen;
  long long dropped_used;
  long long last_pop;
  long long matched;
} au;

static void audit_reset(void) {
  int i;

  for (i = 0; i < LANE_COUNT; i++) {
    au.lane[i].head = 0;
    au.lane[i].count = 0;
  }
  for (i = 0; i < 2; i++) {
    tally_reset(&au.discards[i]);
    au.discard_read[i] = 0;
  }
  for (i = 0; i < AUDIT_EPOCH_SLOTS; i++) au.read_epoch[i].seq = 0;
  au.epoch_live = 0;
  au.epoch_before = 0;
  au.dropped_seen = 0;
  au.dropped_used = 0;
  au.last_pop = -NEVER;
}

static int audit_state(const audit_entry_t *entry) {
  unsigned alive;

  if (entry->choice < 0) return entry->optional ? STATE_POSSIBLE : STATE_CERTAIN;
  alive = m.choice[entry->choice].alive;
  if (!(alive & entry->alts)) return STATE_DEAD;
  if (!(alive & ~entry->alts) && !entry->optional) return STATE_CERTAIN;
  return STATE_POSSIBLE;
}

/* A commit record is due once its flip is bounded */
static long long audit_hi(const audit_entry_t *entry) {
  long long flip;

  if (!entry->commit_tag) return entry->hi;
  flip = flip_bound(entry->commit_tag);
  return flip >= HOLD_OPEN ? NEVER : flip + AUDIT_SLACK;
}

static void audit_add(int lane_index, long long key, int choice, int alt, const uint32_t *word,
                      const uint32_t *mask, long long lo, long long hi, int optional) {
  audit_lane_t *lane = &au.lane[lane_index];
  audit_entry_t *entry;
  int position;
  int i;

  /* Alternatives of one decision that write the same record share it */
  for (i = lane->head; choice >= 0 && i < lane->count; i++) {
    entry = &lane->entry[i];
    if (entry->choice != choice || memcmp(entry->word, word, sizeof(entry->word)) ||
        memcmp(entry->mask, mask, sizeof(entry->mask)))
      continue;
    entry->alts |= 1u << alt;
    entry->optional &= optional;
    if (lo < entry->lo) entry->lo = lo;
    if (hi > entry->hi) entry->hi = hi;
    return;
  }

  if (lane->head > 256 && lane->head > lane->count / 2) {
    memmove(lane->entry, lane->entry + lane->head,
            (size_t)(lane->count - lane->head) * sizeof(audit_entry_t));
    lane->count -= lane->head;
    lane->head = 0;
  }
  if (lane->count == lane->capacity) {
    lane->capacity = lane->capacity ? 2 * lane->capacity : 64;
    lane->entry =
        (audit_entry_t *)realloc(lane->entry, (size_t)lane->capacity * sizeof(audit_entry_t));
  }
  position = lane->count;
  while (position > lane->head && lane->entry[position - 1].key > key) position--;
  memmove(lane->entry + position + 1, lane->entry + position,
          (size_t)(lane->count - position) * sizeof(audit_entry_t));
  lane->count++;
  entry = &lane->entry[position];
  memset(entry, 0, sizeof(*entry));
  entry->key = key;
  entry->choice = choice;
  entry->alts = choice >= 0 ? 1u << alt : 0;
  entry->optional = optional;
  memcpy(entry->word, word, sizeof(entry->word));
  memcpy(entry->mask, mask, sizeof(entry->mask));
  entry->lo = lo;
  entry->hi = hi;
}

/* Word 4: reason, error type, port, epoch and posted. An epoch of 2 or more is not known. */
static void audit_fields(uint32_t *word, uint32_t *mask, int reason, int type, int port, int epochs,
                         int posted) {
  int epoch = epochs == 2 ? 1 : 0;

  word[4] = (uint32_t)reason | (uint32_t)type << 4 | (uint32_t)port << 9 | (uint32_t)epoch << 10 |
            (uint32_t)posted << 11;
  mask[4] = epochs == 3 ? ~(1u << 10) : 0xFFFFFFFFu;
  word[4] &= mask[4];
}

static void audit_header(const uint32_t *header, int hdr, uint32_t *word, uint32_t *mask) {
  int i;

  for (i = 0; i < 4; i++) {
    word[i] = i < hdr ? header[i] : 0;
    mask[i] = 0xFFFFFFFFu;
  }
}

/* Epochs (bit 0 for epoch 0, bit 1 for epoch 1) the decision of a request may have sampled, as
 * the sets that decide_all tries */
static int audit_tlp_epochs(const tlp_t *tlp) {
  long long a = tlp->start;
  long long b = tlp->end + DECIDE_SLACK;
  const set_t *held = held_set(tlp);
  int before = 1 << au.epoch_before;
  int live = 1 << au.epoch_live;

  if (held_until(tlp) > b) b = held_until(tlp);
  if (held) return held == &m.live ? live : before;
  if (b < m.flip_lo) return before;
  if (a > m.flip_hi) return live;
  return before | live;
}

static int audit_read_epochs(const read_t *read) {
  int slot = (int)(read->item.seq % AUDIT_EPOCH_SLOTS);

  if (au.read_epoch[slot].seq != read->item.seq) return 3;
  return au.read_epoch[slot].epochs;
}

/* A containing event writes the entry record when containment was not already entered */
static void audit_entry(int port, int type, int choice, int alt, long long lo, long long hi,
                        int certain) {
  uint32_t word[5] = {0, 0, 0, 0, 0};
  uint32_t mask[5] = {0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0};
  int entering = tbool_choices(&m.contained, lo, hi) & 1;

  if (!(((m.contain_mask | (1u << 17)) >> type) & 1) || !entering) return;
  audit_fields(word, mask, 9, type, port, 1, 0);
  audit_add(LANE_CONTAIN, lo, choice, alt, word, mask, lo, hi + AUDIT_SLACK,
            !(certain && !m.contained.after));
}

/* Hooks at the decisions */

static void audit_decision(const tlp_t *tlp, int choice, int alt, long long lo, long long hi) {
  const outcome_t *out = &m.choice[choice].alt[alt];
  uint32_t word[5];
  uint32_t mask[5];
  int epochs;
  int lane;

  if (out->lost) return;
  epochs = audit_tlp_epochs(tlp);
  if (out->kind == OUT_FORWARD && tlp->cls == CLASS_NP) {
    int slot = (int)(tlp->seq % AUDIT_EPOCH_SLOTS);

    au.read_epoch[slot].seq = tlp->seq;
    au.read_epoch[slot].epochs = epochs;
  }
  if (out->reason != REASON_NONE) {
    if (tlp->cls == CLASS_CPL) {
      lane = out->reason == REASON_MALFORMED ? LANE_PARSER : LANE_INTAKE;
      epochs = out->reason == REASON_MALFORMED ? 1 : 3;
    } else {
      lane = tlp->held ? LANE_HELD : LANE_DECIDE;
    }
    audit_header(tlp->header, tlp->hdr, word, mask);
    audit_fields(word, mask, out->reason, out->err_type, tlp->port, epochs,
                 tlp->cls == CLASS_POSTED);
    audit_add(2 * lane + tlp->port, tlp->seq, choice, alt, word, mask, lo, hi + AUDIT_SLACK, 0);
  }
  if (out->contain)
    audit_entry(tlp->port, out->err_type, choice, alt, tlp->start, tlp->end + DECIDE_SLACK,
                alt_state(choice, alt) == STATE_CERTAIN);
}

/* An unexpected or accepted poisoned completion, with the epoch of the piece that holds its tag */
static void audit_completion(const tlp_t *tlp, int type, int choice, int alt, int maybe) {
  int tag = (int)((tlp->header[2] >> 8) & 0xFF);
  const piece_t *piece = tlp->tag_high ? NULL : rp.live[tlp->port][tag];
  uint32_t word[5];
  uint32_t mask[5];
  long long lo = tlp->start + 1;
  long long hi = tlp->end + EVENT_LATENCY;

  audit_header(tlp->header, tlp->hdr, word, mask);
  audit_fields(word, mask, type == ERR_POISONED ? REASON_POISONED : REASON_UNEXPECTED_CPL, type,
               tlp->port, piece ? audit_read_epochs(piece->read) : 3, 0);
  audit_add(2 * LANE_INTAKE + tlp->port, tlp->seq, choice, alt, word, mask, lo, hi + AUDIT_SLACK,
            maybe);
  if (type == ERR_UNEXPECTED_CPL)
    audit_entry(tlp->port, type, choice, alt, tlp->start, tlp->end,
                alt_state(choice, alt) == STATE_CERTAIN);
}

/* The completion's record is not written when a reset of its port lost the completion */
static void audit_completion_lost(int port, long long seq) {
  audit_lane_t *lane = &au.lane[2 * LANE_INTAKE + port];
  int i;

  for (i = lane->head; i < lane->count; i++)
    if (lane->entry[i].key == seq) lane->entry[i].optional = 1;
}

/* Timeouts are walked in issue order, so the key is the issue cycle */
static void audit_timeout(const piece_t *piece, int choice, int alt) {
  uint32_t word[5];
  uint32_t mask[5];

  audit_header(piece->header, 4, word, mask);
  audit_fields(word, mask, 15, ERR_CPL_TIMEOUT, piece->port, audit_read_epochs(piece->read), 0);
  audit_add(2 * LANE_TIMEOUT + piece->port, piece->issued, choice, alt, word, mask,
            piece->deadline_lo, piece->deadline_hi + AUDIT_TIMEOUT_SLACK, 0);
}

/* A timeout that may have come just before containment ended the piece */
static void audit_timeout_maybe(const piece_t *piece) {
  audit_lane_t *lane = &au.lane[2 * LANE_TIMEOUT + piece->port];
  int i;

  audit_timeout(piece, -1, 0);
  for (i = lane->count - 1; i >= lane->head; i--)
    if (lane->entry[i].key == piece->issued && lane->entry[i].choice < 0) {
      lane->entry[i].optional = 1;
      break;
    }
}

/* Containment entered by a read path report (timeout, bridge CA) */
static void audit_report(int port, int type, int choice, int alt, long long lo) {
  if (type == ERR_CPL_TIMEOUT || type == ERR_COMPLETER_ABORT)
    audit_entry(port, type, choice, alt, lo, lo + AUDIT_TIMEOUT_SLACK,
                alt_state(choice, alt) == STATE_CERTAIN);
}

/* A commit that is not refused writes its record when it goes live */
static void audit_commit(long long cycle, int refused) {
  uint32_t word[5] = {0, 0, 0, 0, 0};
  uint32_t mask[5] = {0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0};
  audit_lane_t *lane = &au.lane[LANE_COMMIT];

  au.epoch_before = au.epoch_live;
  if (refused) return;
  au.epoch_live ^= 1;
  audit_fields(word, mask, 0, 0, 0, 1 << au.epoch_live, 0);
  audit_add(LANE_COMMIT, cycle, -1, 0, word, mask, cycle, NEVER, 0);
  lane->entry[lane->count - 1].commit_tag = m.commit_tag;
}

/* RESET_DISCARD and BME_DISCARD events, which the discard records add up to */
static void audit_tally(const tally_t *tally, const event_t *event) {
  int port;

  for (port = 0; port < 2; port++) {
    if (tally != &m.counter[port][CNT_RESET_DISCARD] && tally != &m.counter[port][CNT_BME_DISCARD])
      continue;
    tally_add_if(&au.discards[port], event->choice, event->alt, event->cond_choice,
                 event->cond_alt, event->lo, event->hi == NEVER ? NEVER : event->hi + AUDIT_SLACK,
                 event->amount, event->maybe);
  }
}

/* Checks */

static int audit_matches(const audit_entry_t *entry, const uint32_t *words) {
  int i;

  for (i = 0; i < 5; i++)
    if ((words[i] & entry->mask[i]) != entry->word[i]) return 0;
  return 1;
}

static void audit_print(const char *label, const uint32_t *words) {
  printf("IPN_MODEL:   %s %08x %08x %08x %08x, reason %u type %u port %u epoch %u posted %u\n",
         label, words[0], words[1], words[2], words[3], words[4] & 0xF, (words[4] >> 4) & 0x1F,
         (words[4] >> 9) & 1, (words[4] >> 10) & 1, (words[4] >> 11) & 1);
}

/* Drops the alternatives of a decision that do not write the record seen */
static void audit_settle(const audit_entry_t *entry) {
  int alt;

  if (entry->choice < 0) return;
  for (alt = 0; alt < m.choice[entry->choice].alt_count; alt++)
    if (!((entry->alts >> alt) & 1)) choice_drop(entry->choice, alt);
}

static int audit_discard(long long cycle, const uint32_t *words) {
  int port = (int)((words[4] >> 9) & 1);
  int amount = (int)(words[0] & 0xFF);
  long long lo;
  long long hi;

  if (words[4] != (15u | (uint32_t)port << 9 | 1u << 11) || (words[0] & ~0xFFu) || words[1] ||
      words[2] || words[3] || amount == 0) {
    model_error("audit cycle %lld: discard record with wrong fields", cycle);
    audit_print("seen", words);
    return IPN_MODEL_MISMATCH;
  }
  au.discard_read[port] += amount;
  tally_range(&au.discards[port], cycle, &lo, &hi);
  if (au.discard_read[port] > hi) {
    model_error("audit cycle %lld: discard records of port %s add up to %lld, but at most %lld "
                "writes and rings were discarded",
                cycle, port_names[port], au.discard_read[port], hi);
    return IPN_MODEL_MISMATCH;
  }
  return IPN_MODEL_OK;
}

int ipn_model_audit_record(long long cycle, const uint32_t *words) {
  int best_lane = -1;
  int best_index = 0;
  int best_skips = 0;
  long long budget;
  int lane_index;
  int i;

  advance(cycle);
  if ((words[4] & 0xF) == 15 && !((words[4] >> 4) & 0x1F)) return audit_discard(cycle, words);

  /* The record must be the next one of some source. Records of a source may be missing before
   * it only when the log counted as many drops. */
  for (lane_index = 0; lane_index < LANE_COUNT; lane_index++) {
    audit_lane_t *lane = &au.lane[lane_index];
    int skips = 0;

    for (i = lane->head; i < lane->count; i++) {
      audit_entry_t *entry = &lane->entry[i];
      int state = audit_state(entry);

      if (state == STATE_DEAD) continue;
      if (entry->lo > cycle) break;
      if (audit_matches(entry, words)) {
        if (best_lane < 0 || skips < best_skips) {
          best_lane = lane_index;
          best_index = i;
          best_skips = skips;
        }
        break;
      }
      if (state == STATE_CERTAIN) skips++;
    }
  }
  budget = au.dropped_seen - au.dropped_used;
  if (best_lane < 0 || best_skips > budget) {
    model_error("audit cycle %lld: record matches no expected record%s", cycle,
                best_lane < 0 ? "" : " without more drops than LOG_STATUS counts");
    audit_print("seen", words);
    for (lane_index = 0; lane_index < LANE_COUNT; lane_index++) {
      audit_lane_t *lane = &au.lane[lane_index];

      for (i = lane->head; i < lane->count; i++)
        if (audit_state(&lane->entry[i]) != STATE_DEAD && lane->entry[i].lo <= cycle) {
          printf("IPN_MODEL:   next of %s:\n", lane_names[lane_index]);
          audit_print(audit_state(&lane->entry[i]) == STATE_CERTAIN ? "expected" : "possible",
                      lane->entry[i].word);
          break;
        }
    }
    return IPN_MODEL_MISMATCH;
  }

  /* A full log keeps the oldest records, so a record offered after one that was dropped is
   * stored only when a pop came in between */
  {
    audit_lane_t *lane = &au.lane[best_lane];
    audit_entry_t *entry = &lane->entry[best_index];

    for (i = lane->head; i < best_index; i++) {
      audit_entry_t *skipped = &lane->entry[i];

      if (audit_state(skipped) != STATE_CERTAIN) continue;
      au.dropped_used++;
      if (entry->lo > skipped->hi && au.last_pop < skipped->lo)
        model_error("audit cycle %lld: record of %s stored after an earlier one was dropped, with "
                    "no pop in between",
                    cycle, lane_names[best_lane]);
    }
    audit_settle(entry);
    lane->head = best_index + 1;
  }
  au.last_pop = cycle;
  au.matched++;
  return IPN_MODEL_OK;
}

/* LOG_STATUS read: the drop count, and with an empty log every record that is surely written must
 * have been read or dropped */
static void audit_status_read(long long cycle, uint32_t value) {
  int held = (int)(value & 0x1FF);
  long long dropped = (long long)(value >> 16);
  long long future = 0;
  long long possible_past = 0;
  long long lo;
  long long hi;
  int lane_index;
  int port;
  int i;

  if (dropped < au.dropped_seen) {
    model_error("audit cycle %lld: LOG_STATUS counts %lld drops, %lld before", cycle, dropped,
                au.dropped_seen);
    return;
  }
  if (dropped < 0xFFFF) au.dropped_seen = dropped;
  if (held) return;

  /* Records surely written take the drops first, records that may have been written the rest */
  for (lane_index = 0; lane_index < LANE_COUNT; lane_index++) {
    audit_lane_t *lane = &au.lane[lane_index];
    int kept = lane->head;

    for (i = lane->head; i < lane->count; i++) {
      audit_entry_t *entry = &lane->entry[i];
      int state = audit_state(entry);

      if (state == STATE_DEAD) continue;
      if (audit_hi(entry) >= cycle) {
        if (entry->lo < cycle) future++;
        lane->entry[kept++] = *entry;
        continue;
      }
      if (state == STATE_POSSIBLE) {
        possible_past++;
        continue;
      }
      if (au.dropped_used < au.dropped_seen) {
        au.dropped_used++;
        continue;
      }
      model_error("audit cycle %lld: the log is empty, but a record of %s from cycles %lld to "
                  "%lld was neither read nor dropped",
                  cycle, lane_names[lane_index], entry->lo, audit_hi(entry));
      audit_print("expected", entry->word);
    }
    lane->count = kept;
  }
  while (au.dropped_used < au.dropped_seen && possible_past > 0) {
    au.dropped_used++;
    possible_past--;
  }
  if (dropped < 0xFFFF && au.dropped_seen > au.dropped_used + future)
    model_error("audit cycle %lld: LOG_STATUS counts %lld drops, but at most %lld records can have "
                "been dropped",
                cycle, au.dropped_seen, au.dropped_used + future);
  for (port = 0; port < 2; port++) {
    tally_range(&au.discards[port], cycle, &lo, &hi);
    if (au.discard_read[port] < lo && au.dropped_used >= au.dropped_seen)
      model_error("audit cycle %lld: discard records of port %s add up to %lld, but %lld writes "
                  "and rings were discarded",
                  cycle, port_names[port], au.discard_read[port], lo);
  }
}

static void audit_final(void) {
  printf("IPN_MODEL: audit records matched %lld, taken as dropped %lld\n", au.matched,
         au.dropped_used);
}
