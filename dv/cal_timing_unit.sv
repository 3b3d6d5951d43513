// Timing unit model: slot ticks for a list of cells
module cal_timing_unit #(
    parameter int Cells = 8
) (
    input  logic       clk,
    input  logic       rst_n,
    output logic       tick_valid,
    output logic [2:0] tick_cell,
    output logic [9:0] tick_frame,
    output logic [6:0] tick_slot,
    output logic [2:0] tick_numerology,
    input  int unsigned quiet_cycles,
    input  logic       units_idle,
    input  logic       dut_ready,
    input  int unsigned backlog
);

  // Schedule state per cell, set by the tests. A held cell is left out of the schedulers.
  bit          ticking[8];
  bit          held[8];
  int unsigned numerology[8];
  int unsigned frame[8];
  int unsigned slot[8];
  int unsigned sent[8];
  int unsigned total_sent;

  // A tick waits while this many plans with output are unfinished, so that the tick queue
  // never fills by accident. Tests that fill it on purpose turn this off.
  bit throttle = 1'b1;
  int unsigned max_backlog = 8;
  longint unsigned throttled_cycles;

  // The specification gives no rate at which ticks are served, so ticks also draw on a bucket
  // of eight that refills one every refill_cycles. Eight cells can still tick back to back.
  int unsigned bucket_size = 8;
  int unsigned refill_cycles = 300;
  int unsigned tokens = 8;
  int unsigned refill_count;

  // Outcome reads between slots. run_slot and run_fast_round hand the rest of the slot to the
  // testbench, which reads the per-cell plan outcome once the block has settled.
  bit outcome_hook = 1'b1;
  int unsigned outcome_budget;
  int unsigned outcome_requests;
  int unsigned outcome_served;
  longint unsigned now;

  // Slot of each cell's latest tick
  int unsigned last_frame[8];
  int unsigned last_slot[8];

  always @(posedge clk) begin
    now++;
    if (tokens < bucket_size && ++refill_count >= refill_cycles) begin
      tokens++;
      refill_count = 0;
    end
  end

  // Fast mode pacing
  int unsigned quiet_needed = 12;
  int unsigned quiet_fallback = 400;

  initial begin
    tick_valid = 1'b0;
    tick_cell = '0;
    tick_frame = '0;
    tick_slot = '0;
    tick_numerology = '0;
    foreach (ticking[c]) begin
      ticking[c] = 1'b0;
      held[c] = 1'b0;
      numerology[c] = 0;
      frame[c] = 0;
      slot[c] = 0;
      sent[c] = 0;
    end
  end

  // One process drives the port and the tasks queue ticks for it. A task that drove the port
  // itself would drop valid and raise it again in one time step for back-to-back ticks, and
  // one simulator then keeps only the first tick.
  bit [22:0] queued[$];
  int unsigned ticks_queued;
  int unsigned ticks_driven;
  bit holding;
  bit [22:0] held_tick;

  always @(posedge clk) begin
    bit [22:0] next_tick;
    if (holding && tick_valid && dut_ready) holding = 1'b0;
    if (holding) begin
      next_tick = held_tick;
      tick_valid <= 1'b1;
      total_sent++;
    end else if (queued.size() != 0) begin
      next_tick = queued.pop_front();
      tick_valid <= 1'b1;
      ticks_driven++;
      total_sent++;
    end else begin
      next_tick = 23'($urandom);
      tick_valid <= 1'b0;
    end
    {tick_cell, tick_frame, tick_slot, tick_numerology} <= next_tick;
  end

  // Queues one tick and returns once it is on the port, in the cycle after the call. Calls in
  // a row give ticks in consecutive cycles.
  task automatic send(input int unsigned cell_index, input int unsigned frame_number,
                      input int unsigned slot_number, input int unsigned numerology_value);
    int unsigned ticket = ticks_queued++;
    queued.push_back({3'(cell_index), 10'(frame_number), 7'(slot_number), 3'(numerology_value)});
    wait (ticks_driven > ticket);
  endtask

  // Holds one tick valid through the start-up clear, one dropped tick a cycle, and lets go
  // after the first cycle in which the block is ready.
  task automatic hold_until_ready(input int unsigned cell_index, input int unsigned frame_number,
                                  input int unsigned slot_number,
                                  input int unsigned numerology_value);
    held_tick = {3'(cell_index), 10'(frame_number), 7'(slot_number), 3'(numerology_value)};
    holding = 1'b1;
    wait (!holding);
  endtask

  function automatic void set_cell(int unsigned cell_index, int unsigned numerology_value,
                                   int unsigned frame_number, int unsigned slot_number);
    ticking[cell_index] = 1'b1;
    numerology[cell_index] = numerology_value;
    frame[cell_index] = frame_number;
    slot[cell_index] = slot_number;
  endfunction

  function automatic void advance(int unsigned cell_index, int unsigned count = 1);
    int unsigned per_frame = 10 << numerology[cell_index];
    int unsigned absolute = frame[cell_index] * per_frame + slot[cell_index] + count;
    slot[cell_index] = absolute % per_frame;
    frame[cell_index] = (absolute / per_frame) % 1024;
  endfunction

  // Ticks the cell's next slot and steps its counters
  task automatic tick_cell_now(input int unsigned cell_index);
    while (held[cell_index] || throttle && (backlog >= max_backlog || tokens == 0)) begin
      @(posedge clk);
      throttled_cycles++;
    end
    if (tokens > 0) tokens--;
    last_frame[cell_index] = frame[cell_index];
    last_slot[cell_index] = slot[cell_index];
    send(cell_index, frame[cell_index], slot[cell_index], numerology[cell_index]);
    sent[cell_index]++;
    advance(cell_index);
  endtask

  function automatic int unsigned highest_numerology();
    int unsigned highest = 0;
    for (int c = 0; c < Cells; c++)
      if (ticking[c] && numerology[c] > highest) highest = numerology[c];
    return highest;
  endfunction

  // One slot of the fastest numerology. Every ticking cell whose slot starts here is ticked in
  // consecutive cycles, then the slot is padded out to slot_cycles.
  task automatic run_slot(input int unsigned base_slot, input int unsigned slot_cycles,
                          input bit shuffle_order = 1'b0);
    int unsigned highest = highest_numerology();
    int unsigned order[$];
    int unsigned used = 0;
    for (int c = 0; c < Cells; c++) order.push_back(c);
    if (shuffle_order) order.shuffle();
    foreach (order[i]) begin
      int unsigned c = order[i];
      int unsigned ratio;
      if (!ticking[c] || held[c]) continue;
      ratio = 1 << (highest - numerology[c]);
      if (base_slot % ratio != 0) continue;
      tick_cell_now(c);
      used++;
    end
    if (outcome_hook && slot_cycles > used + 300) begin
      longint unsigned start = now;
      request_outcome(slot_cycles - used - 150);
      used += int'(now - start);
    end
    while (used < slot_cycles) begin
      @(posedge clk);
      used++;
    end
  endtask

  task automatic run_slots(input int unsigned count, input int unsigned slot_cycles,
                           input bit shuffle_order = 1'b0);
    for (int unsigned b = 0; b < count; b++) run_slot(b, slot_cycles, shuffle_order);
  endtask

  // Fast mode: tick every ticking cell once, then wait until the block looks idle.
  task automatic run_fast_round(input bit shuffle_order = 1'b1);
    int unsigned order[$];
    for (int c = 0; c < Cells; c++) if (ticking[c]) order.push_back(c);
    if (shuffle_order) order.shuffle();
    foreach (order[i]) if (!held[order[i]]) tick_cell_now(order[i]);
    wait_quiet();
    if (outcome_hook) request_outcome(2000);
  endtask

  task automatic request_outcome(input int unsigned budget);
    outcome_budget = budget;
    outcome_requests++;
    wait (outcome_served == outcome_requests);
  endtask

  task automatic wait_quiet();
    @(posedge clk);
    while (quiet_cycles < quiet_fallback) begin
      @(posedge clk);
      if (quiet_cycles >= quiet_needed && units_idle) break;
    end
  endtask

endmodule
