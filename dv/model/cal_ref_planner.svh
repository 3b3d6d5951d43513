// Ticks, the feedback state and the plan of each tick

function bit cal_ref_model::tick(longint unsigned cycle, bit [2:0] cell_index, bit [9:0] frame,
                                 bit [6:0] slot, bit [2:0] numerology);
  int unsigned c = cell_index;
  bit [7:0] active_now;
  cal_ref_plan plan;
  if (cycle > last_cycle) last_cycle = cycle;
  last_plan = null;

  // acceptance
  if (startup_busy || c >= num_cells || numerology > 3 ||
      (configured[c] && numerology != active[c].numerology()) || slot >= (10 << numerology)) begin
    tick_errors++;
    set_irq(IrqTickError);
    return 0;
  end
  tick_seq++;
  count(c, CntTicks);
  tick_index[c]++;

  // The feedback step comes first because the block takes it at acceptance, with the settings
  // that are active before this tick's own swap.
  feedback_step(c);
  active_now = cell_active;

  if (pending[c]) begin
    swap_window[c] = 1;
    swap_window_seq[c] = tick_seq;
    swap(c);
  end

  if (!configured[c] || !active_now[c] || active[c].scheduled()) return 1;
  plan = build_plan(c, frame, slot, numerology, active_now);
  if (plan == null) return 1;
  plan.seq = tick_seq;
  plan.accept_cycle = cycle;
  record_plan(plan);
  return 1;
endfunction

function void cal_ref_model::tick_dropped(longint unsigned cycle);
  if (cycle > last_cycle) last_cycle = cycle;
  tick_errors++;
  set_irq(IrqTickError);
endfunction

function void cal_ref_model::feedback_step(int unsigned cell_index);
  cal_ref_bank bank = fb_bank[cell_index];
  longint unsigned key = (tick_index[cell_index] << 3) | cell_index;
  bit do_switch = switch_due.exists(key);
  bit switch_to = do_switch ? switch_due[key] : 1'b0;
  bit do_fallback = fallback_due.exists(key);
  bit do_skip = skip_due.exists(key);
  int unsigned skip_index = do_skip ? skip_due[key] : 0;
  bank.copy_from(active[cell_index]);
  switch_due.delete(key);
  fallback_due.delete(key);
  skip_due.delete(key);

  // group
  if (do_switch) begin
    group[cell_index] = switch_to;
    count(cell_index, CntSwitches);
    if (switch_to) fallback_left[cell_index] = 16'(bank.fallback_timer());
  end else if (do_fallback && group[cell_index]) begin
    group[cell_index] = 0;
    count(cell_index, CntFallbacks);
  end

  // skip
  if (do_skip) begin
    skip_count[cell_index] = 8'(bank.skip_duration(skip_index));
    count(cell_index, CntSkips);
  end
  skipping[cell_index] = skip_count[cell_index] != 0;
  if (skip_count[cell_index] != 0) skip_count[cell_index]--;

  // fallback timer
  if (group[cell_index] && fallback_left[cell_index] != 0) begin
    fallback_left[cell_index]--;
    if (fallback_left[cell_index] == 0)
      fallback_due[((tick_index[cell_index] + 1 + bank.fallback_delay()) << 3) | cell_index] = 1;
  end
endfunction

