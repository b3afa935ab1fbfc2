/* One-way mode: the releases around a flip out of the mode, the drain before entry and
 * the hooks. Compiled as part of ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Flip out of the mode */

/* Every alternative of every TLP that started by at is settled */
static int ow_settled(int port, long long at) {
  int i;

  for (i = 0; i < ow.entries[port]; i++) {
    const ow_entry_t *entry = ow.entry[port][i];
    int k;

    if (entry->start > at) break;
    if (entry->choice < 0 || popcount(m.choice[entry->choice].alive) != 1) return 0;
    for (k = 0; k < m.choice[entry->choice].alt_count; k++) {
      const posted_t *record = entry->record[k];

      if (!alt_alive(entry->choice, k) || !record || record->fate < 0) continue;
      if (popcount(m.choice[record->fate].alive) != 1) return 0;
    }
  }
  return 1;
}

/* With the trace on, the TLPs behind a failed bound */
static void ow_dump(int port, long long at) {
  long long ahead_hi = -NEVER;
  int ahead_held = 0;
  int i;

  if (!m.trace) return;
  for (i = 0; i < ow.entries[port]; i++) {
    const ow_entry_t *entry = ow.entry[port][i];
    long long entry_hi;
    int certain = entry->choice >= 0;
    int flushed;
    int k;

    if (entry->start > at) break;
    ahead_hi = ahead_with_folded(entry, ahead_hi);
    entry_hi = entry_hold_hi(entry, ahead_hi);
    flushed = ow_flushed(1 - port, entry->start, at);
    for (k = 0; entry->choice >= 0 && k < m.choice[entry->choice].alt_count; k++) {
      const outcome_t *out = &m.choice[entry->choice].alt[k];
      const posted_t *record = entry->record[k];
      long long hi = alt_hold_hi(entry, k, ahead_hi);
      int holds = alt_holds(entry, k, at, ahead_held, flushed);

      if (!alt_alive(entry->choice, k)) continue;
      if (!holds) certain = 0;
      if (hi < at - 200) continue;
      printf("IPN_MODEL TRACE:   TLP %lld-%lld alternative %d of %d rule %d kind %d credits %d/%d "
             "holds %d until %lld", entry->start, entry->end, k, popcount(m.choice[entry->choice].alive),
             out->rule, hold_kind(out), out->credits[CRED_PH], out->credits[CRED_PD], holds, hi);
      if (record)
        printf(", record sent %d of %d, last piece %lld to %lld, fate %d", record->sent, record->len,
               record->last_start, record->left_at, record->fate);
      printf("\n");
    }
    if (entry_hi > ahead_hi) ahead_hi = entry_hi;
    if (certain) ahead_held = 1;
  }
}

static void judge_bounds(int port, long long at, const char *what) {
  static const char *const names[2] = {"PH", "PD"};
  long long released[2];
  ow_sum_t sum;
  int c;

  released_through(port, at, released);
  ow_sum(port, at, &sum);
  for (c = 0; c < 2; c++) {
    long long upper = sum.recv_hi[c] - sum.hold_lo[c];

    if (released[c] > upper)
      ow_fault(port, FAULT_ABOVE, "port %s cycle %lld: %lld %s credits released in total %s, but "
               "only %lld were received and not held by queued records", port_names[port], at,
               released[c], names[c], what, upper);
    if (released[c] < sum.free_lo[c])
      ow_fault(port, FAULT_BELOW, "port %s cycle %lld: %lld %s credits released in total %s, but "
               "%lld belong to TLPs that have left the queue", port_names[port], at, released[c],
               names[c], what, sum.free_lo[c]);
    if (released[c] > upper || released[c] < sum.free_lo[c]) ow_dump(port, at);
  }
}

/* At the flip the queue must cover every credit the sender holds, and in the cycle after it
 * every owed credit not held by a queued record is released */
