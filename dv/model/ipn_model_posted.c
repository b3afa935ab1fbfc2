/* Posted writes and local completions expected on TX. Compiled as part of
 * ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Transmitted posted writes and local completions */

/* Builds piece number of the record that starts at its current offset, with len DWs */
static int build_piece(const posted_t *record, int len, int rid, uint32_t *dw) {
  uint64_t addr = record->addr + (uint64_t)record->sent * 4;
  int first_dw = record->sent;
  int last_dw = record->sent + len - 1;
  int first_be;
  int last_be;
  int hdr = addr >> 32 ? 4 : 3;
  int i;

  if (record->len == 1) first_be = record->first_be;
  else if (first_dw == 0) first_be = record->first_be;
  else if (first_dw == record->len - 1) first_be = record->last_be;
  else first_be = 0xF;
  if (len == 1) last_be = 0;
  else if (last_dw == record->len - 1) last_be = record->last_be;
  else last_be = 0xF;

  dw[0] = ((uint32_t)(hdr == 4 ? 3 : 2) << 29) | ((uint32_t)record->tc << 20) |
          ((uint32_t)(record->attr & 4) << 16) | ((uint32_t)(record->attr & 3) << 12) |
          (uint32_t)(len & 0x3FF);
  dw[1] = ((uint32_t)rid << 16) | ((uint32_t)last_be << 4) | (uint32_t)first_be;
  if (hdr == 4) {
    dw[2] = (uint32_t)(addr >> 32);
    dw[3] = (uint32_t)addr;
  } else {
    dw[2] = (uint32_t)addr;
  }
  for (i = 0; i < len; i++) dw[hdr + i] = record->payload[first_dw + i];
  return hdr + len;
}

static int piece_length(const posted_t *record, int mps_code) {
  int bytes = mps_bytes(mps_code);
  uint64_t addr = record->addr + (uint64_t)record->sent * 4;
  int room = (int)((uint64_t)bytes - addr % (uint64_t)bytes) / 4;
  int left = record->len - record->sent;

  return left < room ? left : room;
}

/* Returns 1 when the TLP is the next piece of the record; on 0 fills expected for a report */
static int match_posted(posted_t *record, int port, long long start, long long end,
                        const uint32_t *dws, int ndw, int poison, uint32_t *expected,
                        int *expected_ndw) {
  const port_cfg_t *cfgs[4];
  int cfg_count = cfg_choices(port, start, start, cfgs, 4);
  int bme = 0;
  int mps;
  int i;
  int best = -1;

  *expected_ndw = 0;
  for (i = 0; i < cfg_count; i++) bme |= cfgs[i]->bme;
  for (mps = 0; mps < 2; mps++) {
    int len;

    if (!((record->mps_mask >> mps) & 1)) continue;
    len = piece_length(record, mps);
    if (best < 0 || (int)(dws[0] & 0x3FF) == len) best = len;
  }
  /* Data of a piece sent poisoned after a reset of its ingress port is not compared */
  for (i = 0; i < cfg_count; i++) {
    int compared;

    *expected_ndw = build_piece(record, best, requester_id(cfgs[i]), expected);
    compared = poison && end >= record->poison_from ? (((expected[0] >> 29) & 1) ? 4 : 3) : ndw;
    if (*expected_ndw == ndw && !memcmp(expected, dws, (size_t)compared * sizeof(uint32_t))) break;
  }
  if (i == cfg_count) return 0;
  if (!bme) return 0;
  if (start > record->send_deadline &&
      !(poison && start > record->stalled_from && m.last_tx_start[port] < record->stalled_from))
    return 0;

  /* A piece still leaving when its ingress port resets is finished poisoned */
  if (end > record->poison_from && !poison) return 0;
  if (end < record->poison_from && poison) return 0;
  return 1;
}

static void finish_posted(posted_t *record) {
  record->item.done = 1;
  free(record->payload);
  record->payload = NULL;
}

/* Settles a record that was not sent in full, or returns 0 when it had to be. A discard explains
 * the gap whether or not the write was forwarded, so the decision itself stays open then. */
static int skip_posted(posted_t *record, int dry_run) {
  int state = alt_state(record->item.choice, record->item.alt);
  int discard = record->fate >= 0 && (alt_state(record->fate, FATE_BME) != STATE_DEAD ||
                                      alt_state(record->fate, FATE_RESET) != STATE_DEAD);

  if (state == STATE_DEAD || record->item.done) return 1;
  if (discard) {
    if (!dry_run) {
      choice_drop(record->fate, FATE_SENT);
      finish_posted(record);
    }
    return 1;
  }
  if (record->sent == 0 && state == STATE_POSSIBLE) {
    if (!dry_run) choice_drop(record->item.choice, record->item.alt);
    return 1;
  }
  return 0;
}

/* DROP_COUNT in a BAR0 read completion: at least the drops surely counted when the read was
 * decided, at most those that may have been counted by the cycle its first beat is on offer */
