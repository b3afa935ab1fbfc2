/* Decode, translation, decision table and the expected output of each alternative.
 * Compiled as part of ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Decode stage */

static int class_of(int kind) {
  switch (kind) {
  case KIND_MWR:
  case KIND_MSG:
    return CLASS_POSTED;
  case KIND_CPL:
  case KIND_CPL_LOCKED:
    return CLASS_CPL;
  case KIND_RESERVED:
    return CLASS_NONE;
  default:
    return CLASS_NP;
  }
}

static int kind_of(int fmt, int type) {
  int with_data = (fmt & 2) != 0;
  int four = (fmt & 1) != 0;

  if (fmt > 3) return KIND_RESERVED;
  if (type == 0x00) return with_data ? KIND_MWR : KIND_MRD;
  if (type == 0x01) return with_data ? KIND_RESERVED : KIND_MRD_LOCKED;
  if (type == 0x02) return four ? KIND_RESERVED : (with_data ? KIND_IO_WR : KIND_IO_RD);
  if (type == 0x04 || type == 0x05)
    return four ? KIND_RESERVED : (with_data ? KIND_CFG_WR : KIND_CFG_RD);
  if (type == 0x0A) return four ? KIND_RESERVED : KIND_CPL;
  if (type == 0x0B) return four ? KIND_RESERVED : KIND_CPL_LOCKED;
  if (type == 0x0C) return with_data ? KIND_FETCH_ADD : KIND_RESERVED;
  if (type == 0x0D) return with_data ? KIND_SWAP : KIND_RESERVED;
  if (type == 0x0E) return with_data ? KIND_CAS : KIND_RESERVED;
  if ((type & 0x18) == 0x10) return four ? KIND_MSG : KIND_RESERVED;
  return KIND_RESERVED;
}

static int is_memory(int kind) {
  return kind == KIND_MRD || kind == KIND_MRD_LOCKED || kind == KIND_MWR;
}

static void decode(tlp_t *tlp) {
  const uint32_t *dw = tlp->dw;
  int i;

  tlp->fmt = (dw[0] >> 29) & 7;
  tlp->type = (dw[0] >> 24) & 0x1F;
  tlp->kind = kind_of(tlp->fmt, tlp->type);
  tlp->cls = class_of(tlp->kind);
  tlp->hdr = (tlp->fmt & 1) ? 4 : 3;
  tlp->has_data = (tlp->fmt & 2) != 0;
  tlp->len = dw[0] & 0x3FF;
  if (tlp->len == 0) tlp->len = 1024;
  tlp->tc = (dw[0] >> 20) & 7;
  tlp->attr = (int)(((dw[0] >> 16) & 4) | ((dw[0] >> 12) & 3));
  tlp->tag_high = (int)((dw[0] >> 19) & 0x11);
  tlp->th = (dw[0] >> 16) & 1;
  tlp->td = (dw[0] >> 15) & 1;
  tlp->ep = (dw[0] >> 14) & 1;
  tlp->at = (dw[0] >> 10) & 3;
  for (i = 0; i < 4; i++) tlp->header[i] = (i < tlp->ndw && i < tlp->hdr) ? dw[i] : 0;
  tlp->rid = tlp->header[1] >> 16;
  tlp->tag = (tlp->header[1] >> 8) & 0xFF;
  tlp->first_be = tlp->header[1] & 0xF;
  tlp->last_be = (tlp->header[1] >> 4) & 0xF;
  tlp->msg_code = tlp->header[1] & 0xFF;
  if (tlp->hdr == 4)
    tlp->addr = ((uint64_t)tlp->header[2] << 32) | (tlp->header[3] & ~3u);
  else
    tlp->addr = tlp->header[2] & ~3u;
  tlp->payload = tlp->ndw - tlp->hdr - tlp->td;
}

/* Checks that do not depend on the config shadow */
static int malformed_static(const tlp_t *tlp) {
  if (tlp->ndw < tlp->hdr) return 1;
  if (tlp->has_data && tlp->payload != tlp->len) return 1;
  if (!tlp->has_data && tlp->payload != 0) return 1;
  if (is_memory(tlp->kind)) {
    if ((tlp->addr & 0xFFF) + (uint64_t)tlp->len * 4 > 4096) return 1;
    if (tlp->len == 1 && tlp->last_be != 0) return 1;
    if (tlp->len > 1 && (tlp->first_be == 0 || tlp->last_be == 0)) return 1;
  }
  return 0;
}