function cal_ref_plan cal_ref_model::build_plan(int unsigned cell_index, bit [9:0] frame,
                                                bit [6:0] slot, int unsigned numerology,
                                                bit [7:0] active_now);
  cal_ref_bank own = active[cell_index];
  cal_ref_bank bank;
  cal_ref_plan plan;
  longint unsigned a = longint'(frame) * (10 << numerology) + slot;
  longint unsigned period;
  bit [MaxCells-1:0] carriers[NumSets];
  bit [MaxCells-1:0] configured_for[NumSets];
  bit any = 0;
  int unsigned users[$];
  int unsigned pos;
  bit stop;
  int unsigned set_index;
  int unsigned p;
  int unsigned n;
  bit common;
  bit scrambling;
  longint unsigned y;
  int unsigned m_max[NumLevels];
  int unsigned level;
  int unsigned start;
  int unsigned size;
  cal_job_t job;
  cal_job_t set_jobs[$];
  longint unsigned set_cces[$];
  bit set_job_keys[longint unsigned];
  bit set_cce_keys[longint unsigned];
  bit empty_level;
  int unsigned new_cands;
  int unsigned new_cces;
  bit keep;

  // sets that monitor and their carriers
  for (int k = 0; k < NumSets; k++) begin
    carriers[k] = '0;
    configured_for[k] = '0;
    period = own.periodicity(k);
    if (!own.set_enable(k) || own.symbols(k) == 0 || period == 0) continue;
    if (((a % period) + period - (own.offset(k) % period)) % period >= own.duration(k)) continue;
    configured_for[k][cell_index] = 1;
    if (own.group_mask(k)[group[cell_index]] && (own.common(k) || !skipping[cell_index]))
      carriers[k][cell_index] = 1;
    if (!own.common(k) && cross_carrier)
      for (int d = 0; d < num_cells; d++) begin
        if (d == cell_index || !configured[d] || !active[d].scheduled()) continue;
        if (active[d].sched_cell() != cell_index || !active[d].set_enable(k)) continue;
        configured_for[k][d] = 1;
        if (active_now[d] && active[d].group_mask(k)[group[d]] && !skipping[d])
          carriers[k][d] = 1;
      end
    if (carriers[k] != 0) any = 1;
  end
  if (!any) return null;

  // plan order: common sets by index, then user-specific sets by prio
  plan = new(0, cell_index, frame, slot, numerology, 0);
  plan.cand_limit = own.cand_limit();
  plan.cce_limit = own.cce_limit();
  for (int k = 0; k < NumSets; k++) begin
    plan.carriers[k] = carriers[k];
    plan.is_common[k] = own.common(k);
    if (carriers[k] == 0) continue;
    if (own.common(k)) begin
      plan.order.push_back(k);
    end else begin
      pos = 0;
      while (pos < users.size() && own.prio(users[pos]) <= own.prio(k)) pos++;
      users.insert(pos, k);
    end
  end
  foreach (users[i]) plan.order.push_back(users[i]);

  // generate and admit set by set
  stop = 0;
  foreach (plan.order[i]) begin
    set_index = plan.order[i];
    p = own.coreset(set_index);
    n = own.n_cce(p);
    common = own.common(set_index);
    scrambling = own.scrambling_class(set_index);
    y = common ? 0 : hash_y(own.a(p), own.crnti(), own.d(), slot);
    set_jobs.delete();
    set_cces.delete();
    set_job_keys.delete();
    set_cce_keys.delete();
    empty_level = 0;
    new_cands = 0;
    new_cces = 0;

    // the common sets alone decide the overflow
    if (!common && i > 0 && plan.is_common[plan.order[i-1]]) begin
      if (plan.jobs.size() > plan.cand_limit || plan.cces.size() > plan.cce_limit) begin
        plan.common_overflow = 1;
        stop = 1;
      end
    end

    for (int li = 0; li < NumLevels; li++) begin
      m_max[li] = 0;
      for (int d = 0; d < num_cells; d++)
        if (configured_for[set_index][d] && active[d].m(set_index, li) > m_max[li])
          m_max[li] = active[d].m(set_index, li);
    end

    for (int s = 0; s < NumSymbols; s++) begin
      if (!own.symbols(set_index)[s]) continue;
      for (int d = 0; d < num_cells; d++) begin
        if (!carriers[set_index][d]) continue;
        bank = active[d];
        for (int li = 0; li < NumLevels; li++) begin
          level = 1 << li;
          if (bank.m(set_index, li) == 0) continue;
          if (n / level == 0) begin
            empty_level = 1;
            continue;
          end
          for (int unsigned mm = 0; mm < bank.m(set_index, li); mm++) begin
            start = cand_start(y, mm, n, level, m_max[li], common ? 0 : bank.n_ci());
            for (int v = 0; v < 2; v++) begin
              size = (v == 0) ? bank.dci_size0(set_index) : bank.dci_size1(set_index);
              if (v == 1 && size == 0) continue;
              job.cell_index = 3'(cell_index);
              job.carrier = 3'(d);
              job.set = 4'(set_index);
              job.common = common;
              job.coreset = 2'(p);
              job.symbol = 4'(s);
              job.level = 3'(li);
              job.start = 8'(start);
              job.dci_size = 8'(size);
              job.scrambling_class = scrambling;
              job.scrambling_id = scrambling ? 16'(own.scrambling_id(p)) : 16'(own.cell_id());
              job.rnti = scrambling ? 16'(own.crnti()) : 16'd0;
              job.frame = frame;
              job.slot = slot;
              if (!set_job_keys.exists(job_key(job))) begin
                set_job_keys[job_key(job)] = 1;
                set_jobs.push_back(job);
              end
            end
            for (int unsigned cc = start; cc < start + level; cc++)
              if (!set_cce_keys.exists(cce_key(p, s, cc))) begin
                set_cce_keys[cce_key(p, s, cc)] = 1;
                set_cces.push_back(cce_key(p, s, cc));
              end
          end
        end
      end
    end

    foreach (set_jobs[j]) if (!plan.job_index.exists(job_key(set_jobs[j]))) new_cands++;
    foreach (set_cces[j]) if (!plan.cce_index.exists(set_cces[j])) new_cces++;
    keep = common || (!stop && plan.jobs.size() + new_cands <= plan.cand_limit &&
                      plan.cces.size() + new_cces <= plan.cce_limit);

    // Only the sets up to the first drop are sure to reach the hash engine. Later ones may or
    // may not, depending on how far descriptors ran ahead, so their empty levels are unknown.
    if (keep) begin
      plan.kept.push_back(set_index);
      foreach (set_jobs[j])
        if (!plan.job_index.exists(job_key(set_jobs[j]))) plan.add_job(set_jobs[j]);
      foreach (set_cces[j])
        if (!plan.cce_index.exists(set_cces[j])) plan.add_cce(set_cces[j]);
      if (empty_level) plan.level_empty = 1;
    end else begin
      plan.dropped.push_back(set_index);
      foreach (set_jobs[j]) plan.dropped_keys[job_key(set_jobs[j])] = 1;
      if (empty_level) begin
        if (!stop) plan.level_empty = 1;
        else plan.level_empty_maybe = 1;
      end
      stop = 1;
    end
  end

  // a plan of common sets only still checks its overflow
  if (plan.order.size() != 0 && plan.is_common[plan.order[plan.order.size()-1]])
    if (plan.jobs.size() > plan.cand_limit || plan.cces.size() > plan.cce_limit)
      plan.common_overflow = 1;

  plan.kept_cands = plan.jobs.size();
  plan.kept_cces = plan.cces.size();
  return plan;
