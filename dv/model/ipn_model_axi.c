/* AXI register map. Compiled as part of ipn_model.c. */

/* ------------------------------------------------------------------------------------ */
/* Management registers */

static uint32_t *set_register(set_t *set, int offset, uint32_t *write_mask, uint32_t *read_mask) {
  *read_mask = 0xFFFFFFFFu;
  if (offset < 0x80) {
    int side = offset >= 0x40;
    int field = offset & 0x3F;

    switch (field) {
    case 0x00:
      *write_mask = 0x3F07;
      return &set->dwin_ctrl[side];
    case 0x08:
      *write_mask = 0xFFFFFFFFu;
      *read_mask = 0xFFF00000u;
      return &set->dwin_lo[side];
    case 0x0C:
      *write_mask = 0xFFFFFFFFu;
      return &set->dwin_hi[side];
    case 0x10:
      *write_mask = 0x3F07;
      return &set->lwin_ctrl[side];
    default:
      return NULL;
    }
  }
  if (offset == 0x80) {
    *write_mask = 3;
    return &set->mode;
  }
  if (offset >= 0x90 && offset < 0xD0) {
    int range = (offset - 0x90) / 16;
    int word = ((offset - 0x90) % 16) / 4;

    *write_mask = (word == 0) ? 0xFFFFF001u : (word == 2) ? 0xFFFFF000u : 0xFFFFFFFFu;
    return &set->range[range][word];
  }
  return NULL;
}

static int segments_present(void) {
  return m.lut_window_en && m.model_lut;
}

void ipn_model_irq(long long cycle, int level) {
  int rose = level && !m.irq_level;

  advance(cycle);
  m.irq_level = level;

  /* With only the commit-done interrupt enabled, irq rises in the cycle after the flip, which
   * is the first cycle in which the commit no longer runs */
  if (rose && m.irq_watched && m.irq_enable == 1 && m.commit_pending && !m.commit_refused &&
      !m.flip_known) {
    flip_seen(cycle - 1);
    settle_commit(cycle);
  }
}

long long ipn_model_commits_live(void) {
  return m.live_count;
}

long long ipn_model_commit_worst(void) {
  return m.live_worst;
}

static int counter_register(int addr, int *port, int *index) {
  if (addr < REG_COUNTERS || addr >= REG_COUNTERS + 0x100) return 0;
  *port = (addr - REG_COUNTERS) / 0x80;
  *index = ((addr - REG_COUNTERS) % 0x80) / 4;
  return *index < CNT_COUNT;
}

int ipn_model_axi_write(long long cycle, int addr, int data, int strb) {
  uint32_t value = (uint32_t)data;
  int port;
  int index;

  advance(cycle);
  commit_counts();
  addr &= 0xFFFC;
  if ((strb & 0xF) != 0xF) return 2;

  if (counter_register(addr, &port, &index)) {
    tally_clear(&m.counter[port][index], cycle);
    return 0;
  }
  if (addr >= REG_SHADOW && addr < REG_SHADOW + 0x100) {
    uint32_t write_mask;
    uint32_t read_mask;
    uint32_t *field = set_register(&m.shadow, addr - REG_SHADOW, &write_mask, &read_mask);

    if (!field) return 0;
    if (m.commit_pending) return 2;
    *field = value & write_mask;
    note_shadow_write(addr - REG_SHADOW);
    return 0;
  }
  if (addr >= REG_SEGMENTS && addr < REG_SEGMENTS + 0x800) {
    int side = (addr - REG_SEGMENTS) / 0x400;
    int segment = ((addr - REG_SEGMENTS) % 0x400) / 8;
    int word = (addr / 4) & 1;

    if (!segments_present()) return 0;
    if (m.commit_pending) return 2;
    m.shadow.segment[side][segment][word] = value & (word ? 0xFFFFFFFFu : 0xFFFFE001u);
    m.written |= 2 << (2 * side);
    return 0;
  }

  switch (addr) {
  case REG_COMMIT:
    if (m.commit_pending) return 2;
    if (value & 1) start_commit(cycle);
    return 0;
  case REG_LOCK:
    if ((value & 1) && !m.lock.after) {
      tbool_set(&m.lock, 1, cycle, cycle + 2);
      revisit();
    }
    return 0;
  case REG_CPL_TIMEOUT:
    value &= 0xFFFF;
    m.cpl_timeout = value < 50 ? 50 : value > 50000 ? 50000 : value;
    return 0;
  case REG_TICK_DIV:
    m.tick_div = value & 0x3FF;
    return 0;
  case REG_PACER_CREDITS:
    ow_credits_write(cycle, m.pacer_credits, value & 0x00FFF0FFu);
    m.pacer_credits = value & 0x00FFF0FFu;
    return 0;
  case REG_PACER_INTERVAL:
    m.pacer_interval = value & 0xFFFF;
    ow_interval_write(cycle);
    return 0;
  case REG_CONTAIN_STATUS:
    if ((value & 1) && (m.contained.after || m.contained.before)) {
      tbool_set(&m.contained, 0, cycle, cycle + 2);
      m.contained.before = 1;
      revisit();
    }
    return 0;
  case REG_CONTAIN_MASK:
    m.contain_mask = value;
    return 0;
  case REG_IRQ_STATUS: {
    int bit;

    for (bit = 0; bit < IRQ_COUNT; bit++)
      if ((value >> bit) & 1) tally_clear(&m.irq[bit], cycle);
    return 0;
  }
  case REG_IRQ_ENABLE:
    m.irq_enable = value & 0xFF;
    return 0;
  default:
    return 0;
  }
}

