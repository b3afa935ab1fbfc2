/* Containment, life cycle, port resets and config changes. Compiled as part of
 * ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Containment */

static void contain_enter(int certain, long long at, int type) {
  int was_contained = m.contained.after;

  if (m.contained.after && m.contained.before) return;
  if (!m.contained.after) m.contain_type = type;
  m.revisit_needed = 1;
  if (certain) {
    if (!m.contained.after) tbool_set(&m.contained, 1, at, at + CONTAIN_SLACK);
    if (!was_contained) read_contain(at);
  } else {
    if (!was_contained) {
      read_loosen();
      tags_flush(at);
    }
    /* The containing error may not have happened, so the state stays open until a read of
     * CONTAIN_STATUS or an exit settles it. */
    m.contained.before = 0;
    m.contained.after = 1;
    if (m.contained.lo > at || m.contained.hi < at) m.contained.lo = at;
    m.contained.hi = NEVER;
  }
}

/* ------------------------------------------------------------------------------------ */
/* Life cycle */

static void free_queue(queue_t *queue, int posted) {
  int i;

  for (i = 0; i < queue->count; i++) {
    if (posted) free(((posted_t *)queue->slot[i])->payload);
    free(queue->slot[i]);
  }
  queue->head = 0;
  queue->count = 0;
}

static void reset_state(long long cycle) {
  int port;
  int i;

  for (port = 0; port < 2; port++) {
    for (i = 0; i < CNT_COUNT; i++) tally_reset(&m.counter[port][i]);
    for (i = 0; i < CRED_COUNT; i++) {
      tally_reset(&m.credit[port][i]);
      m.released[port][i] = 0;
    }
    np_credit_reset(port);
    m.release_checks[port] = 0;
    tally_reset(&m.drop_count[port]);
    free_queue(&m.posted[port], 1);
    free_queue(&m.completions[port], 0);
    free_queue(&m.error_queue[port], 0);
  }
  for (i = 0; i < IRQ_COUNT; i++) tally_reset(&m.irq[i]);
  for (i = 0; i < m.recent_count; i++) {
    free(m.recent[i]->dw);
    free(m.recent[i]);
  }
  m.recent_count = 0;
  memset(&m.shadow, 0, sizeof(m.shadow));
  memset(&m.live, 0, sizeof(m.live));
  memset(&m.live_before, 0, sizeof(m.live_before));
  m.flip_lo = -NEVER;
  m.flip_hi = -NEVER;
  m.commit_pending = 0;
  m.last_refused = 0;
  m.epoch = 0;
  m.commits_done = 0;
  m.written = 0;
  m.affected = 0;
  m.oneway_entry = 0;
  memset(&m.entry_before, 0, sizeof(m.entry_before));
  m.entry_receiver = 0;
  m.entry_tag = 0;
  m.entry_lo = -NEVER;
  m.entry_hi = -NEVER;
  m.flip_known = 0;
  for (i = 0; i < HOLD_HISTORY; i++) m.flip_history[i] = -NEVER;
  m.chain_tag[0] = m.chain_tag[1] = 0;
  m.chain_sure[0] = m.chain_sure[1] = 0;
  m.irq_watched = 0;
  m.irq_level = 0;
  for (port = 0; port < 2; port++) {
    m.last_from_other[port] = -NEVER;
    m.last_retire[port] = -NEVER;
    m.last_outcome[port] = -NEVER;
  }

  /* A commit cut short by the reset never counts */
  m.counted_tag = m.commit_tag;
  memset(&m.lock, 0, sizeof(m.lock));
  m.lock.lo = m.lock.hi = -NEVER;
  memset(&m.contained, 0, sizeof(m.contained));
  m.contained.lo = m.contained.hi = -NEVER;
  m.contain_type = 0;
  m.cpl_timeout = 10000;
  m.tick_div = 425;
  m.pacer_credits = 0x00040004;
  m.pacer_interval = 256;
  m.contain_mask = 0x00460000;
  m.irq_enable = 0;
  m.read_check.pending = 0;
  read_reset_all();
  tags_reset_all(cycle);
  regs_reset_all();
  ow_reset_all();
  audit_reset();
  (void)cycle;
}

void ipn_model_init(int lut_window_en, int doorbell_en, int read_path_en) {
  int port;

  memset(&m, 0, sizeof(m));
  m.lut_window_en = lut_window_en;
  m.doorbell_en = doorbell_en;
  m.read_path_en = read_path_en;
  m.trace = getenv("IPN_MODEL_TRACE") != NULL;
  m.now = 0;
  tags_init();
  for (port = 0; port < 2; port++) {
    m.cfg_count[port] = 1;
    m.cfg[port][0].cycle = -NEVER;
    m.reset_first[port] = NEVER;
    m.reset_last[port] = -NEVER;
    m.cut_start[port] = NEVER;
    m.last_tx_start[port] = -NEVER;
    m.in_reset[port].lo = m.in_reset[port].hi = -NEVER;
  }
  reset_state(0);
}