static int data_credits(const tlp_t *tlp) {
  return tlp->has_data ? (tlp->len + 3) / 4 : 0;
}

/* Byte Count and Lower Address of a completion without data or of a BAR0 read */
static int memory_byte_count(int len, int first_be, int last_be) {
  int low = 0;
  int high = 0;

  if (len == 1) {
    int bits = first_be & 0xF;
    int first;
    int last;

    if (!bits) return 1;
    for (first = 0; !(bits & (1 << first)); first++) {
    }
    for (last = 3; !(bits & (1 << last)); last--) {
    }
    return last - first + 1;
  }
  while (low < 4 && !(first_be & (1 << low))) low++;
  while (high < 4 && !(last_be & (8 >> high))) high++;
  return len * 4 - low - high;
}

static void completion_fields(const tlp_t *tlp, int *byte_count, int *lower_address) {
  switch (tlp->kind) {
  case KIND_MRD:
  case KIND_MRD_LOCKED: {
    int offset = 0;

    while (offset < 3 && tlp->first_be && !(tlp->first_be & (1 << offset))) offset++;
    if (!tlp->first_be) offset = 0;
    *byte_count = memory_byte_count(tlp->len, tlp->first_be, tlp->last_be);
    *lower_address = (int)(tlp->addr & 0x7C) | offset;
    break;
  }
  case KIND_FETCH_ADD:
  case KIND_SWAP:
    *byte_count = tlp->len * 4;
    *lower_address = 0;
    break;
  case KIND_CAS:
    *byte_count = tlp->len * 2;
    *lower_address = 0;
    break;
  default:
    *byte_count = 4;
    *lower_address = 0;
    break;
  }
}

/* ------------------------------------------------------------------------------------ */
/* Windows and translation */

static int window_size(uint32_t ctrl) {
  int size = (ctrl >> 8) & 0x3F;

  if (!(ctrl & 1) || size < 20 || size > 36) return 0;
  return size;
}

static uint64_t low_mask(int bits) {
  return bits >= 64 ? ~0ull : ((1ull << bits) - 1);
}

/* Returns 1 and the translated address when the request is inside a window of its side */
static int translate(const set_t *set, int side, const port_cfg_t *cfg, const tlp_t *tlp,
                     uint64_t *xaddr, uint32_t *policy) {
  if (tlp->bar_hit & 2) {
    int size = window_size(set->dwin_ctrl[side]);
    uint64_t target = ((uint64_t)set->dwin_hi[side] << 32) | set->dwin_lo[side];

    if (!size || (tlp->addr >> size) != (cfg->bar2 >> size)) return 0;
    *xaddr = (target & ~low_mask(size)) | (tlp->addr & low_mask(size));
    *policy = set->dwin_ctrl[side];
    return 1;
  }
  if ((tlp->bar_hit & 4) && m.model_lut && m.lut_window_en) {
    int size = window_size(set->lwin_ctrl[side]);
    int index;
    uint64_t target;

    if (!size || (tlp->addr >> size) != (cfg->bar4 >> size)) return 0;
    index = (int)((tlp->addr >> (size - 7)) & 0x7F);
    if (!(set->segment[side][index][0] & 1)) return 0;
    target = ((uint64_t)set->segment[side][index][1] << 32) | set->segment[side][index][0];
    *xaddr = (target & ~low_mask(size - 7)) | (tlp->addr & low_mask(size - 7));
    *policy = set->lwin_ctrl[side];
    return 1;
  }
  return 0;
}

static uint64_t range_base(const uint32_t *range) {
  return ((uint64_t)range[1] << 20) | (range[0] >> 12);
}

static uint64_t range_limit(const uint32_t *range) {
  return ((uint64_t)range[3] << 20) | (range[2] >> 12);
}

static int in_secure_range(const set_t *set, uint64_t address) {
  uint64_t page = address >> 12;
  int i;

  for (i = 0; i < 4; i++)
    if ((set->range[i][0] & 1) && page >= range_base(set->range[i]) &&
        page <= range_limit(set->range[i]))
      return 1;
  return 0;
}

/* ------------------------------------------------------------------------------------ */
/* Decision table */

typedef struct {
  const set_t *set;
  const port_cfg_t *in_cfg;
  const port_cfg_t *out_cfg;
  int contained;
  int dest_reset;
  int lock;
  int overflow;
  int receiver_filter;
} context_t;