static int drop_count_check(const completion_t *cpl, int port, long long start,
                            const uint32_t *dws) {
  long long lo;
  long long hi;
  int i;

  for (i = 0; i < cpl->len && i < 2; i++) {
    uint32_t seen = dws[3 + i];

    if (cpl->offset + 4 * i != BAR0_DROP_COUNT) continue;
    tally_range(&m.drop_count[port], start, &lo, &hi);
    if (seen >= cpl->data[i] && (long long)seen <= hi) continue;
    model_error("port %s cycle %lld: DROP_COUNT read (request from cycle %lld) returned %u, "
                "expected %u to %lld",
                port_names[port], start, cpl->start, seen, cpl->data[i], hi);
    return 1;
  }
  return 0;
}

static int tx_posted(int port, long long start, long long end, const uint32_t *dws, int ndw,
                     int poison) {
  queue_t *queue = &m.posted[port];
  uint32_t expected[4 + 1024];
  int expected_ndw = 0;
  int i;
  int first_required = -1;

  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];
    uint32_t candidate[4 + 1024];
    int candidate_ndw;

    if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
      continue;
    if (match_posted(record, port, start, end, dws, ndw, poison, candidate, &candidate_ndw)) {
      int j;

      for (j = queue->head; j < i; j++) skip_posted((posted_t *)queue->slot[j], 0);
      choice_keep(record->item.choice, record->item.alt);
      record->sent += (int)(dws[0] & 0x3FF);
      record->last_start = start;
      record->offered_after = m.last_tx_start[port];
      if (end > m.last_from_other[port]) m.last_from_other[port] = end;
      if (record->sent >= record->len) {
        if (record->fate >= 0) choice_keep(record->fate, FATE_SENT);
        record->left_at = end;
        finish_posted(record);
        regs_write_left(record->ingress, record->start,
                        record->last_offer != NEVER ? record->last_offer - 1 : end);
      }
      queue_trim(queue);
      return IPN_MODEL_OK;
    }
    if (!skip_posted(record, 1)) {
      memcpy(expected, candidate, (size_t)candidate_ndw * sizeof(uint32_t));
      expected_ndw = candidate_ndw;
      first_required = i;
      break;
    }
  }

  model_error("port %s cycle %lld: posted TLP does not match the expected write", port_names[port],
              end);
  if (expected_ndw)
    print_header("expected", expected, expected_ndw, 0);
  else
    printf("  expected: no posted TLP on this port\n");
  print_header("seen", dws, ndw, poison);
  if (expected_ndw) print_difference(expected, expected_ndw, dws, ndw);
  for (i = 0; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];
    uint64_t seen = ((dws[0] >> 29) & 1) ? ((uint64_t)dws[2] << 32) | dws[3] : dws[2];

    if ((record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD) &&
        seen >= record->addr && seen < record->addr + 4ull * (uint64_t)record->len) {
      printf("    the seen write falls in a write received in cycle %lld that must no longer "
             "leave (discarded or dropped, %d of %d DWs sent)\n",
             record->start, record->sent, record->len);
      return IPN_MODEL_MISMATCH;
    }
  }
  if (first_required < 0) return IPN_MODEL_MISMATCH;

  /* A write whose header is right but whose data or poison is wrong is still consumed */
  if (expected_ndw && ndw > 4 &&
      !memcmp(expected, dws, (size_t)(((dws[0] >> 29) & 1) ? 4 : 3) * sizeof(uint32_t))) {
    posted_t *record = (posted_t *)queue->slot[first_required];

    record->sent += (int)(dws[0] & 0x3FF);
    if (record->sent >= record->len || (dws[0] & 0x3FF) == 0) finish_posted(record);
    return IPN_MODEL_MISMATCH;
  }

  /* When the seen write is a later one, the writes it passed are given up so that one fault
   * is reported once */
  for (i = first_required + 1; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];
    uint32_t candidate[4 + 1024];
    int candidate_ndw;
    int j;

    if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
      continue;
    if (!match_posted(record, port, start, end, dws, ndw, poison, candidate, &candidate_ndw))
      continue;
    printf("    the seen write arrived in cycle %lld and passed or replaced the expected one from "
           "cycle %lld\n",
           record->start, ((posted_t *)queue->slot[first_required])->start);
    for (j = queue->head; j < i; j++) {
      posted_t *earlier = (posted_t *)queue->slot[j];

      if (earlier->item.done || alt_state(earlier->item.choice, earlier->item.alt) == STATE_DEAD)
        continue;
      if (!skip_posted(earlier, 0)) finish_posted(earlier);
    }
    choice_keep(record->item.choice, record->item.alt);
    record->sent += (int)(dws[0] & 0x3FF);
    if (record->sent >= record->len) finish_posted(record);
    break;
  }
  return IPN_MODEL_MISMATCH;
}

static void regs_data_leaving(int ingress, long long start, long long cycle);

/* A record leaves the posted queue once the egress has started its last piece, which may still
 * wait for TX ready, so the register writes behind it may land from the first cycle that piece
 * is on offer. Only the piece that ends a write counts. The first piece on offer shows that the
 * register writes ahead of the write have landed. */
