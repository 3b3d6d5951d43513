// Results, observed jobs and CE beats, and the plan check

function void cal_ref_model::result(longint unsigned cycle, bit [63:0] data);
  bit [15:0] id = data[15:0];
  int unsigned lane = id[13];
  int unsigned index = id[12:0];
  int unsigned cell_index = data[18:16];
  bit found = data[19];
  bit [2:0] indication = data[22:20];
  longint unsigned key = (longint'(lane) << 16) | index;
  cal_ref_bank bank;
  if (cycle > last_cycle) last_cycle = cycle;

  if (id[15:14] != epoch) begin
    stale_results++;
    return;
  end
  if (lane >= num_lanes || index >= ids_per_lane || !outstanding.exists(key)) begin
    bad_results++;
    set_irq(IrqBadResult);
    return;
  end
  outstanding.delete(key);
  if (cell_index >= num_cells) begin
    bad_results++;
    set_irq(IrqBadResult);
    return;
  end
  if (!found) return;

  count(cell_index, CntResultsFound);
  bank = fb_bank[cell_index];
  fallback_left[cell_index] = 16'(bank.fallback_timer());
  case (indication)
    IndSwitchGroup0, IndSwitchGroup1:
      switch_due[((tick_index[cell_index] + 1 + bank.switch_delay()) << 3) | cell_index] =
          (indication == IndSwitchGroup1);
    3'd4, 3'd5, 3'd6:
      skip_due[((tick_index[cell_index] + 1 + bank.skip_delay()) << 3) | cell_index] =
          indication - IndSkip0;
    default: ;
  endcase
endfunction

function cal_ref_plan cal_ref_model::find_plan(longint signed after_seq, int unsigned cell_index,
                                               bit check_frame, bit [9:0] frame,
                                               bit [6:0] slot, bit want_jobs);
  // Prefer a plan that still expects this kind of output, then any plan with the same key.
  for (int pass = 0; pass < 2; pass++)
    foreach (plans[i]) begin
      if (longint'(plans[i].seq) <= after_seq) continue;
      if (plans[i].cell_index != cell_index || plans[i].slot != slot) continue;
      if (check_frame && plans[i].frame != frame) continue;
      if (pass == 0 && (plans[i].finalized ||
                        (want_jobs ? plans[i].jobs.size() : plans[i].cces.size()) == 0))
        continue;
      return plans[i];
    end
  return null;
endfunction

function void cal_ref_model::observed(cal_ref_plan plan, longint unsigned cycle);
  if (!plan.any_seen || cycle > plan.last_cycle) plan.last_cycle = cycle;
  plan.any_seen = 1;
  resolve_undecided(plan.seq, cycle);
  close_swap_windows(plan.seq);

  // every earlier plan has been decided by now
  if (plan.seq <= proven_seq) return;
  proven_seq = plan.seq;
  foreach (plans[i])
    if (plans[i].seq < plan.seq && plans[i].has_output() && !plans[i].decided) begin
      plans[i].decided = 1;
      plans[i].decided_cycle = cycle;
    end
  while (quiet_plans.size() != 0 && quiet_plans[0].seq < plan.seq)
    settle_quiet_plan(quiet_plans.pop_front(), cycle);
endfunction

function void cal_ref_model::settle_quiet_plan(cal_ref_plan plan, longint unsigned cycle);
  plan.decided = 1;
  if (cycle < plan.decided_cycle) plan.decided_cycle = cycle;
endfunction

function void cal_ref_model::job(longint unsigned cycle, int unsigned lane, bit [127:0] data,
                                 bit last);
  bit [15:0] id = data[15:0];
  cal_job_t seen;
  cal_job_t expected;
  cal_ref_plan plan;
  longint unsigned key;
  int unsigned index;
  bit [127:0] expected_data;
  string where;
  string reserved;
  if (cycle > last_cycle) last_cycle = cycle;

  seen = reduced() ? job_from_reduced(data[63:0]) : job_from_flagship(data);
  where = $sformatf("lane %0d cycle %0d", lane, cycle);
  if (lane >= num_lanes) begin
    mismatch($sformatf("%s: job on a lane outside the build", where));
    return;
  end

  // id
  if (id[13] != lane[0])
    mismatch($sformatf("%s: job id 0x%0h has lane bit %0d", where, id, id[13]));
  if (id[15:14] != epoch)
    mismatch($sformatf("%s: job id 0x%0h has epoch %0d, EPOCH is %0d", where, id, id[15:14],
                       epoch));
  if (id[12:0] >= ids_per_lane)
    mismatch($sformatf("%s: job id index %0d is beyond the %0d ids of a lane", where, id[12:0],
                       ids_per_lane));
  key = (longint'(lane) << 16) | id[12:0];
  if (outstanding.exists(key))
    mismatch($sformatf("%s: job id index %0d reused while outstanding", where, id[12:0]));
  outstanding[key] = 1;

  // plan group on this lane
  plan = lane_plan[lane];
  if (plan != null && (plan.cell_index != seen.cell_index || plan.slot != seen.slot ||
                       (!reduced() && plan.frame != seen.frame))) begin
    mismatch($sformatf("%s: job for cell %0d frame %0d slot %0d inside the open group of %s",
                       where, seen.cell_index, seen.frame, seen.slot, plan.name()));
    plan.lane_state[lane] = StreamClosed;
    lane_plan[lane] = null;
    try_finalize(plan);
    plan = null;
  end
  if (plan == null) begin
    plan = find_plan(lane_last_seq[lane], seen.cell_index, !reduced(), seen.frame, seen.slot, 1);
    if (plan == null) begin
      mismatch($sformatf("%s: job for cell %0d frame %0d slot %0d matches no expected plan: %s",
                         where, seen.cell_index, seen.frame, seen.slot, job_text(seen, reduced())));
      count(seen.cell_index, CntJobs);
      return;
    end
    foreach (plans[i])
      if (longint'(plans[i].seq) > lane_last_seq[lane] && plans[i].seq < plan.seq &&
          plans[i].lane_state[lane] == StreamIdle) begin
        plans[i].lane_state[lane] = StreamPassed;
        try_finalize(plans[i]);
      end
    lane_last_seq[lane] = plan.seq;
    lane_plan[lane] = plan;
    plan.lane_state[lane] = StreamOpen;
  end
  count(plan.cell_index, CntJobs);
  observed(plan, cycle);

  // content
  key = job_key(seen);
  if (plan.finalized) begin
    mismatch($sformatf("%s: %s: job after the plan was complete: %s", where, plan.name(),
                       job_text(seen, reduced())));
  end else if (!plan.job_index.exists(key)) begin
    if (plan.dropped_keys.exists(key))
      mismatch($sformatf("%s: %s: job of a dropped set: %s", where, plan.name(),
                         job_text(seen, reduced())));
    else
      mismatch($sformatf("%s: %s: extra job: %s", where, plan.name(), job_text(seen, reduced())));
  end else begin
    index = plan.job_index[key];
    expected = plan.jobs[index];
    expected_data = reduced() ? {64'd0, job_to_reduced(expected, id)} :
                                job_to_flagship(expected, id);
    if (expected_data != data) begin
      reserved = "";
      if (reduced() ? (data[127:54] != 0) : (data[127:102] != 0)) reserved = ", reserved bits set";
      mismatch($sformatf("%s: %s: job fields differ, expected %s, seen %s%s", where, plan.name(),
                         job_text(expected, reduced()), job_text(seen, reduced()), reserved));
    end
    if (plan.job_seen[index] != 0)
      mismatch($sformatf("%s: %s: duplicate job: %s", where, plan.name(),
                         job_text(seen, reduced())));
    else plan.jobs_matched++;
    plan.job_seen[index]++;
    jobs_checked++;
  end
  plan.seen_job_keys[key] = 1;

  if (last) begin
    plan.lane_state[lane] = StreamClosed;
    lane_plan[lane] = null;
  end
  try_finalize(plan);
  prune();
endfunction

function void cal_ref_model::ce(longint unsigned cycle, bit [31:0] data, bit [3:0] keep,
                                bit [15:0] user, bit last);
  int unsigned cell_index = user[2:0];
  int unsigned coreset = user[4:3];
  int unsigned symbol = user[8:5];
  bit [6:0] slot = user[15:9];
  cal_ref_plan plan;
  longint unsigned key;
  int unsigned index;
  string where;
  if (cycle > last_cycle) last_cycle = cycle;
  where = $sformatf("CE cycle %0d", cycle);

  // end beat
  if (keep == 0) begin
    if (!last) begin
      mismatch($sformatf("%s: beat with no request and no tlast", where));
    end else if (ce_plan == null) begin
      mismatch($sformatf("%s: empty end beat outside a plan", where));
    end else begin
      plan = ce_plan;
      plan.ce_state = StreamClosed;
      ce_plan = null;
      observed(plan, cycle);
      try_finalize(plan);
    end
    prune();
    return;
  end

  if (last) mismatch($sformatf("%s: tlast on a beat that carries requests", where));
  if (!(keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}))
    mismatch($sformatf("%s: tkeep 0x%0h does not use the low bytes", where, keep));

  // plan group on the stream
  plan = ce_plan;
  if (plan != null && (plan.cell_index != cell_index || plan.slot != slot)) begin
    mismatch($sformatf("%s: beat for cell %0d slot %0d inside the open plan %s", where,
                       cell_index, slot, plan.name()));
    plan.ce_state = StreamClosed;
    ce_plan = null;
    try_finalize(plan);
    plan = null;
  end
  if (plan == null) begin
    plan = find_plan(ce_last_seq, cell_index, 0, '0, slot, 0);
    if (plan == null) begin
      mismatch($sformatf("%s: beat for cell %0d slot %0d coreset %0d symbol %0d matches no plan",
                         where, cell_index, slot, coreset, symbol));
      count(cell_index, CntCeRequests, $countones(keep));
      return;
    end
    foreach (plans[i])
      if (longint'(plans[i].seq) > ce_last_seq && plans[i].seq < plan.seq &&
          plans[i].ce_state == StreamIdle) begin
        plans[i].ce_state = StreamPassed;
        try_finalize(plans[i]);
      end
    ce_last_seq = plan.seq;
    ce_plan = plan;
    plan.ce_state = StreamOpen;
  end
  count(plan.cell_index, CntCeRequests, $countones(keep));
  observed(plan, cycle);

  for (int i = 0; i < 4; i++) begin
    if (!keep[i]) continue;
    key = cce_key(coreset, symbol, data[8*i+:8]);
    if (plan.finalized) begin
      mismatch($sformatf("%s: %s: CE request after the plan was complete: %s", where,
                         plan.name(), cce_text(key)));
    end else if (!plan.cce_index.exists(key)) begin
      mismatch($sformatf("%s: %s: extra CE request: %s", where, plan.name(), cce_text(key)));
    end else begin
      index = plan.cce_index[key];
      if (plan.cce_seen[index] != 0)
        mismatch($sformatf("%s: %s: duplicate CE request: %s", where, plan.name(), cce_text(key)));
      else plan.cces_matched++;
      plan.cce_seen[index]++;
      ce_checked++;
    end
    plan.seen_cce_keys[key] = 1;
  end
  prune();
endfunction

// A plan is final once no lane or CE group of it is open, and either everything expected has
// arrived or every stream has moved past it.
function void cal_ref_model::try_finalize(cal_ref_plan plan);
  bit open = 0;
  bit passed_all = 1;
  bit jobs_done;
  bit ce_done;
  if (plan.finalized) return;
  for (int l = 0; l < num_lanes; l++) begin
    if (plan.lane_state[l] == StreamOpen) open = 1;
    if (plan.lane_state[l] == StreamIdle) passed_all = 0;
  end
  jobs_done = !open && (plan.jobs_matched == plan.jobs.size() || passed_all);
  ce_done = plan.ce_state != StreamOpen &&
            (plan.cces.size() == 0 || plan.ce_state == StreamClosed ||
             plan.ce_state == StreamPassed);
  if (jobs_done && ce_done) finalize(plan);
endfunction

function void cal_ref_model::finalize(cal_ref_plan plan);
  longint unsigned latency;
  int unsigned cand_bound;
  int unsigned cce_bound;
  plan.finalized = 1;
  plans_checked++;
  settle_status(plan);
  if (!plan.has_output()) return;
  if (!plan.decided) begin
    plan.decided = 1;
    plan.decided_cycle = plan.any_seen ? plan.last_cycle : last_cycle;
  end

  foreach (plan.jobs[i])
    if (plan.job_seen[i] == 0)
      mismatch($sformatf("%s: missing job: %s", plan.name(), job_text(plan.jobs[i], reduced())));
  foreach (plan.cces[i])
    if (plan.cce_seen[i] == 0)
      mismatch($sformatf("%s: missing CE request: %s", plan.name(), cce_text(plan.cces[i])));
  if (plan.ce_state == StreamPassed)
    mismatch($sformatf("%s: CE requests not closed by an empty end beat", plan.name()));

  // limits, on what was seen: no more than every carrier's limits together
  cand_bound = 0;
  cce_bound = 0;
  for (int c = 0; c < MaxCells; c++)
    if (plan.taking_part[c]) begin
      cand_bound += plan.cand_limit[c];
      cce_bound += plan.cce_limit[c];
    end
  if (!plan.common_overflow && plan.seen_job_keys.num() > cand_bound)
    mismatch($sformatf("%s: %0d distinct candidates seen, carriers' cand_limit %0d together",
                       plan.name(), plan.seen_job_keys.num(), cand_bound));
  if (!plan.common_overflow && plan.seen_cce_keys.num() > cce_bound)
    mismatch($sformatf("%s: %0d distinct CCEs seen, carriers' cce_limit %0d together",
                       plan.name(), plan.seen_cce_keys.num(), cce_bound));

  // completion time
  if (plan.any_seen) begin
    latency = plan.last_cycle - plan.accept_cycle;
    if (latency > worst_plan_cycles) begin
      worst_plan_cycles = latency;
      worst_plan_cell = plan.cell_index;
    end
    if (latency > deadline) begin
      count(plan.cell_index, CntLatePlans);
      events[plan.cell_index][EvLatePlan] = 1;
      set_irq(IrqLatePlan);
    end
  end
endfunction

function void cal_ref_model::prune();
  while (plans.size() > history && plans[0].finalized) void'(plans.pop_front());
endfunction

function void cal_ref_model::drain_check();
  cal_ref_plan plan;
  for (int l = 0; l < num_lanes; l++)
    if (lane_plan[l] != null) begin
      mismatch($sformatf("lane %0d: %s has no job with tlast", l, lane_plan[l].name()));
      lane_plan[l].lane_state[l] = StreamClosed;
      lane_plan[l] = null;
    end
  if (ce_plan != null) begin
    mismatch($sformatf("CE: %s has no empty end beat", ce_plan.name()));
    ce_plan.ce_state = StreamClosed;
    ce_plan = null;
  end
  foreach (plans[i]) begin
    plan = plans[i];
    if (plan.finalized) continue;
    for (int l = 0; l < num_lanes; l++)
      if (plan.lane_state[l] == StreamIdle) plan.lane_state[l] = StreamPassed;
    if (plan.ce_state == StreamIdle) plan.ce_state = StreamPassed;
    finalize(plan);
  end

  // plans that sent nothing and were not proven decided in time
  while (undecided.size() != 0) begin
    plan = undecided.pop_front();
    late_unknown[plan.cell_index] = 1;
    if (!events[plan.cell_index][EvLatePlan]) events_unknown[plan.cell_index][EvLatePlan] = 1;
    if (!irq_status[IrqLatePlan]) irq_unknown[IrqLatePlan] = 1;
  end
  while (quiet_plans.size() != 0) settle_quiet_plan(quiet_plans.pop_front(), last_cycle);
  close_swap_windows(tick_seq);
  prune();
endfunction

function int unsigned cal_ref_model::finish();
  int unsigned left = pending_plans();
  if (left != 0) begin
    mismatch($sformatf("%0d expected plans were not drained before the end", left));
    drain_check();
  end
  $display("[cal_ref] %0d plans, %0d jobs and %0d CE requests checked", plans_checked,
           jobs_checked, ce_checked);
  $display("[cal_ref] worst plan %0d cycles (cell %0d), %0d mismatches", worst_plan_cycles,
           worst_plan_cell, errors);
  $display("[cal_ref] %0d plans, %0d with a dropped part, %0d with one on a scheduled carrier",
           stat_plans, stat_drop_plans, stat_scheduled_drop_plans);
  $display("[cal_ref] %0d plans with a rollback, %0d with a common overflow", stat_rollback_plans,
           stat_overflow_plans);
  if (hazards != 0)
    $display("[cal_ref] %0d accesses or ticks landed in a swap window and were not predicted",
             hazards);
  return errors;
endfunction

// Once a plan is over, its status bits are set in the block for sure, unless a clear came after
// the plan was recorded, in which case the bit stays unknown until the next clear
function void cal_ref_model::settle_status(cal_ref_plan plan);
  int unsigned c = plan.cell_index;
  if (plan.common_overflow) begin
    overflow_open--;
    cell_overflow_open[c]--;
    if (irq_clear_stamp[IrqCommonOverflow] < plan.record_stamp) begin
      irq_status[IrqCommonOverflow] = 1;
      irq_unknown[IrqCommonOverflow] = 0;
    end
    if (event_clear_stamp[c][EvCommonOverflow] < plan.record_stamp) begin
      events[c][EvCommonOverflow] = 1;
      events_unknown[c][EvCommonOverflow] = 0;
    end
  end
  for (int d = 0; d < MaxCells; d++)
    if (plan.taking_part[d] && plan.carrier_drops[d] != 0) begin
      cell_dropped_open[d]--;
      if (event_clear_stamp[d][EvSetDropped] < plan.record_stamp) begin
        events[d][EvSetDropped] = 1;
        events_unknown[d][EvSetDropped] = 0;
      end
    end
endfunction