void ipn_model_set_features(int lut_window, int doorbell, int read_path) {
  m.model_lut = lut_window;
  m.model_read = read_path;

  regs_enable(doorbell);
}

void ipn_model_global_reset(long long cycle) {
  advance(cycle);
  reset_state(cycle);
  m.cut_start[0] = m.cut_start[1] = NEVER;
}

/* Opens a cause that may discard a forwarded write before all of it has left. The counter event
 * happens only if the write was forwarded and then discarded for that cause. */
static void expose_record(posted_t *record, int cause, tally_t *tally, long long cycle, int maybe) {
  long long hi = cause == FATE_RESET ? cycle + EVENT_LATENCY : NEVER;

  if (record->fate < 0) {
    record->fate = new_choice();
    m.choice[record->fate].alt_count = FATE_COUNT;
    m.choice[record->fate].alive = 1u << FATE_SENT;
  }
  m.choice[record->fate].alive |= 1u << cause;
  tally_add_if(tally, record->item.choice, record->item.alt, record->fate, cause, cycle, hi, 1,
               maybe);
}

static int tally_remove_tag(tally_t *tally, int tag, int *maybe) {
  int i;

  for (i = 0; i < tally->count; i++) {
    if (tally->event[i].tag != tag) continue;
    *maybe = tally->event[i].maybe;
    tally->event[i] = tally->event[--tally->count];
    return 1;
  }
  return 0;
}

/* A TLP whose end beat came in the last LOST_WINDOW cycles before its own port's reset may vanish
 * without a count or report. Its RX_TLP count then follows its outcomes. The specification does not
 * say what the reset does to a request still waiting in the commit hold, so such a request may
 * vanish as well. */
static void lose_recent(int port, long long cycle) {
  int i;

  for (i = 0; i < m.recent_count; i++) {
    tlp_t *tlp = m.recent[i];
    int maybe = 0;
    int k;

    if (tlp->port != port || tlp->lost_possible || tlp->choice < 0) continue;
    if ((tlp->end < cycle - LOST_WINDOW || tlp->end >= cycle) &&
        !(tlp->held && tlp->end < cycle && held_until(tlp) >= cycle))
      continue;
    if (m.choice[tlp->choice].observed) continue;
    tlp->lost_possible = 1;
    if (!tally_remove_tag(&m.counter[port][CNT_RX_TLP], (int)tlp->seq, &maybe)) continue;
    for (k = 0; k < m.choice[tlp->choice].alt_count; k++)
      tally_add(&m.counter[port][CNT_RX_TLP], tlp->choice, k, tlp->start + 1,
                tlp->end + EVENT_LATENCY, 1, maybe, 0);
  }
}

/* A posted TLP cut off by its own port's reset may already have been discarded by a reset of
 * the other port, which releases its credits before the end beat. Its credits are then allowed,
 * but not required, in the releases before the cut. */
void ipn_model_rx_cut(int port, long long start_cycle, long long cycle, uint32_t dw0) {
  int type = (int)((dw0 >> 24) & 0x1F);
  int has_data = (int)((dw0 >> 30) & 1);
  int length = (int)(dw0 & 0x3FF);
  int posted = (type == 0 && has_data) || (type & 0x18) == 0x10;

  advance(cycle);
  m.cut_start[port] = start_cycle;
  m.cuts++;
  if (posted) {
    int pd = has_data ? ((length ? length : 1024) + 3) / 4 : 0;

    if (ow_rx_cut(port, start_cycle, cycle, 1, pd)) {
      tally_add(&m.credit[port][CRED_PH], -1, 0, start_cycle, NEVER, 1, 1, 0);
      if (pd) tally_add(&m.credit[port][CRED_PD], -1, 0, start_cycle, NEVER, pd, 1, 0);
    }
  }
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s TLP from cycle %lld cut off by the reset in cycle %lld\n",
           port_names[port], start_cycle, cycle);
}