/* Predicts a read; a tally whose value is not settled is checked later against its range */
static void predict_tally(tally_t *tally, long long cycle, int addr, int *data, int *mask) {
  long long lo;
  long long hi;

  tally_range(tally, cycle, &lo, &hi);
  *data = (int)(uint32_t)lo;
  *mask = -1;
  if (lo == hi) m.reads_exact++;
  else m.reads_ranged++;
  if (lo != hi) {
    *mask = 0;
    m.read_check.pending = 1;
    m.read_check.addr = addr;
    m.read_check.lo = lo;
    m.read_check.hi = hi;
    m.read_check.fixed_mask = 0;
  }
}

int ipn_model_axi_read(long long cycle, int addr, int *data, int *mask) {
  int port;
  int index;
  uint32_t value = 0;
  uint32_t known = 0xFFFFFFFFu;

  advance(cycle);
  commit_counts();
  addr &= 0xFFFC;
  m.read_check.pending = 0;

  if (counter_register(addr, &port, &index)) {
    predict_tally(&m.counter[port][index], cycle, addr, data, mask);
    return 0;
  }
  if (addr >= REG_SHADOW && addr < REG_SHADOW + 0x100) {
    uint32_t write_mask;
    uint32_t *field = set_register(&m.shadow, addr - REG_SHADOW, &write_mask, &known);

    value = field ? *field : 0;
  } else if (addr >= REG_LIVE && addr < REG_LIVE + 0x100) {
    uint32_t write_mask;
    uint32_t *field = set_register(&m.live, addr - REG_LIVE, &write_mask, &known);
    uint32_t *before = set_register(&m.live_before, addr - REG_LIVE, &write_mask, &known);

    value = field ? *field : 0;
    if (field && m.commit_pending) known &= ~(*field ^ *before);
  } else if (addr >= REG_SEGMENTS && addr < REG_SEGMENTS + 0x800) {
    int side = (addr - REG_SEGMENTS) / 0x400;
    int segment = ((addr - REG_SEGMENTS) % 0x400) / 8;
    int word = (addr / 4) & 1;

    value = segments_present() ? m.shadow.segment[side][segment][word] : 0;
  } else {
    switch (addr) {
    case REG_ID:
      value = 0x49504E31u;
      break;
    case REG_BUILD:
      value = (uint32_t)((m.lut_window_en ? 1 : 0) | (m.doorbell_en ? 2 : 0) |
                         (m.read_path_en ? 4 : 0) | (1 << 8));
      break;
    case REG_COMMIT_STATUS:
      value = (uint32_t)((m.last_refused << 1) | (m.epoch << 2) | (m.commits_done << 16));
      if (m.commit_pending) known = 0x0000FFF8u;
      break;
    case REG_LOCK:
      value = (uint32_t)m.lock.after;
      break;
    case REG_CPL_TIMEOUT:
      value = m.cpl_timeout;
      break;
    case REG_TICK_DIV:
      value = m.tick_div;
      break;
    case REG_PACER_CREDITS:
      value = m.pacer_credits;
      break;
    case REG_PACER_INTERVAL:
      value = m.pacer_interval;
      break;
    case REG_CONTAIN_STATUS: {
      int state = tbool_choices(&m.contained, cycle - 1, cycle - 1);

      /* The type field after an exit is not defined, so it is only checked while contained */
      if (state == 3) known = 0;
      else if (state == 2) value = (uint32_t)(1 | (m.contain_type << 8));
      else known = 0xFFFFE0FFu;
      break;
    }
    case REG_CONTAIN_MASK:
      value = m.contain_mask | (1u << 17);
      break;
    case REG_IRQ_STATUS: {
      int bit;

      for (bit = 0; bit < IRQ_COUNT; bit++) {
        long long lo;
        long long hi;

        if (bit == IRQ_LOG_NOT_EMPTY || bit == IRQ_LOG_DROPPED) {
          known &= ~(1u << bit);
          continue;
        }
        tally_range(&m.irq[bit], cycle, &lo, &hi);
        if (lo > 0) value |= 1u << bit;
        else if (hi > 0) known &= ~(1u << bit);
      }
      break;
    }
    case REG_IRQ_ENABLE:
      value = m.irq_enable;
      break;
    case REG_LOG_STATUS:
    case REG_TIME_US:
      known = 0;
      break;
    default:
      if (addr >= REG_LOG_DATA && addr < REG_LOG_DATA + 32) known = 0;
      break;
    }
  }
  *data = (int)(value & known);
  *mask = (int)known;
  if (known == 0xFFFFFFFFu) m.reads_exact++;
  else m.reads_masked++;
  if (known != 0xFFFFFFFFu) {
    m.read_check.pending = 1;
    m.read_check.addr = addr;
    m.read_check.lo = -1;
    m.read_check.hi = -1;
    m.read_check.fixed_mask = known;
    m.read_check.fixed_value = value & known;
  }
  return 0;
}

