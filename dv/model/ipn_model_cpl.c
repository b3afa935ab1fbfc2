/* Completion intake and return, and the read path's error requests. Compiled as part of
 * ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Completions received for pieces */

static void remember_cpl(tlp_t *tlp, read_t *read) {
  int slot = rp.recent_cpl_head++ % 64;

  rp.recent_cpl[slot].port = tlp->port;
  rp.recent_cpl[slot].end = tlp->end;
  rp.recent_cpl[slot].seq = tlp->seq;
  rp.recent_cpl[slot].read = read;
}

static void unexpected_cpl(tlp_t *tlp, int choice, int alt) {
  long long lo = tlp->start + 1;
  long long hi = tlp->end + EVENT_LATENCY;
  int contain = (int)(((m.contain_mask | (1u << 17)) >> ERR_UNEXPECTED_CPL) & 1);

  count_event(tlp->port, CNT_UNEXPECTED_CPL, choice, alt, lo, hi, 0, (int)tlp->seq);
  expect_error(tlp, choice, alt, ERR_UNEXPECTED_CPL);
  tally_add(&m.irq[IRQ_ERR_HOST + tlp->port], choice, alt, lo, hi, 1, 0, (int)tlp->seq);
  audit_completion(tlp, ERR_UNEXPECTED_CPL, choice, alt, 0);
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s rx %lld-%lld completion tag 0x%03x is unexpected%s\n",
           port_names[tlp->port], tlp->start, tlp->end, header_tag(tlp->header[0], tlp->header[2]),
           choice >= 0 ? " (one alternative)" : "");
  if (contain) contain_enter(alt_state(choice, alt) == STATE_CERTAIN, tlp->end, ERR_UNEXPECTED_CPL);
}

/* Bytes the piece still expects, and the low address bits of the next one. The completer
 * counts them from the piece's own Length and byte enables. */
static int piece_remaining(const piece_t *piece, int *lower) {
  int first_be = (int)(piece->header[1] & 0xF);
  int last_be = (int)((piece->header[1] >> 4) & 0xF);
  uint64_t byte = piece->addr + 4ull * (uint64_t)piece->next;
  int trailing = 0;
  int bytes;

  if (piece->next == 0) byte += (uint64_t)first_offset(first_be);
  *lower = (int)(byte & 0x7F);
  if (piece->ndw == 1) return memory_byte_count(1, first_be, 0);
  while (trailing < 4 && !(last_be & (8 >> trailing))) trailing++;
  bytes = 4 * (piece->ndw - piece->next) - trailing;
  if (piece->next == 0) bytes -= first_offset(first_be);
  return bytes;
}

/* Checks a completion against a live piece; returns 1 when intake accepts it */
static int intake_ok(const tlp_t *tlp, const piece_t *piece, const char **why) {
  int status = (int)((tlp->header[1] >> 13) & 7);
  int byte_count = (int)(tlp->header[1] & 0xFFF);
  int lower = 0;
  int remaining = piece_remaining(piece, &lower);
  const port_cfg_t *cfgs[4];
  int count = cfg_choices(tlp->port, tlp->start, tlp->end, cfgs, 4);
  int rid_ok = 0;
  int i;

  for (i = 0; i < count; i++) rid_ok |= (int)(tlp->header[2] >> 16) == requester_id(cfgs[i]);
  *why = NULL;
  if (tlp->kind != KIND_CPL) *why = "locked completion";
  else if (tlp->tag_high) *why = "tag bits 9:8 set";
  else if (!rid_ok) *why = "requester ID is not the port's own";
  else if (status == CPL_SC && !tlp->has_data) *why = "SC without data";
  else if ((status == CPL_UR || status == CPL_CA) && tlp->has_data) *why = "UR or CA with data";
  else if (status != CPL_SC && status != CPL_UR && status != CPL_CA) *why = "status";
  else if (byte_count != (remaining & 0xFFF)) *why = "byte count";
  else if ((int)(tlp->header[2] & 0x7F) != lower) *why = "lower address";
  else if (tlp->has_data && piece->next + tlp->len > piece->ndw) *why = "data past the piece";
  else if (tlp->has_data && piece->next + tlp->len < piece->ndw &&
           (piece->addr + 4ull * (uint64_t)(piece->next + tlp->len)) % 64 != 0)
    *why = "partial completion off a 64-byte boundary";
  return *why == NULL;
}

/* The bridge may already have ended the read, and made the piece an orphan, more than the grace
 * of ORPHAN_RACE_CYCLES before a completion that starts in cycle start: another piece's timeout
 * window had opened, or Bus Master Enable had fallen */