void ipn_model_port_reset(int port, long long cycle) {
  queue_t *queue;
  int i;

  advance(cycle);
  ow_port_reset(port, cycle);
  m.reset_last[port] = cycle;
  if (m.reset_first[port] == NEVER) {
    if (m.trace) printf("IPN_MODEL TRACE: port %s reset from cycle %lld\n", port_names[port], cycle);
    m.reset_first[port] = cycle;
    m.reset_start[port] = cycle;
    tbool_set(&m.in_reset[port], 1, cycle, cycle);
    lose_recent(port, cycle);

    /* A TLP that the reset cut off halfway counts its start beat, unless that came in the
     * window in which the pipeline may lose it. It is never decided, so it counts in no other
     * counter. */
    if (m.cut_start[port] != NEVER)
      tally_add(&m.counter[port][CNT_RX_TLP], -1, 0, m.cut_start[port] + 1, cycle + EVENT_LATENCY,
                1, m.cut_start[port] >= cycle - LOST_WINDOW, 0);
  }
  m.cut_start[port] = NEVER;

  /* Register writes are judged against the queues as they were before this reset */
  regs_reset_port(port, cycle);

  /* Posted records through the port whose first beat had not left. The oldest write toward the
   * port may have been leaving when its TX stream went into reset, and a write that had started
   * there is abandoned, so for these two the discard count is left open. */
  for (i = 0; i < 2; i++) {
    int maybe_leaving = i == port;
    int head = i != port && cycle == m.reset_first[port];
    int j;

    queue = &m.posted[i];
    for (j = queue->head; j < queue->count; j++) {
      posted_t *record = (posted_t *)queue->slot[j];
      int toward = record->egress == port;

      if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
        continue;
      if (record->ingress != port && !toward) continue;
      if (record->start > cycle || record->reset_hit) {
        if (toward) maybe_leaving = 0;
        continue;
      }
      record->reset_hit = 1;
      if (record->send_deadline > cycle) record->send_deadline = cycle;
      if (!toward) record->poison_from = cycle;

      /* The next piece of the oldest write may already be offered to a stalled TX stream. Its
       * first beat is accepted later, and it is then finished poisoned. */
      if (head) record->stalled_from = cycle;
      head = 0;
      expose_record(record, FATE_RESET, &m.counter[port][CNT_RESET_DISCARD], cycle,
                    toward && (record->sent > 0 || maybe_leaving));
      if (toward && record->sent > 0) skip_posted(record, 0);
      if (toward) maybe_leaving = 0;
    }
  }

  /* Local completions and error requests of the port */
  queue = &m.completions[port];
  for (i = queue->head; i < queue->count; i++) {
    completion_t *cpl = (completion_t *)queue->slot[i];

    if (!cpl->item.done && cpl->send_deadline == NEVER) cpl->send_deadline = cycle;
  }
  /* A TLP that ended in the LOST_WINDOW cycles before the reset may still be in the pipeline
   * rather than queued, and its request then comes after the reset */
  queue = &m.error_queue[port];
  for (i = queue->head; i < queue->count; i++) {
    error_request_t *error = (error_request_t *)queue->slot[i];

    if (error->end >= m.reset_first[port] - LOST_WINDOW && error->end < m.reset_first[port])
      error->optional = 1;
    else
      error->item.done = 1;
  }

  /* Credit state restarts */
  check_releases(port, cycle);
  m.release_checks[port] = 0;
  for (i = 0; i < CRED_COUNT; i++) {
    tally_reset(&m.credit[port][i]);
    m.released[port][i] = 0;
  }
  np_credit_reset(port);
  tags_port_reset(port, cycle);
  if (cycle == m.reset_first[port]) {
    read_port_reset(port, cycle);
    revisit();
  }
  settle_revisits();
}

void ipn_model_set_cfg(int port, long long cycle, int bus, int device, long long bar0_base,
                       long long bar2_base, long long bar4_base, int mps, int mrrs,
                       int bus_master_en, int msix_en, int msix_mask) {
  port_cfg_t cfg;
  const port_cfg_t *before;
  int i;

  advance(cycle);
  memset(&cfg, 0, sizeof(cfg));
  cfg.bus = bus;
  cfg.device = device;
  cfg.bar0 = (uint64_t)bar0_base;
  cfg.bar2 = (uint64_t)bar2_base;
  cfg.bar4 = (uint64_t)bar4_base;
  cfg.mps = mps;
  cfg.mrrs = mrrs;
  cfg.bme = bus_master_en ? 1 : 0;
  cfg.msix_en = msix_en;
  cfg.msix_mask = msix_mask;
  before = cfg_now(port);
  read_cfg_change(port, before, &cfg, cycle);

  /* Bus Master Enable falling exposes every queued write toward the port */
  if (before->bme && !cfg.bme) {
    queue_t *queue = &m.posted[port];

    for (i = queue->head; i < queue->count; i++) {
      posted_t *record = (posted_t *)queue->slot[i];

      if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
        continue;
      if (record->bme_hit || record->reset_hit) continue;
      record->bme_hit = 1;
      expose_record(record, FATE_BME, &m.counter[port][CNT_BME_DISCARD], cycle, 0);
    }
  }

  /* MPS values a waiting write may be split at */
  {
    queue_t *queue = &m.posted[port];

    for (i = queue->head; i < queue->count; i++)
      ((posted_t *)queue->slot[i])->mps_mask |= mps_mask_of(mps);
  }

  if (m.trace)
    printf("IPN_MODEL TRACE: port %s cycle %lld config bus %d device %d mps %d bme %d\n",
           port_names[port], cycle, bus, device, mps, bus_master_en);
  if (m.cfg_count[port] == CFG_HISTORY) {
    memmove(&m.cfg[port][0], &m.cfg[port][1], (CFG_HISTORY - 1) * sizeof(cfg_entry_t));
    m.cfg_count[port]--;
  }
  m.cfg[port][m.cfg_count[port]].cycle = cycle;
  m.cfg[port][m.cfg_count[port]].cfg = cfg;
  m.cfg_count[port]++;
  revisit();
}