static void judge_exit(int port, long long flip) {
  static const char *const names[2] = {"PH", "PD"};
  long long at_flip[2];
  long long after[2];
  ow_sum_t before;
  ow_sum_t next;
  int c;

  ow.exits_judged++;
  released_through(port, flip, at_flip);
  released_through(port, flip + 1, after);
  ow_sum(port, flip, &before);
  ow_sum(port, flip + 1, &next);
  for (c = 0; c < 2; c++) {
    long long upper = next.recv_hi[c] - next.hold_lo[c];

    if (at_flip[c] > before.recv_hi[c] - before.hold_lo[c])
      model_error("port %s cycle %lld: flip out of one-way mode while queued records held %lld %s "
                  "credits and the sender was owed only %lld", port_names[port], flip,
                  before.hold_lo[c], names[c], before.recv_hi[c] - at_flip[c]);
    if (after[c] > upper || after[c] < before.free_lo[c])
      model_error("port %s cycle %lld: %lld %s credits released in the cycle after the flip out of "
                  "one-way mode, expected %lld to %lld", port_names[port], flip + 1,
                  after[c] - at_flip[c], names[c], before.free_lo[c] - at_flip[c],
                  upper - at_flip[c]);
    if (after[c] > upper || after[c] < before.free_lo[c] ||
        at_flip[c] > before.recv_hi[c] - before.hold_lo[c])
      ow_dump(port, flip);
  }
}

/* After the flip the releases follow the records until those of the mode have all left */
static void ow_exits(int port, long long upto, int force) {
  int i;
  int kept = 0;

  for (i = 0; i < ow.exit_count[port]; i++) {
    ow_exit_t *exit = &ow.exits[port][i];
    long long limit = exit->stop < upto ? exit->stop : upto;
    int done = 0;
    int k;

    if (!exit->judged) {
      if (exit->flip + 1 > limit) {
        ow.exits[port][kept++] = *exit;
        continue;
      }
      if (!force && !ow_settled(port, exit->flip + 1) && m.now < exit->flip + OW_SETTLE_LIMIT) {
        ow.exits[port][kept++] = *exit;
        continue;
      }
      judge_exit(port, exit->flip);
      exit->judged = 1;
      exit->next = exit->flip + 2;
    }
    for (k = release_index(port, exit->next); k < ow.releases[port]; k++) {
      if (ow.release[port][k].cycle > limit) break;
      judge_bounds(port, ow.release[port][k].cycle, "after the flip out of one-way mode");
    }
    if (limit >= exit->next) exit->next = limit + 1;

    /* Done once every TLP of the mode has surely left its entry */
    {
      ow_sum_t sum;

      ow_sum(port, exit->flip, &sum);
      if (sum.free_by < limit) {
        if (sum.free_by > exit->flip + 1)
          judge_bounds(port, sum.free_by, "once the records of the mode left");
        done = 1;
      }
      if (exit->stop <= upto || force) done = 1;
    }
    if (!done) ow.exits[port][kept++] = *exit;
  }
  ow.exit_count[port] = kept;
}

/* ------------------------------------------------------------------------------------ */
/* Flip into the mode */

/* Before the flip every read has ended with its outcome sent and every piece has retired, and
 * nothing from the receiver is left toward the sender */
