/* Received and transmitted TLPs, error requests, credit releases and the end of test.
 * Compiled as part of ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Received TLPs */

static int posted_in_use(int port, int credit) {
  long long lo;
  long long hi;

  tally_range(&m.credit[port][credit], NEVER, &lo, &hi);
  return (int)(lo - m.released[port][credit]);
}

static void rx_read_completion(tlp_t *tlp);

/* Non-posted credits held by a port as the bridge counts them: the requests of the class
 * whose start beat came earlier, overflows included, less the releases seen up to the start
 * beat of the request being checked. The log keeps the recent releases for that. */
#define NP_HEADERS 32
#define NP_DATA 32
#define NP_LOG 256

static struct {
  long long received[2][2];
  long long released[2][2];
  struct {
    long long cycle;
    int amount[2];
  } log[2][NP_LOG];
  int logged[2];
} npc;

static void np_credit_reset(int port) {
  memset(npc.received[port], 0, sizeof(npc.received[port]));
  memset(npc.released[port], 0, sizeof(npc.released[port]));
  npc.logged[port] = 0;
}

static void np_credit_release(int port, long long cycle, int nph, int npd) {
  int slot = npc.logged[port]++ % NP_LOG;

  npc.log[port][slot].cycle = cycle;
  npc.log[port][slot].amount[0] = nph;
  npc.log[port][slot].amount[1] = npd;
  npc.released[port][0] += nph;
  npc.released[port][1] += npd;
}

static void np_credit_check(tlp_t *tlp) {
  int port = tlp->port;
  int need = data_credits(tlp);
  long long released[2];
  int i;

  released[0] = npc.released[port][0];
  released[1] = npc.released[port][1];
  for (i = npc.logged[port] - 1; i >= 0 && i >= npc.logged[port] - NP_LOG; i--) {
    if (npc.log[port][i % NP_LOG].cycle <= tlp->start) break;
    released[0] -= npc.log[port][i % NP_LOG].amount[0];
    released[1] -= npc.log[port][i % NP_LOG].amount[1];
  }
  if (i >= 0 && i < npc.logged[port] - NP_LOG)
    model_error("port %s cycle %lld: too many releases to count the non-posted credits held",
                port_names[port], tlp->end);
  tlp->np_overflow = npc.received[port][0] - released[0] >= NP_HEADERS ||
                     npc.received[port][1] - released[1] + need > NP_DATA;
  npc.received[port][0] += 1;
  npc.received[port][1] += need;
}

void ipn_model_rx_tlp(int port, long long start_cycle, long long cycle, const uint32_t *dws,
                      int ndw, int bar_hit, int poison) {
  tlp_t *tlp = (tlp_t *)calloc(1, sizeof(*tlp));

  advance(cycle);
  tlp->seq = ++m.seq;
  tlp->port = port;
  tlp->start = start_cycle;
  tlp->end = cycle;
  tlp->ndw = ndw > MAX_TLP_DW ? MAX_TLP_DW : ndw;
  tlp->dw = (uint32_t *)calloc((size_t)(tlp->ndw > 4 ? tlp->ndw : 4), sizeof(uint32_t));
  memcpy(tlp->dw, dws, (size_t)tlp->ndw * sizeof(uint32_t));
  tlp->bar_hit = bar_hit;
  tlp->poison = poison;
  tlp->choice = -1;
  decode(tlp);
  check_releases(port, start_cycle);

  tally_add(&m.counter[port][CNT_RX_TLP], -1, 0, start_cycle + 1, cycle + EVENT_LATENCY, 1, 0,
            (int)tlp->seq);

  /* Completions for pieces go to the tracker unless they are malformed */
  if (read_model() && tlp->cls == CLASS_CPL && !malformed_static(tlp) &&
      !(tlp->has_data && tlp->len * 4 > mps_bytes(cfg_now(port)->mps))) {
    rx_read_completion(tlp);
    free(tlp->dw);
    free(tlp);
    return;
  }

  /* A posted TLP beyond the credits we advertised may or may not find room. The pacer of
   * one-way mode does not look at the queue, so there the room follows the queue itself. */
  tlp->overflow_choices = 1;
  if (tlp->cls == CLASS_POSTED) {
    int ph = posted_in_use(port, CRED_PH) + 1;
    int pd = posted_in_use(port, CRED_PD) + data_credits(tlp);

    tlp->overflow_twoway = ph > 64 || pd > 1024;
    ow_rx_posted(tlp);
    if (tlp->overflow_twoway || tlp->overflow_oneway) tlp->overflow_choices = 3;
  } else if (tlp->cls == CLASS_NP) {
    np_credit_check(tlp);
    if (tlp->np_overflow) tlp->overflow_choices = 2;
  }

  if (m.recent_count == m.recent_capacity) {
    m.recent_capacity = m.recent_capacity ? 2 * m.recent_capacity : 64;
    m.recent = (tlp_t **)realloc(m.recent, (size_t)m.recent_capacity * sizeof(tlp_t *));
  }
  m.recent[m.recent_count++] = tlp;
  hold_check(tlp);
  decide_all(tlp);
  if (tlp->cls == CLASS_POSTED) ow_rx_added(tlp);
  settle_revisits();
}