static void count(outcome_t *out, int port, int counter) {
  out->counters[out->counter_count++] = port * CNT_COUNT + counter;
}

static void complete(outcome_t *out, int status, int err_type) {
  out->kind = OUT_COMPLETE;
  out->cpl_status = status;
  out->err_type = err_type;
}

static uint32_t bar0_read_value(int port, int offset, uint32_t *mask) {
  *mask = 0xFFFFFFFFu;
  if (regs_bar0_mask(offset, mask)) return 0;
  /* The read may execute long after its decision, behind its port's register writes, so the
   * count is checked when the completion leaves, from this floor up (drop_count_check) */
  if (offset == BAR0_DROP_COUNT) {
    long long lo;
    long long hi;

    tally_range(&m.drop_count[port], m.now, &lo, &hi);
    *mask = 0;
    return (uint32_t)lo;
  }
  return 0;
}

static int oneway_mode(const set_t *set) {
  return set->mode & 1;
}

static int oneway_sender(const set_t *set) {
  return (set->mode >> 1) & 1;
}

static void decide_rules(const tlp_t *tlp, const context_t *ctx, outcome_t *out) {
  int port = tlp->port;
  int other = 1 - port;
  int posted = tlp->cls == CLASS_POSTED;
  int oneway = oneway_mode(ctx->set);
  int sender = oneway_sender(ctx->set);
  uint64_t xaddr = 0;
  uint32_t policy = 0;

  /* Rule 1 */
  if (tlp->kind != KIND_MRD && tlp->kind != KIND_MWR) {
    out->rule = 1;
    out->reason = REASON_UNSUPPORTED_TYPE;
    if (!posted) {
      complete(out, CPL_UR, ERR_UNSUPPORTED);
      count(out, port, CNT_UR);
    } else if (!(tlp->kind == KIND_MSG && tlp->msg_code == 0x7F)) {
      out->err_type = ERR_UNSUPPORTED;
      count(out, port, CNT_UR);
    } else {
      out->reason = REASON_NONE;
    }
    return;
  }
  if (tlp->at != 0) {
    out->rule = 1;
    out->reason = REASON_UNSUPPORTED_TYPE;
    if (!posted) complete(out, CPL_UR, ERR_UNSUPPORTED);
    else out->err_type = ERR_UNSUPPORTED;
    count(out, port, CNT_UR);
    return;
  }

  /* Rule 2, for any DW the write covers */
  if (posted && (tlp->bar_hit & 1) && ((oneway && sender == other) || ctx->receiver_filter)) {
    int i;

    for (i = 0; i < tlp->len; i++) {
      int offset = (int)((tlp->addr + 4u * (unsigned)i) & 0x3FFC);

      if (offset == BAR0_DB_RING || (offset >= BAR0_SCRATCH && offset < BAR0_SCRATCH + 64)) {
        out->rule = 2;
        out->reason = REASON_ONEWAY_RECEIVER_BAR0;
        count(out, port, CNT_DROP_POSTED);
        return;
      }
    }
  }

  /* Rule 3 */
  if (tlp->bar_hit & 1) {
    int size_ok = tlp->len == 1 || (tlp->len == 2 && !(tlp->addr & 7));

    out->rule = 3;
    if (!size_ok) {
      out->reason = REASON_BAR0_SIZE;
      if (posted) out->err_type = ERR_UNSUPPORTED;
      else complete(out, CPL_UR, ERR_UNSUPPORTED);
      count(out, port, CNT_UR);
      return;
    }
    if (!posted) {
      int offset = (int)(tlp->addr & 0x3FFC);
      int i;

      complete(out, CPL_SC, 0);
      out->cpl_data = 1;
      for (i = 0; i < tlp->len; i++)
        out->data[i] = bar0_read_value(port, offset + 4 * i, &out->data_mask[i]);
    }
    return;
  }

  /* Rule 4 */
  if (!translate(ctx->set, port, ctx->in_cfg, tlp, &xaddr, &policy)) {
    out->rule = 4;
    out->reason = REASON_OUTSIDE_WINDOW;
    if (posted) out->err_type = ERR_UNSUPPORTED;
    else complete(out, CPL_UR, ERR_UNSUPPORTED);
    count(out, port, CNT_UR);
    return;
  }

  /* Rule 5 */
  if (oneway && sender == port && !posted) {
    out->rule = 5;
    out->reason = REASON_ONEWAY_SENDER_NP;
    complete(out, CPL_CA, ERR_COMPLETER_ABORT);
    count(out, port, CNT_CA);
    return;
  }

  /* Rule 6 */
  if (ctx->dest_reset || !ctx->out_cfg->bme) {
    out->rule = 6;
    out->reason = REASON_DEST_UNAVAILABLE;
    if (posted) {
      count(out, port, CNT_DROP_POSTED);
    } else {
      complete(out, CPL_UR, ERR_UNSUPPORTED);
      count(out, port, CNT_UR);
    }
    return;
  }

  /* Rules 7 to 9 */
  if ((oneway && sender == other) || ctx->receiver_filter || ctx->contained) {
    out->rule = 7;
    out->reason = REASON_ONEWAY_OR_CONTAINED;
  } else if (!((policy >> (posted ? 1 : 2)) & 1)) {
    out->rule = 8;
    out->reason = REASON_POLICY;
  } else if (port == IPN_PORT_HOST && in_secure_range(ctx->set, xaddr) &&
             (!posted || ctx->lock)) {
    out->rule = 9;
    out->reason = REASON_SECURE_RANGE;
  }
  if (out->rule) {
    if (posted) {
      count(out, port, CNT_DROP_POSTED);
    } else {
      complete(out, CPL_CA, ERR_COMPLETER_ABORT);
      count(out, port, CNT_CA);
    }
    return;
  }

  /* Rule 10 */
  out->rule = 10;
  if (posted) {
    out->kind = OUT_FORWARD;
    out->egress = other;
    out->xaddr = xaddr;
    count(out, port, CNT_FWD_POSTED);
  } else if (read_model()) {
    out->kind = OUT_FORWARD;
    out->egress = other;
    out->xaddr = xaddr;
    count(out, port, CNT_FWD_NP);
  } else {
    out->reason = REASON_NO_READ_PATH;
    complete(out, CPL_UR, ERR_UNSUPPORTED);
    count(out, port, CNT_UR);
  }
}

