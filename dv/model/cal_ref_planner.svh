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
  if (refused_open[cell_index] && swap_window[cell_index] &&
      (refused_bank[cell_index].delays != active[cell_index].delays ||
       refused_bank[cell_index].skip_durations != active[cell_index].skip_durations))
    hazard($sformatf("tick of cell %0d before its refused swap was seen", cell_index));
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
  cal_ref_plan plan;
  longint unsigned a = longint'(frame) * (10 << numerology) + slot;
  longint unsigned period;
  bit [MaxCells-1:0] carriers[NumSets];
  bit [MaxCells-1:0] configured_for[NumSets];
  bit any = 0;
  int unsigned users[$];
  int unsigned pos;
  index_list_t carrier_order;
  int unsigned d;
  int unsigned set_index;
  bit common;
  bit stop;
  bit overflow_checked;
  bit judged;
  bit keep;
  cal_job_t part_jobs[$];
  longint unsigned part_cces[$];
  bit empty_level;
  bit cand_keys[longint unsigned];
  bit cce_keys[longint unsigned];
  int unsigned new_cands;
  int unsigned new_cces;
  cal_part_t part;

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
      for (int c = 0; c < num_cells; c++) begin
        if (c == cell_index || !configured[c] || !active[c].scheduled()) continue;
        if (active[c].sched_cell() != cell_index || !active[c].set_enable(k)) continue;
        configured_for[k][c] = 1;
        if (active_now[c] && active[c].group_mask(k)[group[c]] && !skipping[c])
          carriers[k][c] = 1;
      end
    if (carriers[k] != 0) any = 1;
  end
  if (!any) return null;

  // plan order: common sets by index, then user-specific sets by prio
  plan = new(0, cell_index, frame, slot, numerology, 0);
  for (int k = 0; k < NumSets; k++) begin
    plan.carriers[k] = carriers[k];
    plan.is_common[k] = own.common(k);
    if (carriers[k] == 0) continue;
    plan.taking_part |= carriers[k];
    if (own.common(k)) begin
      plan.order.push_back(k);
    end else begin
      pos = 0;
      while (pos < users.size() && own.prio(users[pos]) <= own.prio(k)) pos++;
      users.insert(pos, k);
    end
  end
  foreach (users[i]) plan.order.push_back(users[i]);

  // Carrier by carrier, each on its own totals and its own cell's limits. The plan's jobs and CE
  // requests are the union of the kept parts, in generation order of their first candidate.
  carrier_order = plan.carrier_list();
  foreach (carrier_order[ci]) begin
    d = carrier_order[ci];
    plan.cand_limit[d] = active[d].cand_limit();
    plan.cce_limit[d] = active[d].cce_limit();
    cand_keys.delete();
    cce_keys.delete();
    stop = 0;
    overflow_checked = d != cell_index;

    foreach (plan.order[i]) begin
      set_index = plan.order[i];
      if (!carriers[set_index][d]) continue;
      common = own.common(set_index);

      // the own carrier's common parts alone decide the overflow
      if (!common && !overflow_checked) begin
        overflow_checked = 1;
        if (cand_keys.num() > plan.cand_limit[d] || cce_keys.num() > plan.cce_limit[d]) begin
          plan.common_overflow = 1;
          stop = 1;
        end
      end

      generate_part(plan, d, set_index, configured_for[set_index], part_jobs, part_cces,
                    empty_level);
      new_cands = 0;
      new_cces = 0;
      foreach (part_jobs[j]) if (!cand_keys.exists(job_key(part_jobs[j]))) new_cands++;
      foreach (part_cces[j]) if (!cce_keys.exists(part_cces[j])) new_cces++;
      judged = !common && !stop;
      keep = common || (judged && cand_keys.num() + new_cands <= plan.cand_limit[d] &&
                        cce_keys.num() + new_cces <= plan.cce_limit[d]);
      part.set = set_index;
      part.carrier = d;
      part.common = common;
      part.kept = keep;
      part.rolled_back = judged && !keep;
      plan.parts.push_back(part);

      // Only the parts of a carrier up to its first drop are sure to reach the hash engine.
      // Later ones may or may not, depending on how far descriptors ran ahead, so their empty
      // levels are unknown.
      if (keep) begin
        foreach (part_jobs[j]) begin
          cand_keys[job_key(part_jobs[j])] = 1;
          if (!plan.job_index.exists(job_key(part_jobs[j]))) plan.add_job(part_jobs[j]);
        end
        foreach (part_cces[j]) begin
          cce_keys[part_cces[j]] = 1;
          if (!plan.cce_index.exists(part_cces[j])) plan.add_cce(part_cces[j]);
        end
        if (empty_level) plan.level_empty = 1;
      end else begin
        plan.carrier_drops[d]++;
        if (judged) plan.rolled_back[d] = 1;
        foreach (part_jobs[j]) plan.dropped_keys[job_key(part_jobs[j])] = 1;
        if (empty_level) begin
          if (judged) plan.level_empty = 1;
          else plan.level_empty_maybe = 1;
        end
        stop = 1;
      end
    end

    // a carrier of common parts only still checks its overflow
    if (!overflow_checked &&
        (cand_keys.num() > plan.cand_limit[d] || cce_keys.num() > plan.cce_limit[d]))
      plan.common_overflow = 1;
    plan.carrier_cands[d] = cand_keys.num();
    plan.carrier_cces[d] = cce_keys.num();
  end
  return plan;
endfunction