void ipn_model_axi_read_result(long long cycle, int addr, int data) {
  uint32_t value = (uint32_t)data;

  advance(cycle);
  addr &= 0xFFFC;

  /* Counter ranges */
  if (m.read_check.pending && m.read_check.addr == addr && m.read_check.lo >= 0) {
    int port;
    int index;
    const char *name = counter_register(addr, &port, &index) ? counter_names[index] : "";

    if ((long long)value < m.read_check.lo || (long long)value > m.read_check.hi)
      model_error("AXI cycle %lld: register 0x%04x %s read %u, expected %lld to %lld", cycle, addr,
                  name, value, m.read_check.lo, m.read_check.hi);
    else if (m.trace)
      printf("IPN_MODEL TRACE: AXI cycle %lld register %s read %u, allowed %lld to %lld\n", cycle,
             name, value, m.read_check.lo, m.read_check.hi);
  }
  m.read_check.pending = 0;

  if (addr == REG_LOG_STATUS) audit_status_read(cycle, value);

  /* What a read tells about the commit and containment */
  if (addr == REG_COMMIT_STATUS && m.commit_pending && !(value & 1)) {
    settle_commit(cycle);
    commit_counts();
    if (((value >> 1) & 1) != (uint32_t)m.last_refused || ((value >> 2) & 1) != (uint32_t)m.epoch ||
        (value >> 16) != (uint32_t)m.commits_done)
      model_error("AXI cycle %lld: COMMIT_STATUS 0x%08x after the commit, expected refused %d epoch "
                  "%d commits %d",
                  cycle, value, m.last_refused, m.epoch, m.commits_done);
  }
  if (addr == REG_CONTAIN_STATUS && m.contained.hi == NEVER && cycle > m.contained.lo) {
    m.contained.after = (int)(value & 1);
    m.contained.hi = cycle;
    if (value & 1) m.contain_type = (int)((value >> 8) & 0x1F);
  }
}