endfunction

function void cal_ref_model::record_plan(cal_ref_plan plan);
  int unsigned c = plan.cell_index;
  bit stop;
  stamp++;
  plan.record_stamp = stamp;
  if (plan.common_overflow) begin
    overflow_open++;
    cell_overflow_open[c]++;
  end
  if (plan.dropped.size() != 0) cell_dropped_open[c]++;
  count(c, CntPlannedSlots);
  count(c, CntKeptCandidates, plan.kept_cands);
  count(c, CntDroppedSets, plan.dropped.size());
  if (plan.common_overflow) begin
    count(c, CntCommonOverflows);
    events[c][EvCommonOverflow] = 1;
    set_irq(IrqCommonOverflow);
  end
  if (plan.dropped.size() != 0) events[c][EvSetDropped] = 1;
  if (plan.level_empty) begin
    events[c][EvLevelEmpty] = 1;
    events_unknown[c][EvLevelEmpty] = 0;
  end else if (plan.level_empty_maybe && !events[c][EvLevelEmpty]) begin
    events_unknown[c][EvLevelEmpty] = 1;
  end
  last_plan_word[c] = {4'(plan.dropped.size()), 12'(plan.kept_cces), 16'(plan.kept_cands)};

  // the model's own invariants
  if (!plan.common_overflow &&
      (plan.kept_cands > plan.cand_limit || plan.kept_cces > plan.cce_limit))
    mismatch($sformatf("%s: model kept %0d candidates and %0d CCEs over limits %0d and %0d",
                       plan.name(), plan.kept_cands, plan.kept_cces, plan.cand_limit,
                       plan.cce_limit));
  stop = 0;
  foreach (plan.order[o]) begin
    if (plan.is_common[plan.order[o]]) continue;
    if (plan.is_dropped_set(plan.order[o])) stop = 1;
    else if (stop)
      mismatch($sformatf("%s: model keeps set %0d after a dropped set", plan.name(),
                         plan.order[o]));
  end

  plans.push_back(plan);
  last_plan = plan;
  if (!plan.has_output()) begin
    if (deadline < empty_plan_bound) undecided.push_back(plan);
    finalize(plan);
  end
  prune();
endfunction

// A later plan's output at this cycle proves every earlier plan was decided before it.
function void cal_ref_model::resolve_undecided(int unsigned seq, longint unsigned cycle);
  cal_ref_plan plan;
  while (undecided.size() != 0 && undecided[0].seq < seq) begin
    plan = undecided.pop_front();
    if (cycle - plan.accept_cycle > deadline) begin
      late_unknown[plan.cell_index] = 1;
      if (!events[plan.cell_index][EvLatePlan]) events_unknown[plan.cell_index][EvLatePlan] = 1;
      if (!irq_status[IrqLatePlan]) irq_unknown[IrqLatePlan] = 1;
    end
  end
endfunction

function void cal_ref_model::close_swap_windows(int unsigned seq);
  for (int c = 0; c < MaxCells; c++)
    if (swap_window[c] && swap_window_seq[c] <= seq) begin
      swap_window[c] = 0;
      if (swap_window_irq[c]) irq_unknown[IrqCommitRefused] = 0;
      swap_window_irq[c] = 0;
    end
endfunction