static void posted_offer(int port, long long cycle, const uint32_t *header) {
  queue_t *queue = &m.posted[port];
  int four = (header[0] >> 29) & 1;
  uint64_t addr = four ? ((uint64_t)header[2] << 32) | (header[3] & ~3u) : header[2] & ~3u;
  int len = (int)(header[0] & 0x3FF);
  int i;

  if (((header[0] >> 24) & 0xDF) != 0x40) return;
  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
      continue;
    if (record->addr + (uint64_t)record->sent * 4 != addr) continue;
    if (record->sent == 0) regs_data_leaving(record->ingress, record->start, cycle);
    if (record->len - record->sent == len && record->last_offer == NEVER) {
      record->last_offer = cycle;
      regs_write_left(record->ingress, record->start, cycle - 1);
    }
    return;
  }
}

/* A BAR0 read completion must not pass writes toward its port that arrived before it */
static int check_stamp(const completion_t *cpl, int port, long long cycle) {
  queue_t *queue = &m.posted[port];
  int i;
  int status = IPN_MODEL_OK;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || record->start >= cpl->start) continue;
    if (alt_state(record->item.choice, record->item.alt) == STATE_DEAD) continue;
    if (skip_posted(record, 1)) {
      skip_posted(record, 0);
      continue;
    }
    model_error("port %s cycle %lld: BAR0 read completion (read started in cycle %lld) passed a "
                "write that started in cycle %lld",
                port_names[port], cycle, cpl->start, record->start);
    printf("  write address 0x%llx, %d of %d DWs sent\n", (unsigned long long)record->addr,
           record->sent, record->len);
    status = IPN_MODEL_MISMATCH;
  }
  return status;
}

static int build_completion(const completion_t *cpl, int completer, uint32_t *dw,
                            const uint32_t *seen, int seen_ndw) {
  int i;

  dw[0] = cpl->header[0];
  dw[1] = cpl->header[1] | ((uint32_t)completer << 16);
  dw[2] = cpl->header[2];
  for (i = 0; i < cpl->len; i++) {
    dw[3 + i] = cpl->data[i];
    if (3 + i < seen_ndw) dw[3 + i] = (cpl->data[i] & cpl->data_mask[i]) | (seen[3 + i] & ~cpl->data_mask[i]);
  }
  return 3 + cpl->len;
}

static int tx_completion(int port, long long start, long long end, const uint32_t *dws, int ndw,
                         int poison) {
  queue_t *queue = &m.completions[port];
  const port_cfg_t *cfgs[4];
  int cfg_count = cfg_choices(port, start, start, cfgs, 4);
  uint32_t expected[8];
  int expected_ndw = 0;
  int i;
  int stop = -1;

  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    completion_t *cpl = (completion_t *)queue->slot[i];
    int state = alt_state(cpl->item.choice, cpl->item.alt);
    int k;

    if (cpl->item.done || state == STATE_DEAD) continue;
    for (k = 0; k < cfg_count; k++) {
      uint32_t candidate[8];
      int candidate_ndw = build_completion(cpl, requester_id(cfgs[k]), candidate, dws, ndw);

      if (!expected_ndw) {
        memcpy(expected, candidate, sizeof(candidate));
        expected_ndw = candidate_ndw;
      }
      if (candidate_ndw == ndw && !memcmp(candidate, dws, (size_t)ndw * sizeof(uint32_t)) &&
          !poison && start <= cpl->send_deadline) {
        int j;
        int status = IPN_MODEL_OK;

        for (j = queue->head; j < i; j++) {
          completion_t *earlier = (completion_t *)queue->slot[j];

          if (!earlier->item.done && alt_state(earlier->item.choice, earlier->item.alt) != STATE_DEAD) {
            /* One discarded by a reset of its port was decided all the same */
            if (earlier->send_deadline != NEVER || !choice_drop(earlier->item.choice, earlier->item.alt))
              earlier->item.done = 1;
          }
        }
        choice_keep(cpl->item.choice, cpl->item.alt);
        cpl->item.done = 1;
        if (cpl->bar0) status = check_stamp(cpl, port, end);
        if (cpl->bar0 &&
            regs_bar0_read_check(port, cpl->start, start, cpl->offset, cpl->len, dws + 3))
          status = IPN_MODEL_MISMATCH;
        if (cpl->bar0 && drop_count_check(cpl, port, start, dws)) status = IPN_MODEL_MISMATCH;
        queue_trim(queue);
        return status;
      }
    }
    if (state == STATE_CERTAIN && cpl->send_deadline == NEVER) {
      stop = i;
      break;
    }
  }

  model_error("port %s cycle %lld: completion does not match the expected one", port_names[port],
              end);
  if (expected_ndw)
    print_header("expected", expected, expected_ndw, 0);
  else
    printf("  expected: no completion on this port\n");
  print_header("seen", dws, ndw, poison);
  if (expected_ndw) print_difference(expected, expected_ndw, dws, ndw);
  if (stop >= 0 && ndw >= 3 && expected_ndw && (expected[2] & 0xFFFFFF00u) == (dws[2] & 0xFFFFFF00u))
    queue->slot[stop]->done = 1;
  return IPN_MODEL_MISMATCH;
}
