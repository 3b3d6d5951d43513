// One expected plan and what the scoreboard has seen of it
class cal_ref_plan;
  // the tick
  int unsigned seq;
  int unsigned cell_index;
  bit [9:0] frame;
  bit [6:0] slot;
  int unsigned numerology;
  longint unsigned accept_cycle;

  // the decision
  int unsigned cand_limit;
  int unsigned cce_limit;
  int unsigned order[$];
  bit [MaxCells-1:0] carriers[NumSets];
  bit is_common[NumSets];
  int unsigned kept[$];
  int unsigned dropped[$];
  bit common_overflow;
  // model event count when the plan was recorded, to order it against status clears
  longint unsigned record_stamp;
  int unsigned kept_cands;
  int unsigned kept_cces;
  bit level_empty;
  bit level_empty_maybe;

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

  function bit is_dropped_set(int unsigned k);
    foreach (dropped[i]) if (dropped[i] == k) return 1;
    return 0;
  endfunction
endclass