static int read_may_have_ended(const read_t *read, const piece_t *piece, long long start) {
  int tag;

  if (read->bme_fall != NEVER && start > read->bme_fall + ORPHAN_RACE_CYCLES) return 1;
  for (tag = 0; tag < TAGS; tag++) {
    const piece_t *other = rp.live[piece->port][tag];

    if (other && other != piece && other->read == read &&
        start > other->deadline_lo + ORPHAN_RACE_CYCLES)
      return 1;
  }
  return 0;
}

/* Takes an accepted completion into the piece; returns 1 when the piece is finished */
static int intake_take(tlp_t *tlp, piece_t *piece, int choice, int alt) {
  read_t *read = piece->read;
  int status = (int)((tlp->header[1] >> 13) & 7);
  int poisoned = tlp->ep || tlp->poison;
  int keep = !piece->orphan && !read->discarded && !read->finished && !read->ended;
  int i;

  if (status != CPL_SC) {
    if (keep) end_read(read, status, 0, piece->first_dw, piece->first_dw + piece->next, tlp->end,
                       tlp->end);
    return 1;
  }
  /* A poisoned completion that reaches the bridge within a few cycles of the end of its
   * read may still be taken for its piece and reported */
  if (!keep && poisoned && read->ended && !read->discarded &&
      tlp->start <= read->end_late + ORPHAN_RACE_CYCLES) {
    long long lo = tlp->start + 1;
    long long hi = tlp->end + EVENT_LATENCY;

    count_event(tlp->port, CNT_POISONED, choice, alt, lo, hi, 1, 0);
    expect_error(tlp, choice, alt, ERR_POISONED)->optional |= 1;
    audit_completion(tlp, ERR_POISONED, choice, alt, 1);
    tally_add(&m.irq[IRQ_ERR_HOST + tlp->port], choice, alt, lo, hi, 1, 1, 0);
  }
  if (keep) {
    for (i = 0; i < tlp->len; i++) {
      int dw = piece->first_dw + piece->next + i;

      read->data[dw] = tlp->dw[tlp->hdr + i];
      read->have[dw] = 1;
      read->poison[dw] = (unsigned char)poisoned;
      read->arrival[dw] = tlp->start;
      read->ready[dw] = tlp->end;
    }
    if (first_incomplete(read) >= read->len) note_drain(read, tlp->end);
    if (poisoned) {
      long long lo = tlp->start + 1;
      long long hi = tlp->end + EVENT_LATENCY;
      int maybe = read_may_have_ended(read, piece, tlp->start);

      count_event(tlp->port, CNT_POISONED, choice, alt, lo, hi, maybe, (int)tlp->seq);
      expect_error(tlp, choice, alt, ERR_POISONED)->optional |= maybe;
      audit_completion(tlp, ERR_POISONED, choice, alt, maybe);
      tally_add(&m.irq[IRQ_ERR_HOST + tlp->port], choice, alt, lo, hi, 1, maybe, (int)tlp->seq);
    }
  }
  piece->next += tlp->len;
  return piece->next >= piece->ndw;
}

static void rx_read_completion(tlp_t *tlp) {
  int port = tlp->port;
  int tag = (int)((tlp->header[2] >> 8) & 0xFF);
  piece_t *piece = tlp->tag_high ? NULL : rp.live[port][tag];
  const char *why = NULL;
  int contained = tbool_choices(&m.contained, tlp->start, tlp->end);

  remember_cpl(tlp, piece ? piece->read : NULL);
  if (contained == 2) {
    unexpected_cpl(tlp, -1, 0);
    return;
  }
  if (!piece || !intake_ok(tlp, piece, &why)) {
    if (tlp->tag_high) why = "T9 or T8 set, while the bridge issues 8-bit tags";
    else if (!piece) why = "no live piece holds the tag";
    if (m.trace)
      printf("IPN_MODEL TRACE: completion tag 0x%03x refused: %s\n",
             header_tag(tlp->header[0], tlp->header[2]), why);
    unexpected_cpl(tlp, -1, 0);
    return;
  }

  /* Inside the timeout window the piece may already have timed out */
  if (tlp->end > piece->deadline_lo && piece->tie_choice < 0) {
    int choice = new_choice();

    m.choice[choice].alt_count = 2;
    m.choice[choice].alive = 3;
    piece->tie_choice = choice;
    unexpected_cpl(tlp, choice, 1);
    timeout_piece(piece, choice, 1);
    /* No quarantine: in one alternative the tag is free at once */
    if (intake_take(tlp, piece, choice, 0)) {
      m.last_retire[port] = tlp->end;
      tracker_retire(&trackers[port], piece->track_id, tlp->start);
      drop_piece(piece);
    }
    update_next_deadline();
    return;
  }
  /* Inside the window in which containment is entered the bridge may already drop it */
  if (contained == 3) {
    int choice = new_choice();

    m.choice[choice].alt_count = 2;
    m.choice[choice].alive = 3;
    piece->read->loose = 1;
    unexpected_cpl(tlp, choice, 1);
    if (intake_take(tlp, piece, choice, 0)) {
      m.last_retire[port] = tlp->end;
      tracker_retire(&trackers[port], piece->track_id, tlp->start);
      drop_piece(piece);
    }
    return;
  }
  if (intake_take(tlp, piece, -1, 0)) {
    m.last_retire[port] = tlp->end;
    tracker_retire(&trackers[port], piece->track_id, tlp->start);
    drop_piece(piece);
  }
}