static void ow_entry_checks(int sender, long long flip, int exact) {
  int receiver = 1 - sender;
  queue_t *queue;
  int port;
  int tag;
  int i;

  ow.entries_judged++;
  if (exact && m.last_from_other[sender] > flip)
    model_error("port %s cycle %lld: a TLP from port %s left after the flip into one-way mode in "
                "cycle %lld", port_names[sender], m.last_from_other[sender], port_names[receiver],
                flip);
  for (port = 0; port < 2; port++) {
    if (exact && m.last_retire[port] > flip)
      model_error("port %s cycle %lld: a read piece retired after the flip into one-way mode in "
                  "cycle %lld", port_names[port], m.last_retire[port], flip);
    if (exact && m.last_outcome[port] > flip)
      model_error("port %s cycle %lld: a read outcome left after the flip into one-way mode in "
                  "cycle %lld", port_names[port], m.last_outcome[port], flip);
  }

  if (read_model()) {
    for (port = 0; port < 2; port++) {
      queue = &rp.reads[port];
      for (i = queue->head; i < queue->count; i++) {
        read_t *read = (read_t *)queue->slot[i];
        int state = read_state(read);

        if (state == STATE_DEAD || read->finished || read->discarded) continue;
        /* A read that may have waited in the commit hold and sent nothing was held, also when
         * a reset of the other port would have ended it as a forwarded read, because the entry
         * waits for every outcome to be sent */
        if (state == STATE_POSSIBLE && read->issued == 0 && read->returned == 0 &&
            choice_drop(read->item.choice, read->item.alt))
          continue;
        model_error("port %s cycle %lld: flip into one-way mode while the read of cycle %lld had "
                    "not ended (%d of %d DWs issued, %d returned)", port_names[port], flip,
                    read->start, read->issued, read->len, read->returned);
      }
    }

    /* A piece past the start of its timeout window may have timed out */
    for (port = 0; port < 2; port++)
      for (tag = 0; tag < TAGS; tag++) {
        const piece_t *piece = rp.live[port][tag];

        if (!piece || piece->tie_choice >= 0 || flip >= piece->deadline_lo) continue;
        model_error("port %s cycle %lld: flip into one-way mode while the piece with tag %d issued "
                    "in cycle %lld had not retired", port_names[port], flip, tag, piece->issued);
      }
  }

  queue = &m.posted[sender];
  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
      continue;
    if (skip_posted(record, 1)) {
      skip_posted(record, 0);
      continue;
    }
    model_error("port %s cycle %lld: flip into one-way mode while the write from port %s of cycle "
                "%lld was still queued (%d of %d DWs sent)", port_names[sender], flip,
                port_names[receiver], record->start, record->sent, record->len);
  }
  queue_trim(queue);
  regs_entry_flip(sender, flip);
}

/* ------------------------------------------------------------------------------------ */
/* Hooks */

static void ow_commit_start(long long cycle, int refused) {
  int live_on = oneway_mode(&m.live);
  int shadow_on = oneway_mode(&m.shadow);
  int turned = live_on && shadow_on && oneway_sender(&m.live) != oneway_sender(&m.shadow);
  int leaving = live_on && (!shadow_on || turned) ? oneway_sender(&m.live) : -1;
  int entering = shadow_on && (!live_on || turned) ? oneway_sender(&m.shadow) : -1;

  ow.leaving = -1;
  ow.entering = -1;
  if (leaving >= 0) {
    /* The pacer stops as the COMMIT write takes effect, at the end of its cycle, so a tick of
     * that cycle still shows in the next one. It restarts its interval if the commit is
     * refused. */
    ow_judge(leaving, m.now - OW_DEFER, NEVER);
    ow_close(leaving, SEG_PACE, cycle + 1);
    if (refused) ow_open(leaving, SEG_PACE, cycle + 2, 0, 0);
    else ow_open(leaving, SEG_SILENT, cycle + 2, 0, 0);
  }
  if (refused) return;
  ow.leaving = leaving;
  ow.entering = entering;
  if (m.trace && (leaving >= 0 || entering >= 0))
    printf("IPN_MODEL TRACE: commit in cycle %lld leaves one-way mode of %s, enters that of %s\n",
           cycle, leaving >= 0 ? port_names[leaving] : "none",
           entering >= 0 ? port_names[entering] : "none");
}