/* A BAR0 write that carries a doorbell ring: it covers DB_RING with some byte enabled */
static int rings_doorbell(const tlp_t *tlp) {
  int i;

  if (!m.doorbell_en || !(tlp->bar_hit & 1) || tlp->cls != CLASS_POSTED) return 0;
  for (i = 0; i < tlp->len; i++) {
    int be = i == 0 ? tlp->first_be : (i == tlp->len - 1 ? tlp->last_be : 0xF);

    if ((int)((tlp->addr + 4u * (unsigned)i) & 0x3FFC) == BAR0_DB_RING && be) return 1;
  }
  return 0;
}

/* The sender of live one-way mode without room: a write that rule 10 forwards, or a doorbell
 * ring, is dropped and counted on the receiver. Every other decision stands. */
static void oneway_overflow(const tlp_t *tlp, outcome_t *out) {
  int receiver = 1 - tlp->port;

  if (out->kind == OUT_FORWARD) {
    out->kind = OUT_DROP;
    out->egress = 0;
    out->xaddr = 0;
    out->counter_count = 1;
  } else if (out->rule == 3 && out->reason == REASON_NONE && rings_doorbell(tlp)) {
    out->no_ring = 1;
  } else {
    return;
  }
  out->reason = REASON_OVERFLOW;
  out->oneway_drop = 1;
  count(out, receiver, CNT_OVERFLOW_DROP);
}