/* ------------------------------------------------------------------------------------ */
/* Completions returned to the requester */

static int returned_header(const read_t *read, int dw, int len, int status, int completer,
                           uint32_t *out) {
  int byte_count = bytes_from(read, dw) & 0xFFF;

  out[0] = ((uint32_t)(len ? 2 : 0) << 29) | (0x0Au << 24) | ((uint32_t)read->tag_high << 19) |
           ((uint32_t)read->tc << 20) | ((uint32_t)(read->attr & 4) << 16) |
           ((uint32_t)(read->attr & 3) << 12) | (uint32_t)(len & 0x3FF);
  out[1] = ((uint32_t)completer << 16) | ((uint32_t)status << 13) | (uint32_t)byte_count;
  out[2] = ((uint32_t)read->rid << 16) | ((uint32_t)read->tag << 8) |
           (uint32_t)read_lower_address(read, dw);
  return 3;
}

static int contiguous_have(const read_t *read) {
  int dw = read->returned;

  while (dw < read->len && read->have[dw]) dw++;
  return dw;
}

/* Checks a completion on X against read; with commit it also reports and applies it. Without
 * commit it returns 1 when the completion fits, and 2 when it fits but for T9 or T8. A
 * completion that fits but for T9 or T8 is reported and still applied, so that each such
 * completion is reported once and the rest of the read is checked as usual. */