/* ------------------------------------------------------------------------------------ */
/* Transmitted TLPs, dispatch */

/* A TX stream carries one TLP at a time, so once a TLP starts after a write's deadline no piece
 * of that write can follow, and its discard is settled */
static void settle_deadlines(int port, long long start) {
  queue_t *queue = &m.posted[port];
  int i;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->send_deadline < start) skip_posted(record, 0);
  }
  queue_trim(queue);
}

int ipn_model_tx_tlp(int port, long long start_cycle, long long cycle, const uint32_t *dws,
                     int ndw, int poison) {
  int fmt;
  int type;
  int status = -1;

  advance(cycle);
  if (ndw < 3) {
    model_error("port %s cycle %lld: TLP of %d DWs leaves the bridge", port_names[port], cycle, ndw);
    return IPN_MODEL_MISMATCH;
  }
  fmt = (dws[0] >> 29) & 7;
  type = (dws[0] >> 24) & 0x1F;
  if (type == 0x0A || type == 0x0B) {
    int handled = 0;

    if (read_model()) status = tx_read_return(port, start_cycle, cycle, dws, ndw, poison, &handled);
    if (!handled) status = tx_completion(port, start_cycle, cycle, dws, ndw, poison);
  } else if (type == 0x00 && (fmt == 2 || fmt == 3)) {
    status = regs_tx_msix(port, start_cycle, dws, ndw, poison);
    if (status < 0) status = tx_posted(port, start_cycle, cycle, dws, ndw, poison);
  } else if (type == 0x00 && (fmt == 0 || fmt == 1) && read_model()) {
    status = tx_read_piece(port, start_cycle, cycle, dws, ndw);
  }
  m.last_tx_start[port] = start_cycle;
  settle_deadlines(port, start_cycle);
  if (status >= 0) return status;
  model_error("port %s cycle %lld: the bridge sends a TLP it never sends in this build",
              port_names[port], cycle);
  print_header("seen", dws, ndw, poison);
  return IPN_MODEL_MISMATCH;
}

void ipn_model_tx_offer(int port, long long cycle, const uint32_t *header) {
  advance(cycle);
  posted_offer(port, cycle, header);
}

/* ------------------------------------------------------------------------------------ */
/* Error requests */

int ipn_model_err_req(int port, long long cycle, int type, const uint32_t *header) {
  queue_t *queue = &m.error_queue[port];
  int i;
  error_request_t *first = NULL;

  advance(cycle);
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s cycle %lld: error request type %d for header %08x %08x %08x\n",
           port_names[port], cycle, type, header[0], header[1], header[2]);
  tally_add(&m.counter[port][CNT_ERR_SENT], -1, 0, cycle, cycle + 4, 1, 0, 0);
  if (read_model() && float_match(port, type, header)) return IPN_MODEL_OK;
  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    error_request_t *error = (error_request_t *)queue->slot[i];
    int state = alt_state(error->item.choice, error->item.alt);

    if (error->item.done || state == STATE_DEAD) continue;
    if (!first) first = error;
    if (error->type == type && !memcmp(error->header, header, sizeof(error->header))) {
      error_request_t *passed = NULL;
      int j;

      /* A held request may be decided after later TLPs of its port, except after a later
       * request that waits behind it. An optional request that is passed tells nothing of its
       * outcome: a full queue or a reset of the port may have discarded it after the decision
       * was counted. */
      for (j = queue->head; j < i && !error->unordered; j++) {
        error_request_t *earlier = (error_request_t *)queue->slot[j];

        if (earlier->item.done || alt_state(earlier->item.choice, earlier->item.alt) == STATE_DEAD)
          continue;
        if (earlier->unordered) continue;
        if (earlier->held && !error->chained) continue;
        if (!earlier->optional && choice_drop(earlier->item.choice, earlier->item.alt)) continue;
        if (earlier->held && !earlier->optional) {
          if (!passed) passed = earlier;
          continue;
        }
        earlier->item.done = 1;
      }
      choice_keep(error->item.choice, error->item.alt);
      error->item.done = 1;
      queue_trim(queue);
      if (!passed) return IPN_MODEL_OK;
      model_error("port %s cycle %lld: error request passes that of an earlier request it waits "
                  "behind", port_names[port], cycle);
      print_header("earlier header", passed->header, 4, 0);
      print_header("seen header", header, 4, 0);
      return IPN_MODEL_MISMATCH;
    }
    if (state == STATE_CERTAIN && !error->optional && !error->unordered && !error->held &&
        type != ERR_UNEXPECTED_CPL &&
        !(type == ERR_POISONED && error->type != ERR_POISONED))
      break;
  }

  model_error("port %s cycle %lld: error request type %d does not match", port_names[port], cycle,
              type);
  if (first) {
    printf("  expected type %d\n", first->type);
    print_header("expected header", first->header, 4, 0);
  } else {
    printf("  expected: no error request on this port\n");
  }
  print_header("seen header", header, 4, 0);
  if (first && first->type == type && alt_state(first->item.choice, first->item.alt) == STATE_CERTAIN)
    first->item.done = 1;
  return IPN_MODEL_MISMATCH;
}