static void decide(const tlp_t *tlp, const context_t *ctx, outcome_t *out) {
  int port = tlp->port;
  int sender_live = oneway_mode(ctx->set) && oneway_sender(ctx->set) == port;

  memset(out, 0, sizeof(*out));
  out->kind = OUT_DROP;
  count(out, port, CNT_RX_TLP);

  /* Credits released for this TLP */
  if (tlp->cls == CLASS_POSTED) {
    out->credits[CRED_PH] = 1;
    out->credits[CRED_PD] = data_credits(tlp);
  } else if (tlp->cls == CLASS_NP) {
    out->credits[CRED_NPH] = 1;
    out->credits[CRED_NPD] = data_credits(tlp);
  }

  /* Receiver overflow. The sender of live one-way mode goes through the table instead. The
   * credits stay owed and leave in order like those of a dropped TLP. */
  if (tlp->cls == CLASS_POSTED && ctx->overflow && !sender_live && tlp->overflow_twoway) {
    out->reason = REASON_OVERFLOW;
    out->err_type = ERR_RECEIVER_OVERFLOW;
    count(out, port, CNT_OVERFLOW);
    goto contain;
  }

  /* A non-posted request beyond the advertised credits, the sender's too. Its credits are
   * released as a dropped request's. */
  if (tlp->cls == CLASS_NP && ctx->overflow) {
    out->reason = REASON_OVERFLOW;
    out->err_type = ERR_RECEIVER_OVERFLOW;
    count(out, port, CNT_OVERFLOW);
    goto contain;
  }

  /* Malformed */
  if (tlp->kind == KIND_RESERVED || tlp->fmt == 4) {
    memset(out->credits, 0, sizeof(out->credits));
    out->reason = REASON_MALFORMED;
    out->err_type = ERR_MALFORMED;
    count(out, port, CNT_MALFORMED);
    goto contain;
  }
  if (malformed_static(tlp) ||
      (tlp->has_data && tlp->len * 4 > mps_bytes(ctx->in_cfg->mps))) {
    out->reason = REASON_MALFORMED;
    out->err_type = ERR_MALFORMED;
    count(out, port, CNT_MALFORMED);
    goto contain;
  }

  /* Completions have no tracker to go to */
  if (tlp->cls == CLASS_CPL) {
    out->reason = REASON_UNEXPECTED_CPL;
    out->err_type = ERR_UNEXPECTED_CPL;
    count(out, port, CNT_UNEXPECTED_CPL);
    goto contain;
  }

  /* Poisoned requests with data */
  if (tlp->has_data && (tlp->ep || tlp->poison)) {
    out->reason = REASON_POISONED;
    out->err_type = ERR_POISONED;
    count(out, port, CNT_POISONED);
    if (tlp->cls == CLASS_NP) {
      out->kind = OUT_COMPLETE;
      out->cpl_status = CPL_UR;
      count(out, port, CNT_UR);
    }
    goto contain;
  }

  decide_rules(tlp, ctx, out);
  if (tlp->cls == CLASS_POSTED && ctx->overflow && sender_live && tlp->overflow_oneway)
    oneway_overflow(tlp, out);

contain:
  if (out->err_type) out->contain = (int)(((m.contain_mask | (1u << 17)) >> out->err_type) & 1);
}

/* ------------------------------------------------------------------------------------ */
/* Expected output of one alternative */

static void contain_enter(int certain, long long at, int type);
static void expect_read(tlp_t *tlp, int choice, int alt, const outcome_t *out);
static void expose_record(posted_t *record, int cause, tally_t *tally, long long cycle, int maybe);
static int skip_posted(posted_t *record, int dry_run);

static void ow_note_record(const tlp_t *tlp, int alt, posted_t *record);

static void expect_posted(tlp_t *tlp, int choice, int alt, const outcome_t *out) {
  posted_t *record = (posted_t *)calloc(1, sizeof(*record));
  int payload_offset = tlp->hdr;

  record->item.seq = tlp->seq;
  record->item.choice = choice;
  record->item.alt = alt;
  record->fate = -1;
  record->ingress = tlp->port;
  record->egress = out->egress;
  record->start = tlp->start;
  record->end = tlp->end;
  record->addr = out->xaddr;
  record->len = tlp->len;
  record->first_be = tlp->first_be;
  record->last_be = tlp->last_be;
  record->tc = tlp->tc;
  record->attr = tlp->attr;
  record->payload = (uint32_t *)malloc((size_t)tlp->len * sizeof(uint32_t));
  memcpy(record->payload, tlp->dw + payload_offset, (size_t)tlp->len * sizeof(uint32_t));
  record->mps_mask = mps_mask_of(cfg_now(out->egress)->mps);
  record->send_deadline = NEVER;
  record->poison_from = NEVER;
  record->stalled_from = NEVER;
  record->last_start = NEVER;
  record->left_at = NEVER;
  record->last_offer = NEVER;

  /* A reset that has already started discards the record at once */
  if (m.reset_last[out->egress] >= tlp->start || m.reset_last[tlp->port] >= tlp->start) {
    int reset_port = m.reset_last[out->egress] >= tlp->start ? out->egress : tlp->port;

    tally_add(&m.counter[reset_port][CNT_RESET_DISCARD], choice, alt, m.now, m.now + EVENT_LATENCY,
              1, 0, 0);
    record->item.done = 1;
    record->reset_hit = 1;
  }
  queue_insert(&m.posted[out->egress], &record->item);
  ow_note_record(tlp, alt, record);

  /* Forwarded under the old Bus Master Enable, it is discarded at egress under the new one */
  if (!record->item.done && !cfg_now(out->egress)->bme) {
    record->bme_hit = 1;
    expose_record(record, FATE_BME, &m.counter[out->egress][CNT_BME_DISCARD], m.now, 0);
  }
}