static int read_return(read_t *read, int port, long long start, long long end, const uint32_t *dws,
                       int ndw, int poison, int commit) {
  const port_cfg_t *cfgs[4];
  int cfg_count;
  int status = (int)((dws[1] >> 13) & 7);
  int with_data = (dws[0] >> 30) & 1;
  int len = with_data ? (int)(dws[0] & 0x3FF) : 0;
  int from = read->returned;
  uint32_t expected[3];
  const char *why = NULL;
  int header_ok = 0;
  int tag_only = 0;
  int i;
  long long latest = read->start;
  long long stamp = -NEVER;
  int poisoned = 0;
  int bridge = 0;
  int tie_alt = -1;

  if (with_data && len == 0) len = 1024;

  if (with_data) {
    int limit = read->ended ? read->fail_hi : read->len;
    int mps_ok = 0;

    if (read->tie_choice >= 0 && alt_state(read->tie_choice, 0) == STATE_DEAD) limit = read->tie_hi;
    if (from + len > read->len) why = "more data than the request";
    else if (from + len > limit) why = "data past the point where the read ended";
    for (i = 0; !why && i < len; i++) {
      if (!read->have[from + i]) why = "data not yet received from the completer";
      else {
        if (read->ready[from + i] > latest) latest = read->ready[from + i];
        if (read->arrival[from + i] > stamp) stamp = read->arrival[from + i];
        poisoned |= read->poison[from + i];
      }
    }
    if (!why && from + len < read->len && (read->addr + 4ull * (uint64_t)(from + len)) % 128 != 0)
      why = "ends neither at a 128-byte boundary nor at the end of the request";
    if (!why) {
      cfg_count = cfg_choices(port, latest, start, cfgs, 4);
      for (i = 0; i < cfg_count; i++) mps_ok |= len * 4 <= mps_bytes(cfgs[i]->mps);
      if (!mps_ok) why = "payload above the requester's Max Payload Size";
    }
    if (!why && poison != poisoned) why = poisoned ? "poison missing" : "poisoned without cause";
    if (!why && read->tie_choice >= 0 && from + len > read->tie_lo &&
        alt_state(read->tie_choice, 0) != STATE_DEAD)
      tie_alt = 0;
  } else {
    int reach = contiguous_have(read);

    if (status == CPL_CA && !read->ended && commit) early_timeouts(read->egress, read, NULL);
    reach = contiguous_have(read);
    if (read->ended && (status == read->end_status || (read->late_timeout && status == CPL_CA)) &&
        from >= read->fail_lo && from <= read->fail_hi && from <= reach) {
      bridge = read->end_bridge || (read->late_timeout && status != read->end_status);
      if (!bridge && read->late_timeout) bridge = 2;
    } else if (status == CPL_CA && read->tie_choice >= 0 &&
               alt_state(read->tie_choice, 1) != STATE_DEAD && from >= read->tie_lo &&
               from <= read->tie_hi && from <= reach) {
      bridge = 1;
      tie_alt = 1;
    } else if (status == CPL_CA && read->bme_fall != NEVER && from >= read->bme_lo && from <= reach) {
      bridge = 1;
    } else if (status == CPL_CA && read->loose && from <= reach) {
      bridge = 1;
    } else {
      why = "status completion without a cause at this point of the read";
    }
    if (!why && poison) why = "completion without data is poisoned";
  }

  cfg_count = cfg_choices(port, start, start, cfgs, 4);
  for (i = 0; i < cfg_count && !header_ok; i++) {
    returned_header(read, from, len, with_data ? CPL_SC : status, requester_id(cfgs[i]), expected);
    header_ok = ndw == 3 + len && !memcmp(expected, dws, sizeof(expected));
    if (ndw == 3 + len && !((expected[0] ^ dws[0]) & ~0x00880000u) && expected[1] == dws[1] &&
        expected[2] == dws[2])
      tag_only = 1;
  }
  if (!why && !header_ok) why = "header";
  if (!why && with_data && memcmp(read->data + from, dws + 3, (size_t)len * sizeof(uint32_t)))
    why = "data differ from what the completer returned";
  tag_only &= why != NULL && !header_ok && !strcmp(why, "header");
  if (!commit) return why == NULL ? 1 : (tag_only ? 2 : 0);

  if (tag_only) {
    model_error("port %s cycle %lld: returned completion for the read of cycle %lld carries tag "
                "0x%03x, the read's is 0x%03x",
                port_names[port], end, read->start, header_tag(dws[0], dws[2]),
                header_tag(expected[0], expected[2]));
    print_header("expected", expected, 3, 0);
    print_header("seen", dws, ndw, poison);
    why = NULL;
  }

  if (why) {
    model_error("port %s cycle %lld: returned completion for the read of cycle %lld: %s",
                port_names[port], end, read->start, why);
    printf("  read of %d DWs at 0x%llx, %d DWs returned, %d issued\n", read->len,
           (unsigned long long)read->addr, read->returned, read->issued);
    print_header("expected", expected, 3, 0);
    print_header("seen", dws, ndw, poison);
    print_difference(expected, 3, dws, ndw < 3 ? ndw : 3);
    for (i = 0; with_data && i < len && from + i < read->len && 3 + i < ndw; i++) {
      if (read->data[from + i] == dws[3 + i]) continue;
      printf("    first data difference at DW %d: expected 0x%08x seen 0x%08x\n", 3 + i,
             read->data[from + i], dws[3 + i]);
      break;
    }
    read->finished = 1;
    read->item.done = 1;
    return IPN_MODEL_MISMATCH;
  }

  choice_keep(read->item.choice, read->item.alt);
  if (tie_alt >= 0) choice_keep(read->tie_choice, tie_alt);
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s cycle %lld: read %d of cycle %lld returns DWs %d-%d status %d\n",
           port_names[port], end, read->id, read->start, from, from + len, with_data ? 0 : status);
  if (with_data && !(read->attr & 2) && !read_stamp_ok(port, 1 - port, stamp, end, "returned completion"))
    why = "stamp";
  if (end > m.last_from_other[port]) m.last_from_other[port] = end;
  if (end > m.last_outcome[port]) m.last_outcome[port] = end;
  if (with_data) {
    read->returned += len;
    rp.returned_bytes[port] += 4 * len;
    if (read->returned >= read->len) {
      read->finished = 1;
      read->finished_at = end;
      read->item.done = 1;
      rp.outcomes[0]++;
      tally_remove_tag(&m.counter[port][CNT_CA], read_tag_of(read), &i);
    }
  } else {
    read->finished = 1;
    read->finished_at = end;
    read->item.done = 1;
    rp.outcomes[bridge ? 2 : 1]++;
    if (bridge) {
      int seen = 0;

      for (i = 0; i < rp.error_count; i++) {
        floating_error_t *error = rp.errors[i];

        if (error->read != read) continue;
        seen = 1;
        if (error->done && memcmp(error->header, dws, 3 * sizeof(uint32_t))) {
          model_error("port %s cycle %lld: Completer Abort error request header differs from the "
                      "CA completion",
                      port_names[port], end);
          why = "error header";
        }
        memcpy(error->header, dws, 3 * sizeof(uint32_t));
        error->header[3] = 0;
        error->header_known = 1;
      }
      if (!seen) {
        uint32_t header[4] = {dws[0], dws[1], dws[2], 0};
        floating_error_t *error = float_error(port, ERR_COMPLETER_ABORT, header, -1, 0, start);

        error->read = read;
        error->optional |= bridge == 2;
      }
      tally_remove_tag(&m.counter[port][CNT_CA], read_tag_of(read), &i);
      count_event(port, CNT_CA, -1, 0, read->start, end + EVENT_LATENCY, bridge == 2, 0);
    } else {
      tally_remove_tag(&m.counter[port][CNT_CA], read_tag_of(read), &i);
    }
  }
  return why || tag_only ? IPN_MODEL_MISMATCH : IPN_MODEL_OK;
}