static void ow_flip(long long flip, int exact) {
  int interval = m.pacer_interval ? (int)m.pacer_interval : 1;
  int i;

  if (ow.leaving >= 0) {
    int port = ow.leaving;
    ow_segment_t *silent = ow_open_segment(port, SEG_SILENT);

    if (silent) silent->until = exact ? flip : silent->from - 1;
    if (exact && ow.exit_count[port] < OW_EXITS) {
      ow_exit_t *exit = &ow.exits[port][ow.exit_count[port]++];

      exit->flip = flip;
      exit->judged = 0;
      exit->next = flip + 2;
      exit->stop = NEVER;
    }
  }
  if (ow.entering >= 0) {
    int port = ow.entering;

    for (i = 0; i < ow.exit_count[port]; i++)
      if (ow.exits[port][i].stop > flip) ow.exits[port][i].stop = flip;
    ow_close(port, SEG_PACE, flip);
    ow_open(port, SEG_PACE, flip + 1, exact, flip + interval);

    /* A reset of the sender in the flip cycle, reported ahead of irq, restarts the interval of
     * the pacer just opened */
    if (ow.reset_at[port] >= flip) {
      ow_segment_t *pace = ow_open_segment(port, SEG_PACE);

      if (pace) {
        pace->from = ow.reset_at[port] + 1;
        pace->next = ow.reset_at[port] + 1;
        pace->anchored = 0;
      }
    }
    ow_entry_checks(port, flip, exact);
  }
  ow.leaving = -1;
  ow.entering = -1;
}

static void ow_interval_write(long long cycle) {
  int port;

  for (port = 0; port < 2; port++) {
    if (!ow_open_segment(port, SEG_PACE)) continue;
    ow_close(port, SEG_PACE, cycle);
    ow_open(port, SEG_PACE, cycle + 1, 0, 0);
  }
}

static void ow_credits_write(long long cycle, uint32_t before, uint32_t after) {
  if (ow.cap_count == OW_CAPS) {
    memmove(&ow.caps[0], &ow.caps[1], (OW_CAPS - 1) * sizeof(ow.caps[0]));
    ow.cap_count--;
  }
  ow.caps[ow.cap_count].cycle = cycle;
  ow.caps[ow.cap_count].before = before;
  ow.caps[ow.cap_count].after = after;
  ow.cap_count++;
}

/* A reset of the port clears the owed count and restarts the pacer's interval */
static void ow_port_reset(int port, long long cycle) {
  ow_segment_t *pace;

  if (cycle != ow.reset_at[port] + 1) {
    ow_judge(port, cycle - 1, m.cut_start[port]);
    ow_exits(port, cycle - 1, 1);
    ow.exit_count[port] = 0;
    pace = ow_open_segment(port, SEG_PACE);
    if (pace) {
      pace->until = cycle - 1;
      ow_open(port, SEG_PACE, cycle + 1, 0, 0);
    }
  }
  pace = ow_open_segment(port, SEG_PACE);
  if (pace && pace->from <= cycle) {
    pace->from = cycle + 1;
    pace->next = cycle + 1;
    pace->anchored = 0;
  }
  if (cycle == ow.reset_at[port] + 1 && ow.reset_count[port]) {
    ow.resets[port][ow.reset_count[port] - 1].last = cycle;
  } else {
    if (ow.reset_count[port] == ow.reset_capacity[port]) {
      ow.reset_capacity[port] = ow.reset_capacity[port] ? 2 * ow.reset_capacity[port] : 16;
      ow.resets[port] = (ow_reset_t *)realloc(
          ow.resets[port], (size_t)ow.reset_capacity[port] * sizeof(ow_reset_t));
    }
    ow.resets[port][ow.reset_count[port]].first = cycle;
    ow.resets[port][ow.reset_count[port]].last = cycle;
    ow.reset_count[port]++;
  }
  ow.reset_at[port] = cycle;
  ow_clear_port(port);
}