static void expect_completion(tlp_t *tlp, int choice, int alt, const outcome_t *out) {
  completion_t *cpl = (completion_t *)calloc(1, sizeof(*cpl));
  int byte_count;
  int lower_address;
  int lock = tlp->kind == KIND_MRD_LOCKED;

  completion_fields(tlp, &byte_count, &lower_address);
  cpl->item.seq = tlp->seq;
  cpl->item.choice = choice;
  cpl->item.alt = alt;
  cpl->port = tlp->port;
  cpl->start = tlp->start;
  cpl->end = tlp->end;
  cpl->send_deadline = NEVER;
  cpl->with_data = out->cpl_data;
  cpl->len = out->cpl_data ? tlp->len : 0;
  cpl->header[0] = ((uint32_t)(out->cpl_data ? 2 : 0) << 29) | ((uint32_t)(lock ? 0x0B : 0x0A) << 24) |
                   ((uint32_t)tlp->tag_high << 19) | ((uint32_t)tlp->tc << 20) |
                   ((uint32_t)(tlp->attr & 4) << 16) | ((uint32_t)(tlp->attr & 3) << 12) |
                   (uint32_t)(cpl->len & 0x3FF);
  cpl->header[1] = ((uint32_t)out->cpl_status << 13) | (uint32_t)(byte_count & 0xFFF);
  cpl->header[2] = ((uint32_t)tlp->rid << 16) | ((uint32_t)tlp->tag << 8) |
                   (uint32_t)(lower_address & 0x7F);
  cpl->data[0] = out->data[0];
  cpl->data[1] = out->data[1];
  cpl->data_mask[0] = out->data_mask[0];
  cpl->data_mask[1] = out->data_mask[1];
  cpl->bar0 = out->cpl_data;
  cpl->offset = (int)(tlp->addr & 0x3FFC);
  if (m.reset_last[tlp->port] >= tlp->start) cpl->item.done = 1;
  queue_insert(&m.completions[tlp->port], &cpl->item);
}

static int pending_errors(int port) {
  queue_t *queue = &m.error_queue[port];
  int i;
  int pending = 0;

  for (i = queue->head; i < queue->count; i++)
    if (!queue->slot[i]->done && alt_state(queue->slot[i]->choice, queue->slot[i]->alt) != STATE_DEAD)
      pending++;
  return pending;
}

static error_request_t *expect_error(tlp_t *tlp, int choice, int alt, int type) {
  error_request_t *error = (error_request_t *)calloc(1, sizeof(*error));

  error->item.seq = tlp->seq;
  error->item.choice = choice;
  error->item.alt = alt;
  error->type = type;
  error->end = tlp->end;
  memcpy(error->header, tlp->header, sizeof(error->header));
  if (tlp->hdr == 3) error->header[3] = 0;

  /* The queue is 16 deep and its drain is up to the controller, so near full we cannot tell
   * whether the request was kept. */
  error->optional = pending_errors(tlp->port) >= ERR_QUEUE_DEPTH - 2;

  /* Completions are judged by the tracker, not by translation, so their reports may pass the
   * reports of requests that arrived before them */
  error->unordered = tlp->cls == CLASS_CPL;
  if (m.reset_last[tlp->port] >= tlp->start) error->item.done = 1;
  queue_insert(&m.error_queue[tlp->port], &error->item);
  return error;
}