/* A local completion of the port that this TLP would match, without settling anything */
static int local_matches(int port, long long start, const uint32_t *dws, int ndw, int poison) {
  queue_t *queue = &m.completions[port];
  const port_cfg_t *cfgs[4];
  int cfg_count = cfg_choices(port, start, start, cfgs, 4);
  int i;
  int k;

  if (poison) return 0;
  for (i = queue->head; i < queue->count; i++) {
    completion_t *cpl = (completion_t *)queue->slot[i];
    int state = alt_state(cpl->item.choice, cpl->item.alt);

    if (cpl->item.done || state == STATE_DEAD) continue;
    for (k = 0; k < cfg_count; k++) {
      uint32_t candidate[8];
      int candidate_ndw = build_completion(cpl, requester_id(cfgs[k]), candidate, dws, ndw);

      if (candidate_ndw == ndw && !memcmp(candidate, dws, (size_t)ndw * sizeof(uint32_t)) &&
          start <= cpl->send_deadline)
        return 1;
    }
    if (state == STATE_CERTAIN && cpl->send_deadline == NEVER) return 0;
  }
  return 0;
}

/* Requester ID and all ten bits of the tag of a read, as a returned completion carries them */
static int read_keyed(const read_t *read, const uint32_t *dws, int exact) {
  if ((((uint32_t)read->rid << 16) | ((uint32_t)read->tag << 8)) != (dws[2] & 0xFFFFFF00u)) return 0;
  return !exact || (int)((dws[0] >> 19) & 0x11) == read->tag_high;
}

/* Finds the read a completion on port belongs to: the oldest whose outcome is still open. A
 * completion that fits none is reported against the read of its requester ID and tag, or, when
 * only its tag's low byte matches, against that read, so that a lost T9 or T8 shows there. */
static int tx_read_return(int port, long long start, long long end, const uint32_t *dws, int ndw,
                          int poison, int *handled) {
  queue_t *queue = &rp.reads[port];
  int i;
  read_t *keyed = NULL;
  read_t *low_keyed = NULL;
  read_t *tag_only = NULL;

  *handled = 0;
  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];
    int state = read_state(read);
    int fit;

    if (state == STATE_DEAD || read->finished || read->discarded) continue;
    if (!keyed && read_keyed(read, dws, 1)) keyed = read;
    if (!low_keyed && read_keyed(read, dws, 0)) low_keyed = read;
    fit = read_return(read, port, start, end, dws, ndw, poison, 0);
    if (fit == 2 && !tag_only) tag_only = read;
    if (fit == 1) {
      int j;

      for (j = queue->head; j < i; j++) {
        read_t *earlier = (read_t *)queue->slot[j];

        if (read_state(earlier) == STATE_DEAD || earlier->finished || earlier->discarded) continue;
        if (earlier->returned == 0 && choice_drop(earlier->item.choice, earlier->item.alt)) continue;
        model_error("port %s cycle %lld: returned completion passes the open read of cycle %lld "
                    "(%d DWs at 0x%llx, %d returned)",
                    port_names[port], end, earlier->start, earlier->len,
                    (unsigned long long)earlier->addr, earlier->returned);

        /* The passed read is given up, so that one fault is reported once */
        earlier->finished = 1;
        earlier->item.done = 1;
        *handled = 1;
        read_return(read, port, start, end, dws, ndw, poison, 1);
        return IPN_MODEL_MISMATCH;
      }
      *handled = 1;
      return read_return(read, port, start, end, dws, ndw, poison, 1);
    }
  }
  if (tag_only) keyed = tag_only;
  if (!keyed) keyed = low_keyed;
  if (local_matches(port, start, dws, ndw, poison) || !keyed) return IPN_MODEL_OK;
  *handled = 1;
  return read_return(keyed, port, start, end, dws, ndw, poison, 1);
}