/* Entries and releases that no judgement can need any more are folded away */
static void ow_prune(int port) {
  long long oldest = m.now - OW_DEFER - LONGEST_TLP;
  long long ahead_hi = -NEVER;
  long long folded_hi = -NEVER;
  int kept = 0;
  int i;
  int index;

  for (i = 0; i < ow.segments[port]; i++) {
    ow_segment_t *segment = &ow.segment[port][i];

    if (segment->next <= segment->until && segment->next < oldest) oldest = segment->next;
  }
  for (i = 0; i < ow.exit_count[port]; i++) {
    long long from = ow.exits[port][i].judged ? ow.exits[port][i].flip : ow.exits[port][i].flip - 1;

    if (from < oldest) oldest = from;
  }
  oldest -= 2;

  for (i = 0; i < ow.segments[port]; i++) {
    ow_segment_t *segment = &ow.segment[port][i];

    if (segment->until != NEVER && segment->next > segment->until) continue;
    ow.segment[port][kept++] = *segment;
  }
  ow.segments[port] = kept;

  kept = 0;
  for (i = 0; i < ow.entries[port]; i++) {
    ow_entry_t *entry = ow.entry[port][i];
    long long lo[2];
    long long hi[2];
    long long entry_hi;
    int gone;

    ahead_hi = ahead_with_folded(entry, ahead_hi);
    entry_hi = entry_hold_hi(entry, ahead_hi);
    gone = entry->choice >= 0 && entry->end + DECIDE_SLACK < oldest &&
           popcount(m.choice[entry->choice].alive) == 1 && entry_hi < oldest;
    if (entry_hi > ahead_hi) ahead_hi = entry_hi;
    if (gone) {
      entry_credits(entry, lo, hi);
      gone = lo[0] == hi[0] && lo[1] == hi[1];
    }

    /* The bound of a folded entry stays with the next entry kept, so the drops behind it are
     * still held one cycle past it */
    if (gone) {
      folded_hi = ahead_with_folded(entry, folded_hi);
      if (entry_hi > folded_hi) folded_hi = entry_hi;
      ow.base[port][0] += lo[0];
      ow.base[port][1] += lo[1];
      free(entry);
      continue;
    }
    entry->ahead_hi = ahead_with_folded(entry, folded_hi);
    folded_hi = -NEVER;
    ow.entry[port][kept++] = entry;
  }
  ow.entries[port] = kept;
  if (folded_hi > ow.folded_hi[port]) ow.folded_hi[port] = folded_hi;

  index = release_index(port, oldest);
  if (index > 0) {
    ow.release_base[port][0] = ow.release[port][index - 1].total[0];
    ow.release_base[port][1] = ow.release[port][index - 1].total[1];
    memmove(&ow.release[port][0], &ow.release[port][index],
            (size_t)(ow.releases[port] - index) * sizeof(ow_release_t));
    ow.releases[port] -= index;
  }
}

static void ow_advance(void) {
  int port;

  for (port = 0; port < 2; port++) {
    ow_judge(port, m.now - OW_DEFER, NEVER);
    if (ow.exit_count[port]) ow_exits(port, m.now - OW_DEFER, 0);
  }
  if (m.now >= ow.pruned_at + OW_PRUNE_EVERY) {
    ow.pruned_at = m.now;
    for (port = 0; port < 2; port++) ow_prune(port);
  }
}

static void ow_final_check(void) {
  int port;
  int kind;

  for (port = 0; port < 2; port++) {
    ow_judge(port, m.now, NEVER);
    ow_exits(port, m.now, 1);
    for (kind = 0; kind < FAULT_KINDS; kind++)
      if (ow.faults[port][kind] > OW_PRINTED)
        printf("IPN_MODEL: port %s: %lld more one-way release errors like the last one printed "
               "of their kind\n", port_names[port], ow.faults[port][kind] - OW_PRINTED);
  }
  printf("IPN_MODEL: one-way: %lld cycles paced, %lld pacer ticks judged, %lld exits and %lld "
         "entries checked\n", ow.paced, ow.ticks, ow.exits_judged, ow.entries_judged);
}