static void apply_alt(tlp_t *tlp, int choice, int alt) {
  const outcome_t *out = &m.choice[choice].alt[alt];
  long long lo = tlp->start + 1;
  long long hi = tlp->held ? held_until(tlp) + EVENT_LATENCY : tlp->end + EVENT_LATENCY;
  int i;
  int certain = alt_state(choice, alt) == STATE_CERTAIN;

  audit_decision(tlp, choice, alt, lo, hi);
  for (i = 0; i < out->counter_count; i++) {
    int port = out->counters[i] / CNT_COUNT;
    int counter = out->counters[i] % CNT_COUNT;

    if (counter == CNT_RX_TLP && !tlp->lost_possible) continue;
    tally_add(&m.counter[port][counter], choice, alt, lo, hi, 1, 0, held_tag(tlp));
  }

  /* A revisit may still add an alternative to a settled choice, so credit events stay apart
   * from the base until the TLP can no longer be revisited. Folding them earlier counted the
   * credits of such a TLP twice. */
  for (i = 0; i < CRED_COUNT; i++)
    if (out->credits[i])
      tally_add(&m.credit[tlp->port][i], choice, alt, 0, tlp->end + REVISIT_HORIZON,
                out->credits[i], 0, 0);
  if (out->err_type) {
    error_request_t *error = expect_error(tlp, choice, alt, out->err_type);

    error->held = tlp->held;
    error->chained = may_chain(tlp) && out->err_type != ERR_MALFORMED;
    tally_add(&m.irq[IRQ_ERR_HOST + tlp->port], choice, alt, lo, hi, 1, 0, held_tag(tlp));
  }
  if (out->oneway_drop) {
    tally_add(&m.drop_count[1 - tlp->port], choice, alt, lo, hi, 1, 0, 0);
    tally_add(&m.irq[IRQ_OVERFLOW_DROP], choice, alt, lo, hi, 1, 0, 0);
  }
  if (out->kind == OUT_FORWARD && tlp->cls == CLASS_POSTED) expect_posted(tlp, choice, alt, out);
  if (out->kind == OUT_FORWARD && tlp->cls == CLASS_NP) expect_read(tlp, choice, alt, out);
  if (out->kind == OUT_COMPLETE) expect_completion(tlp, choice, alt, out);
  if (out->rule == 3 && tlp->cls == CLASS_POSTED && (out->reason == REASON_NONE || out->no_ring))
    regs_bar0_write(tlp, choice, alt, out->no_ring);
  if (out->contain) {
    int entering = tbool_choices(&m.contained, tlp->start, tlp->end + DECIDE_SLACK) & 1;

    if (entering)
      tally_add(&m.irq[IRQ_CONTAINMENT], choice, alt, lo, hi, 1, !(certain && !(m.contained.after)), 0);
    contain_enter(certain, tlp->end, out->err_type);
  }
}

static int same_outcome(const outcome_t *a, const outcome_t *b) {
  outcome_t left = *a;
  outcome_t right = *b;

  left.rule = right.rule = 0;
  left.reason = right.reason = 0;
  return !memcmp(&left, &right, sizeof(left));
}

/* Rule 6 is evaluated at the decision, and a TLP is counted there. One whose end beat came more
 * than LOST_WINDOW cycles before a reset of its own port must be counted, so the decision, and
 * with it the look at the destination's reset and Bus Master Enable, is no later than that. */
static int dest_reset_choices(const tlp_t *tlp, long long a, long long b) {
  const tbool_t *reset = &m.in_reset[1 - tlp->port];

  /* The flag keeps only its last change, so a window that ended before the last reset began
   * is seen out of reset here */
  if (reset->before && !reset->after && b < m.reset_start[1 - tlp->port]) return 1;
  return tbool_choices(reset, a, b);
}