/* ------------------------------------------------------------------------------------ */
/* Credit releases */

void ipn_model_rx_release(int port, long long cycle, int ph, int pd, int nph, int npd) {
  int amount[CRED_COUNT];
  int i;

  advance(cycle);
  amount[CRED_PH] = ph;
  amount[CRED_PD] = pd;
  amount[CRED_NPH] = nph;
  amount[CRED_NPD] = npd;
  for (i = 0; i < CRED_COUNT; i++) m.released[port][i] += amount[i];
  if (nph || npd) np_credit_release(port, cycle, nph, npd);
  ow_release(port, cycle, ph, pd);
  if (m.release_checks[port] == 64) check_releases(port, NEVER);
  m.release_check[port][m.release_checks[port]].cycle = cycle;
  memcpy(m.release_check[port][m.release_checks[port]].released, m.released[port],
         sizeof(m.released[port]));
  m.release_checks[port]++;
}

/* ------------------------------------------------------------------------------------ */
/* End of test */

int ipn_model_final_check(long long cycle) {
  int errors_before;
  int port;
  int i;

  advance(cycle);
  errors_before = m.errors;

  /* Commits seen going live through the interrupt */
  if (m.live_count)
    printf("PERF reconfig_cycles commits=%lld worst=%lld drained=%lld worst_after_read=%lld\n",
           m.live_count, m.live_worst, m.drained_count, m.drained_worst);

  for (port = 0; port < 2; port++) {
    queue_t *queue = &m.posted[port];

    for (i = queue->head; i < queue->count; i++) {
      posted_t *record = (posted_t *)queue->slot[i];

      if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
        continue;
      if (skip_posted(record, 0)) continue;
      model_error("port %s: write from cycle %lld to 0x%llx never left (%d of %d DWs sent)",
                  port_names[port], record->start, (unsigned long long)record->addr, record->sent,
                  record->len);
    }
    queue = &m.completions[port];
    for (i = queue->head; i < queue->count; i++) {
      completion_t *cpl = (completion_t *)queue->slot[i];

      if (cpl->item.done || alt_state(cpl->item.choice, cpl->item.alt) == STATE_DEAD) continue;
      if (cpl->send_deadline != NEVER || choice_drop(cpl->item.choice, cpl->item.alt)) continue;
      model_error("port %s: completion for the request of cycle %lld never left", port_names[port],
                  cpl->start);
      print_header("expected", cpl->header, 3, 0);
    }
    queue = &m.error_queue[port];
    for (i = queue->head; i < queue->count; i++) {
      error_request_t *error = (error_request_t *)queue->slot[i];

      if (error->item.done || alt_state(error->item.choice, error->item.alt) == STATE_DEAD) continue;
      if (error->optional || choice_drop(error->item.choice, error->item.alt)) continue;
      model_error("port %s: error request type %d never came", port_names[port], error->type);
      print_header("expected header", error->header, 4, 0);
    }
  }

  for (port = 0; port < 2; port++) {
    check_releases(port, NEVER);
    for (i = 0; i < CRED_COUNT; i++) {
      long long lo;
      long long hi;

      tally_range(&m.credit[port][i], NEVER, &lo, &hi);
      if (m.released[port][i] < lo || m.released[port][i] > hi)
        model_error("port %s: %lld %s credits released at the end, expected %lld to %lld",
                    port_names[port], m.released[port][i], credit_names[i], lo, hi);
    }
  }

  read_final_check();
  if (read_model()) tags_final_check();
  regs_final_check();
  ow_final_check();
  audit_final();
  printf("IPN_MODEL: AXI reads predicted exactly %lld, by range %lld, with bits masked %lld\n",
         m.reads_exact, m.reads_ranged, m.reads_masked);
  printf("IPN_MODEL: TLPs cut off by a port reset %lld\n", m.cuts);
  printf("IPN_MODEL: final check at cycle %lld, %d errors in total, %d found now\n", cycle,
         m.errors, m.errors - errors_before);
  return m.errors;
}

int ipn_model_error_count(void) {
  return m.errors;
}

int ipn_model_open_reads(void) {
  return read_open_count();
}

void ipn_model_settle(long long cycle) {
  int port;
  int i;

  advance(cycle);
  for (port = 0; port < 2; port++) {
    queue_t *queue = &m.posted[port];

    for (i = queue->head; i < queue->count; i++) skip_posted((posted_t *)queue->slot[i], 0);
    queue_trim(queue);
  }
}