// One set part: first symbol ascending, then L, then m, then the DCI sizes. Duplicates within
// the part are merged.
function void cal_ref_model::generate_part(cal_ref_plan plan, int unsigned carrier,
                                           int unsigned set_index,
                                           bit [MaxCells-1:0] configured_for,
                                           output cal_job_t jobs[$],
                                           output longint unsigned cces[$],
                                           output bit empty_level);
  cal_ref_bank own = active[plan.cell_index];
  cal_ref_bank bank = active[carrier];
  int unsigned p = own.coreset(set_index);
  int unsigned n = own.n_cce(p);
  bit common = own.common(set_index);
  bit scrambling = own.scrambling_class(set_index);
  longint unsigned y = common ? 0 : hash_y(own.a(p), own.crnti(), own.d(), plan.slot);
  int unsigned m_max[NumLevels];
  int unsigned level;
  int unsigned start;
  int unsigned size;
  cal_job_t job;
  bit job_keys[longint unsigned];
  bit cce_keys[longint unsigned];
  jobs.delete();
  cces.delete();
  empty_level = 0;

  for (int li = 0; li < NumLevels; li++) begin
    m_max[li] = 0;
    for (int c = 0; c < num_cells; c++)
      if (configured_for[c] && active[c].m(set_index, li) > m_max[li])
        m_max[li] = active[c].m(set_index, li);
  end

  for (int s = 0; s < NumSymbols; s++) begin
    if (!own.symbols(set_index)[s]) continue;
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
          job.cell_index = 3'(plan.cell_index);
          job.carrier = 3'(carrier);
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
          job.frame = plan.frame;
          job.slot = plan.slot;
          if (!job_keys.exists(job_key(job))) begin
            job_keys[job_key(job)] = 1;
            jobs.push_back(job);
          end
        end
        for (int unsigned cc = start; cc < start + level; cc++)
          if (!cce_keys.exists(cce_key(p, s, cc))) begin
            cce_keys[cce_key(p, s, cc)] = 1;
            cces.push_back(cce_key(p, s, cc));
          end
      end
    end
  end
endfunction

function void cal_ref_model::record_plan(cal_ref_plan plan);
  int unsigned c = plan.cell_index;
  index_list_t carrier_order = plan.carrier_list();
  int unsigned d;
  bit stop;
  bit scheduled_drop = 0;
  cal_outcome_t outcome;
  stamp++;
  plan.record_stamp = stamp;
  count(c, CntPlannedSlots);
  if (plan.common_overflow) begin
    overflow_open++;
    cell_overflow_open[c]++;
    count(c, CntCommonOverflows);
    events[c][EvCommonOverflow] = 1;
    set_irq(IrqCommonOverflow);
  end
  if (plan.level_empty) begin
    events[c][EvLevelEmpty] = 1;
    events_unknown[c][EvLevelEmpty] = 0;
  end else if (plan.level_empty_maybe && !events[c][EvLevelEmpty]) begin
    events_unknown[c][EvLevelEmpty] = 1;
  end

  // counters, events and plan registers of every carrier that takes part
  foreach (carrier_order[ci]) begin
    d = carrier_order[ci];
    count(d, CntKeptCandidates, plan.carrier_cands[d]);
    count(d, CntDroppedSets, plan.carrier_drops[d]);
    if (plan.carrier_drops[d] != 0) begin
      cell_dropped_open[d]++;
      events[d][EvSetDropped] = 1;
      if (d != c) scheduled_drop = 1;
    end
    last_plan_word[d] = plan.last_plan_word(d);
    last_plan_slot_word[d] = plan.last_plan_slot_word();
    last_outcome_plan[d] = plan;
    outcome.seq = plan.seq;
    outcome.cell_index = c;
    outcome.carrier = d;
    outcome.frame = plan.frame;
    outcome.slot = plan.slot;
    outcome.last_plan = last_plan_word[d];
    outcome.last_plan_slot = last_plan_slot_word[d];
    outcomes.push_back(outcome);
    if (outcomes.size() > outcome_history) void'(outcomes.pop_front());
    outcome_count[d]++;

    // the model's own invariants
    if (!(d == c && plan.common_overflow) &&
        (plan.carrier_cands[d] > plan.cand_limit[d] || plan.carrier_cces[d] > plan.cce_limit[d]))
      mismatch($sformatf("%s: model kept %0d candidates and %0d CCEs of carrier %0d, over %0d, %0d",
                         plan.name(), plan.carrier_cands[d], plan.carrier_cces[d], d,
                         plan.cand_limit[d], plan.cce_limit[d]));
    stop = 0;
    foreach (plan.parts[i]) begin
      if (plan.parts[i].carrier != d || plan.parts[i].common) continue;
      if (!plan.parts[i].kept) stop = 1;
      else if (stop)
        mismatch($sformatf("%s: model keeps set %0d of carrier %0d after a dropped set",
                           plan.name(), plan.parts[i].set, d));
    end
  end

  // run statistics
  stat_plans++;
  if (plan.any_dropped()) stat_drop_plans++;
  if (scheduled_drop) stat_scheduled_drop_plans++;
  if (plan.rolled_back != 0) stat_rollback_plans++;
  if (plan.common_overflow) stat_overflow_plans++;

  plans.push_back(plan);
  last_plan = plan;
  if (!plan.has_output()) begin
    if (deadline < empty_plan_bound) undecided.push_back(plan);
    plan.decided_cycle = plan.accept_cycle + empty_plan_bound;
    quiet_plans.push_back(plan);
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
      refused_open[c] = 0;
      if (swap_window_irq[c]) irq_unknown[IrqCommitRefused] = 0;
      swap_window_irq[c] = 0;
    end
endfunction