/* Enumerates every context the decision may have seen and adds the outcomes not yet known */
static void decide_all(tlp_t *tlp) {
  long long a = tlp->start;
  long long b = tlp->end + DECIDE_SLACK;
  const set_t *sets[3];
  int filters[3] = {0, 0, 0};
  const port_cfg_t *in_cfgs[4];
  const port_cfg_t *out_cfgs[4];
  int set_count = 0;
  int in_count;
  int out_count;
  int contained = tbool_choices(&m.contained, a, b);
  int lock = tbool_choices(&m.lock, a, b);
  int dest_reset;
  int other = 1 - tlp->port;
  int first_new;
  int s, i, o, c, r, l, v, k;
  long long out_end = tlp->end + LOST_WINDOW;

  if (tlp->choice >= 0 && m.choice[tlp->choice].observed) return;

  /* A held request sees every context up to its late decision */
  if (held_until(tlp) > b) {
    b = held_until(tlp);
    out_end = b;
    contained = tbool_choices(&m.contained, a, b);
    lock = tbool_choices(&m.lock, a, b);
  }
  dest_reset = dest_reset_choices(tlp, a, out_end);

  /* Live set either side of a flip */
  if (held_set(tlp)) {
    sets[set_count++] = held_set(tlp);
  } else if (b < m.flip_lo) {
    sets[set_count++] = &m.live_before;
  } else if (a > m.flip_hi) {
    sets[set_count++] = &m.live;
  } else {
    sets[set_count++] = &m.live_before;
    sets[set_count++] = &m.live;
  }

  /* Between the drain and the flip of an entering commit, the receiver's filter works on the
   * old set's windows, so a write that only the new set refuses by rule 4 is dropped by rule 7 */
  if (tlp->cls == CLASS_POSTED && tlp->port == m.entry_receiver && a <= m.entry_hi &&
      b >= m.entry_lo) {
    filters[set_count] = 1;
    sets[set_count++] = &m.entry_before;
  }
  in_count = cfg_choices(tlp->port, a, b, in_cfgs, 4);
  out_count = cfg_choices(other, a, out_end, out_cfgs, 4);

  if (tlp->choice < 0) tlp->choice = new_choice();
  first_new = m.choice[tlp->choice].alt_count;
  for (s = 0; s < set_count; s++)
    for (i = 0; i < in_count; i++)
      for (o = 0; o < out_count; o++)
        for (c = 0; c < 2; c++)
          for (r = 0; r < 2; r++)
            for (l = 0; l < 2; l++)
              for (v = 0; v < 2; v++) {
                context_t ctx;
                outcome_t out;
                choice_t *choice;
                int known = 0;

                if (!((contained >> c) & 1) || !((dest_reset >> r) & 1) || !((lock >> l) & 1) ||
                    !((tlp->overflow_choices >> v) & 1))
                  continue;
                ctx.set = sets[s];
                ctx.in_cfg = in_cfgs[i];
                ctx.out_cfg = out_cfgs[o];
                ctx.contained = c;
                ctx.dest_reset = r;
                ctx.lock = l;
                ctx.overflow = v;
                ctx.receiver_filter = filters[s];
                decide(tlp, &ctx, &out);
                choice = &m.choice[tlp->choice];
                for (k = 0; k < choice->alt_count; k++)
                  if (same_outcome(&choice->alt[k], &out)) known = 1;
                if (known) continue;
                if (choice->alt_count == MAX_ALTS) {
                  model_error("port %s cycle %lld: more than %d possible outcomes for one TLP",
                              port_names[tlp->port], tlp->end, MAX_ALTS);
                  continue;
                }
                choice->alt = (outcome_t *)realloc(choice->alt,
                                                   (size_t)(choice->alt_count + 1) * sizeof(out));
                choice->alt[choice->alt_count] = out;
                choice->alive |= 1u << choice->alt_count;
                choice->alt_count++;
              }

  /* Lost in the pipeline by a reset of its own port */
  if (tlp->lost_possible) {
    choice_t *choice = &m.choice[tlp->choice];
    int known = 0;

    for (k = 0; k < choice->alt_count; k++)
      if (choice->alt[k].lost) known = 1;
    if (!known && choice->alt_count == MAX_ALTS) {
      model_error("port %s cycle %lld: more than %d possible outcomes for one TLP",
                  port_names[tlp->port], tlp->end, MAX_ALTS);
    } else if (!known) {
      outcome_t out;

      memset(&out, 0, sizeof(out));
      out.kind = OUT_DROP;
      out.lost = 1;
      choice->alt = (outcome_t *)realloc(choice->alt,
                                         (size_t)(choice->alt_count + 1) * sizeof(out));
      choice->alt[choice->alt_count] = out;
      choice->alive |= 1u << choice->alt_count;
      choice->alt_count++;
    }
  }

  /* Items are placed once every new alternative is known, so certainty is right */
  for (k = first_new; k < m.choice[tlp->choice].alt_count; k++) {
    const outcome_t *out = &m.choice[tlp->choice].alt[k];

    if (m.trace)
      printf("IPN_MODEL TRACE: port %s rx %lld-%lld %s addr 0x%llx len %d: outcome %d rule %d "
             "kind %d error %d to 0x%llx%s%s\n",
             port_names[tlp->port], tlp->start, tlp->end, type_name(tlp->fmt, tlp->type),
             (unsigned long long)tlp->addr, tlp->len, k, out->rule, out->kind, out->err_type,
             (unsigned long long)out->xaddr, out->lost ? " lost" : "", tlp->held ? " held" : "");
    apply_alt(tlp, tlp->choice, k);
  }
}