/* ------------------------------------------------------------------------------------ */
/* Read-path error requests and the end of test */

static int float_match(int port, int type, const uint32_t *header) {
  int i;

  if (type == ERR_CPL_TIMEOUT) early_timeouts(port, NULL, header);

  for (i = 0; i < rp.error_count; i++) {
    floating_error_t *error = rp.errors[i];

    if (error->done || error->port != port || error->type != type) continue;
    if (alt_state(error->choice, error->alt) == STATE_DEAD) continue;
    if (error->header_known) {
      if (memcmp(error->header, header, sizeof(error->header))) continue;
    } else {
      continue;
    }
    choice_keep(error->choice, error->alt);
    error->done = 1;
    return 1;
  }

  /* A bridge CA reported before its completion left: the header is checked when it leaves */
  if (type == ERR_COMPLETER_ABORT) {
    queue_t *queue = &rp.reads[port];

    for (i = queue->head; i < queue->count; i++) {
      read_t *read = (read_t *)queue->slot[i];
      floating_error_t *error;

      if (read->finished || read->discarded || read_state(read) == STATE_DEAD) continue;
      if (!read_keyed(read, header, 1)) continue;
      if (((header[1] >> 13) & 7) != CPL_CA || (header[0] & 0xDF000000u) != 0x0A000000u) continue;
      error = float_error(port, ERR_COMPLETER_ABORT, header, -1, 0, m.now);
      error->read = read;
      error->done = 1;
      return 1;
    }
  }
  return 0;
}

static int read_open_count(void) {
  int open = 0;
  int port;
  int i;

  if (!read_model()) return 0;
  for (port = 0; port < 2; port++)
    for (i = rp.reads[port].head; i < rp.reads[port].count; i++) {
      read_t *read = (read_t *)rp.reads[port].slot[i];

      if (!read->finished && !read->discarded && read_state(read) == STATE_CERTAIN) open++;
    }
  return open;
}

static void read_final_check(void) {
  int port;
  int i;

  if (!read_model()) return;
  for (port = 0; port < 2; port++) {
    queue_t *queue = &rp.reads[port];

    for (i = queue->head; i < queue->count; i++) {
      read_t *read = (read_t *)queue->slot[i];
      int state = read_state(read);

      if (state == STATE_DEAD || read->finished || read->discarded) continue;
      if (state == STATE_POSSIBLE && read->issued == 0 &&
          choice_drop(read->item.choice, read->item.alt))
        continue;
      model_error("port %s: read of cycle %lld (%d DWs at 0x%llx) never ended: %d DWs issued, %d "
                  "returned%s",
                  port_names[port], read->start, read->len, (unsigned long long)read->addr,
                  read->issued, read->returned, read->ended ? ", its end is due" : "");
    }
  }
  for (i = 0; i < rp.error_count; i++) {
    floating_error_t *error = rp.errors[i];

    if (error->done || error->optional || alt_state(error->choice, error->alt) == STATE_DEAD) continue;
    if (choice_drop(error->choice, error->alt)) continue;
    model_error("port %s: error request type %d of the read path never came", port_names[error->port],
                error->type);
    if (error->header_known) print_header("expected header", error->header, 4, 0);
  }
  printf("IPN_MODEL: reads: %lld with data, %lld passed-on UR or CA, %lld bridge CA; pieces issued "
         "H %lld S %lld, peak live H %d S %d; bytes returned H %lld S %lld\n",
         rp.outcomes[0], rp.outcomes[1], rp.outcomes[2], rp.pieces_issued[0], rp.pieces_issued[1],
         rp.live_peak[0], rp.live_peak[1], rp.returned_bytes[0], rp.returned_bytes[1]);
}
