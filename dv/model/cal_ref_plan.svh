// One expected plan and what the scoreboard has seen of it
class cal_ref_plan;
  // the tick
  int unsigned seq;
  int unsigned cell_index;
  bit [9:0] frame;
  bit [6:0] slot;
  int unsigned numerology;
  longint unsigned accept_cycle;

  // the decision, per carrier
  int unsigned order[$];
  bit [MaxCells-1:0] carriers[NumSets];
  bit is_common[NumSets];
  bit [MaxCells-1:0] taking_part;
  cal_part_t parts[$];
  int unsigned cand_limit[MaxCells];
  int unsigned cce_limit[MaxCells];
  int unsigned carrier_cands[MaxCells];
  int unsigned carrier_cces[MaxCells];
  int unsigned carrier_drops[MaxCells];
  bit [MaxCells-1:0] rolled_back;
  bit common_overflow;
  // model event count when the plan was recorded, to order it against status clears
  longint unsigned record_stamp;
  bit level_empty;
  bit level_empty_maybe;

  // The cycle by which every part of the plan has been decided. Known once the plan completes,
  // or once a later plan's output shows it.
  bit decided;
  longint unsigned decided_cycle;

  // expected outputs: jobs in generation order of their first candidate, CCEs in first use
  cal_job_t jobs[$];
  int unsigned job_index[longint unsigned];
  longint unsigned cces[$];
  int unsigned cce_index[longint unsigned];
  bit dropped_keys[longint unsigned];

  // scoreboard
  int unsigned job_seen[$];
  int unsigned cce_seen[$];
  int unsigned jobs_matched;
  int unsigned cces_matched;
  bit seen_job_keys[longint unsigned];
  bit seen_cce_keys[longint unsigned];
  bit [1:0] lane_state[MaxLanes];
  bit [1:0] ce_state;
  bit any_seen;
  longint unsigned last_cycle;
  bit finalized;

  function new(int unsigned seq, int unsigned cell_index, bit [9:0] frame, bit [6:0] slot,
               int unsigned numerology, longint unsigned accept_cycle);
    this.seq = seq;
    this.cell_index = cell_index;
    this.frame = frame;
    this.slot = slot;
    this.numerology = numerology;
    this.accept_cycle = accept_cycle;
    for (int k = 0; k < NumSets; k++) begin
      carriers[k] = '0;
      is_common[k] = 0;
    end
    taking_part = '0;
    rolled_back = '0;
    for (int c = 0; c < MaxCells; c++) begin
      cand_limit[c] = 0;
      cce_limit[c] = 0;
      carrier_cands[c] = 0;
      carrier_cces[c] = 0;
      carrier_drops[c] = 0;
    end
    for (int l = 0; l < MaxLanes; l++) lane_state[l] = StreamIdle;
    ce_state = StreamIdle;
  endfunction

  function bit has_output();
    return jobs.size() != 0 || cces.size() != 0;
  endfunction

  function string name();
    return $sformatf("plan cell %0d frame %0d slot %0d", cell_index, frame, slot);
  endfunction

  function void add_job(cal_job_t job);
    job_index[job_key(job)] = jobs.size();
    jobs.push_back(job);
    job_seen.push_back(0);
  endfunction

  function void add_cce(longint unsigned key);
    cce_index[key] = cces.size();
    cces.push_back(key);
    cce_seen.push_back(0);
  endfunction

  // carriers that take part, in generation order: the own carrier, then by cell index
  function index_list_t carrier_list();
    index_list_t list;
    if (taking_part[cell_index]) list.push_back(cell_index);
    for (int c = 0; c < MaxCells; c++) if (c != cell_index && taking_part[c]) list.push_back(c);
    return list;
  endfunction

  function index_list_t kept_sets(int unsigned carrier);
    index_list_t sets;
    foreach (parts[i])
      if (parts[i].carrier == carrier && parts[i].kept) sets.push_back(parts[i].set);
    return sets;
  endfunction

  function index_list_t dropped_sets(int unsigned carrier);
    index_list_t sets;
    foreach (parts[i])
      if (parts[i].carrier == carrier && !parts[i].kept) sets.push_back(parts[i].set);
    return sets;
  endfunction

  function bit any_dropped();
    foreach (parts[i]) if (!parts[i].kept) return 1;
    return 0;
  endfunction

  function bit [31:0] last_plan_word(int unsigned carrier);
    return {4'(carrier_drops[carrier]), 12'(carrier_cces[carrier]), 16'(carrier_cands[carrier])};
  endfunction

  function bit [31:0] last_plan_slot_word();
    return {1'b1, 3'(cell_index), 2'd0, frame, 9'd0, slot};
  endfunction
endclass
