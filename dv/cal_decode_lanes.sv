// Decode lane models and the shared result stream
module cal_decode_lanes #(
    parameter int Lanes = 2,
    parameter int JobWidth = 128,
    parameter int Cells = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [Lanes-1:0]                 job_tvalid,
    output logic [Lanes-1:0]                 job_tready,
    input  logic [Lanes-1:0][JobWidth-1:0]   job_tdata,
    input  logic [Lanes-1:0]                 job_tlast,
    output logic                             res_tvalid,
    input  logic                             res_tready,
    output logic [63:0]                      res_tdata,
    input  logic                             tick_valid,
    input  logic [2:0]                       tick_cell,
    input  logic [9:0]                       tick_frame,
    input  logic [6:0]                       tick_slot
);

  typedef struct {
    bit [15:0]       id;
    int unsigned     lane;
    int unsigned     carrier;
    int unsigned     cell_index;
    int unsigned     frame;
    int unsigned     slot;
    longint unsigned accepted;
    longint unsigned due;
    bit              held;
    bit              wait_air;
  } job_t;

  localparam bit Flagship = (JobWidth == 128);

  job_t pending[$];
  int unsigned in_lane[Lanes];
  longint unsigned now;

  // Knobs
  int unsigned busy_percent[Lanes];
  int unsigned capacity = 1024;
  int unsigned min_latency = 2;
  int unsigned max_latency = 120;
  int unsigned found_percent = 40;
  int unsigned indication_percent = 25;
  int unsigned stale_percent = 0;
  int unsigned bogus_percent = 0;
  int unsigned bad_cell_percent = 0;
  int unsigned current_epoch = 0;
  bit auto_results = 1'b1;
  bit paused = 1'b0;
  bit freeze = 1'b0;
  bit stall[Lanes];
  bit hold_next[Lanes];
  // No result before the job's slot is on air, which is when its cell ticks for a later slot
  bit hold_until_air = 1'b0;
  // Jobs of these carriers get no automatic result
  bit [7:0] keep_carriers = '0;

  // Counts
  longint unsigned jobs_seen[Lanes];
  longint unsigned jobs_since_hold[Lanes];
  longint unsigned last_jobs_seen[Lanes];
  longint unsigned results_sent;
  int unsigned stale_sent;
  int unsigned bogus_sent;
  int unsigned bad_cell_sent;
  int unsigned lane_bit_errors;
  int unsigned id_reuse_errors;
  int unsigned held_count;
  bit [15:0] held_id;

  // Ticks seen at the port per cell, and the count at which each slot was ticked. The reduced
  // job record has no frame, so slots there are told apart by slot number alone.
  longint unsigned cell_ticks[8];
  longint unsigned slot_tick[8][bit [16:0]];

  // Result on the stream
  bit presenting;
  bit presenting_bogus;
  bit [63:0] presented;

  // Results queued by a test go ahead of the automatic ones. Each waits its gap of idle cycles
  // after the handshake before it, so a gap of 0 keeps the stream valid in consecutive cycles.
  typedef struct {
    bit [63:0]   word;
    int unsigned gap;
  } queued_result_t;
  queued_result_t queued_results[$];

  // Ids outstanding at the ports per lane, which is the lane's count once the block is quiet
  bit port_ids[bit [15:0]];
  int unsigned port_open[Lanes];

  // Accepted results
  longint unsigned last_result_at;
  bit record_results = 1'b0;
  longint unsigned recorded_at[$];
  bit recorded_lane[$];

  // Accepted jobs, in the order of each port
  bit record_jobs = 1'b0;
  int unsigned job_port[$];
  bit [15:0] job_id[$];

  initial begin
    job_tready = '0;
    res_tvalid = 1'b0;
    res_tdata = '0;
    now = 0;
    presenting = 1'b0;
    presenting_bogus = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      busy_percent[l] = 0;
      in_lane[l] = 0;
      port_open[l] = 0;
      stall[l] = 1'b0;
      hold_next[l] = 1'b0;
      jobs_seen[l] = 0;
      last_jobs_seen[l] = 0;
      jobs_since_hold[l] = 0;
    end
  end

  function automatic job_t decode_job(int unsigned lane, bit [JobWidth-1:0] data);
    job_t job;
    bit [127:0] wide;
    wide = 128'(data);
    job.id = wide[15:0];
    job.lane = lane;
    if (Flagship) begin
      job.cell_index = wide[18:16];
      job.carrier = wide[21:19];
      job.frame = wide[94:85];
      job.slot = wide[101:95];
    end else begin
      job.cell_index = 0;
      job.carrier = 0;
      job.frame = 0;
      job.slot = wide[53:47];
    end
    job.accepted = now;
    job.held = 1'b0;
    job.wait_air = hold_until_air;
    job.due = now + min_latency + (max_latency > min_latency ?
        $urandom % (max_latency - min_latency + 1) : 0);
    return job;
  endfunction

  function automatic bit [63:0] result_word(bit [15:0] id, int unsigned cell_index, bit found,
                                            bit [2:0] indication);
    bit [63:0] word;
    word = {$urandom, $urandom};
    word[15:0] = id;
    word[18:16] = 3'(cell_index);
    word[19] = found;
    word[22:20] = indication;
    return word;
  endfunction

  function automatic bit [2:0] random_indication();
    if (($urandom % 100) >= indication_percent) return 3'd0;
    return 3'(1 + $urandom % 7);
  endfunction

  // Outstanding ids by {epoch, lane, index}, so that lookups stay cheap with many thousand jobs
  // in the lanes
  int unsigned id_count[bit [15:0]];

  function automatic void add_pending(job_t job);
    pending.push_back(job);
    in_lane[job.lane]++;
    if (id_count.exists(job.id)) id_count[job.id]++;
    else id_count[job.id] = 1;
  endfunction

  function automatic void remove_pending(int unsigned index);
    bit [15:0] id = pending[index].id;
    in_lane[pending[index].lane]--;
    pending.delete(index);
    if (!id_count.exists(id)) return;
    id_count[id] = id_count[id] - 1;
    if (id_count[id] == 0) id_count.delete(id);
  endfunction

  function automatic bit is_outstanding(int unsigned lane, bit [12:0] index);
    for (int e = 0; e < 4; e++) if (id_count.exists({2'(e), 1'(lane), index})) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [63:0] stale_result();
    bit [15:0] id;
    id = 16'($urandom);
    if (pending.size() > 0 && ($urandom % 2)) id = pending[$urandom % pending.size()].id;
    id[15:14] = 2'(current_epoch + 1 + $urandom % 3);
    return result_word(id, $urandom % 8, $urandom % 2, 3'($urandom));
  endfunction

  // An id that is not outstanding: a free index, or lane 1 in a one-lane build
  function automatic bit [63:0] bogus_result();
    bit [15:0] id;
    do begin
      id = 16'($urandom);
      id[15:14] = 2'(current_epoch);
      if (Lanes == 1 && ($urandom % 2)) id[13] = 1'b0;
    end while (id[13] < Lanes && is_outstanding(id[13], id[12:0]));
    return result_word(id, $urandom % 8, $urandom % 2, 3'($urandom));
  endfunction

  function automatic bit [16:0] slot_key(int unsigned frame, int unsigned slot);
    return Flagship ? {10'(frame), 7'(slot)} : {10'd0, 7'(slot)};
  endfunction

  function automatic bit on_air(int unsigned index);
    bit [16:0] key;
    int unsigned c;
    if (!pending[index].wait_air) return 1'b1;
    c = pending[index].cell_index;
    key = slot_key(pending[index].frame, pending[index].slot);
    if (!slot_tick[c].exists(key)) return 1'b0;
    return cell_ticks[c] > slot_tick[c][key];
  endfunction

  function automatic bit ready_to_answer(int unsigned index);
    if (pending[index].held || pending[index].due > now) return 1'b0;
    if (keep_carriers[pending[index].carrier]) return 1'b0;
    return on_air(index);
  endfunction

  function automatic bit take_result(int unsigned index, output bit [63:0] word);
    job_t job;
    int unsigned cell_index;
    job = pending[index];
    remove_pending(index);
    cell_index = job.carrier;
    if (Cells < 8 && bad_cell_percent != 0 && ($urandom % 100) < bad_cell_percent) begin
      cell_index = Cells + $urandom % (8 - Cells);
      bad_cell_sent++;
    end
    word = result_word(job.id, cell_index, ($urandom % 100) < found_percent, random_indication());
    return 1'b1;
  endfunction

  // Picks a released result, out of order across and within lanes
  function automatic bit pick_result(output bit [63:0] word);
    int unsigned size = pending.size();
    if (size == 0) return 1'b0;
    for (int attempt = 0; attempt < 6; attempt++) begin
      int unsigned index = $urandom % size;
      if (ready_to_answer(index)) return take_result(index, word);
    end
    for (int unsigned index = 0; index < size && index < 48; index++)
      if (ready_to_answer(index)) return take_result(index, word);
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    bit [63:0] word;
    now++;

    if (tick_valid) begin
      cell_ticks[tick_cell]++;
      slot_tick[tick_cell][slot_key(tick_frame, tick_slot)] = cell_ticks[tick_cell];
    end

    // Port counts. A result never frees the id of a job accepted in its own cycle.
    if (!rst_n) begin
      port_ids.delete();
      for (int l = 0; l < Lanes; l++) port_open[l] = 0;
    end else begin
      if (res_tvalid && res_tready) begin
        bit [15:0] result_id;
        result_id = res_tdata[15:0];
        last_result_at = now;
        if (record_results) begin
          recorded_at.push_back(now);
          recorded_lane.push_back(result_id[13]);
        end
        if (result_id[15:14] == 2'(current_epoch) && port_ids.exists(result_id)) begin
          port_ids.delete(result_id);
          port_open[result_id[13]]--;
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        bit [127:0] wide;
        wide = 128'(job_tdata[l]);
        if (job_tvalid[l] && job_tready[l] && !port_ids.exists(wide[15:0]) &&
            int'(wide[13]) < Lanes) begin
          port_ids[wide[15:0]] = 1'b1;
          port_open[wide[13]]++;
        end
      end
    end

    // Job handshakes. The testbench counts a job offered in reset as an error, and the lane
    // does not take it.
    for (int l = 0; l < Lanes; l++) begin
      if (job_tvalid[l] && job_tready[l] && rst_n) begin
        job_t job;
        job = decode_job(l, job_tdata[l]);
        if (job.id[13] != 1'(l)) lane_bit_errors++;
        if (id_count.exists(job.id)) id_reuse_errors++;
        if (hold_next[l]) begin
          job.held = 1'b1;
          hold_next[l] = 1'b0;
          held_count++;
          held_id = job.id;
          jobs_since_hold[l] = 0;
        end else begin
          jobs_since_hold[l]++;
        end
        add_pending(job);
        jobs_seen[l]++;
        if (job_tlast[l]) last_jobs_seen[l]++;
        if (record_jobs) begin
          job_port.push_back(l);
          job_id.push_back(job.id);
        end
      end
    end

    // Result handshake
    if (res_tvalid && res_tready) begin
      presenting = 1'b0;
      presenting_bogus = 1'b0;
      results_sent++;
    end

    // Next result
    if (!presenting && queued_results.size() != 0) begin
      if (queued_results[0].gap != 0) begin
        queued_results[0].gap--;
      end else begin
        queued_result_t next;
        next = queued_results.pop_front();
        presented = next.word;
        presenting = 1'b1;
      end
    end else if (!presenting && !paused && auto_results) begin
      if (stale_percent != 0 && ($urandom % 100) < stale_percent) begin
        presented = stale_result();
        presenting = 1'b1;
        stale_sent++;
      end else if (bogus_percent != 0 && ($urandom % 100) < bogus_percent) begin
        presented = bogus_result();
        presenting = 1'b1;
        presenting_bogus = 1'b1;
        bogus_sent++;
      end else if (pick_result(word)) begin
        presented = word;
        presenting = 1'b1;
      end
    end
    res_tvalid <= presenting;
    res_tdata <= presenting ? presented : {$urandom, $urandom};

    // Lane readiness. No job may meet a made-up id in the same cycle, so lanes stall meanwhile.
    for (int l = 0; l < Lanes; l++) begin
      job_tready[l] <= !freeze && !stall[l] && !presenting_bogus && in_lane[l] < capacity &&
          (busy_percent[l] == 0 || ($urandom % 100) >= busy_percent[l]);
    end
  end

  // Test controls

  task automatic send_word(input bit [63:0] word, input bit bogus = 1'b0);
    while (presenting) @(posedge clk);
    presented = word;
    presenting = 1'b1;
    presenting_bogus = bogus;
    while (presenting) @(posedge clk);
  endtask

  // Returns the result of the oldest unheld job of a carrier, with the given found and indication
  task automatic answer_carrier(input int unsigned carrier, input bit found,
                                input bit [2:0] indication, output bit sent);
    bit [63:0] word;
    sent = 1'b0;
    foreach (pending[i]) begin
      if (pending[i].carrier == carrier && !pending[i].held) begin
        job_t job = pending[i];
        remove_pending(i);
        word = result_word(job.id, carrier, found, indication);
        sent = 1'b1;
        break;
      end
    end
    if (sent) send_word(word);
  endtask

  // Answers every unheld job with nothing found, which leaves the feedback state alone
  task automatic answer_all_empty();
    while (1) begin
      bit [63:0] word;
      int index = -1;
      foreach (pending[i]) begin
        if (!pending[i].held) begin
          index = i;
          break;
        end
      end
      if (index < 0) break;
      word = result_word(pending[index].id, pending[index].carrier, 1'b0, 3'($urandom));
      remove_pending(index);
      send_word(word);
    end
  endtask

  function automatic int unsigned pending_for(int unsigned carrier);
    int unsigned count = 0;
    foreach (pending[i]) if (pending[i].carrier == carrier) count++;
    return count;
  endfunction

  function automatic int unsigned pending_held();
    int unsigned count = 0;
    foreach (pending[i]) if (pending[i].held) count++;
    return count;
  endfunction

  function automatic void release_held();
    foreach (pending[i]) begin
      if (pending[i].held) begin
        pending[i].held = 1'b0;
        pending[i].due = now;
      end
    end
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !presenting && queued_results.size() == 0;
  endfunction

  // Results with nothing found for up to count unanswered jobs of a lane, picked at random, the
  // first after gap idle cycles and the rest back to back. Returns how many were queued.
  function automatic int unsigned queue_lane_results(int unsigned lane, int unsigned count,
                                                     int unsigned gap);
    int unsigned index[$];
    int unsigned picked[$];
    foreach (pending[i]) if (pending[i].lane == lane && !pending[i].held) index.push_back(i);
    index.shuffle();
    for (int i = 0; i < index.size() && i < int'(count); i++) begin
      queued_result_t entry;
      entry.word = result_word(pending[index[i]].id, pending[index[i]].carrier, 1'b0, 3'd0);
      entry.gap = (i == 0) ? gap : 0;
      queued_results.push_back(entry);
      picked.push_back(index[i]);
    end
    picked.rsort();
    foreach (picked[i]) remove_pending(picked[i]);
    return picked.size();
  endfunction

  function automatic bit results_queued();
    return queued_results.size() != 0 || presenting;
  endfunction

  function automatic void set_busy(int unsigned percent);
    for (int l = 0; l < Lanes; l++) busy_percent[l] = percent;
  endfunction

  function automatic void forget_all();
    pending.delete();
    id_count.delete();
    for (int l = 0; l < Lanes; l++) in_lane[l] = 0;
  endfunction

endmodule
