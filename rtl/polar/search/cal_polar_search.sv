// Polar decoder search control and code set-up
//
// A good job takes one of two job slots and a response entry, and its sizes get their code
// parameters one a cycle. A walker prepares the sizes of the oldest job in order, one ahead of the
// core, with the set-up into the table set and rate recovery into the channel buffer that the
// core does not hold. An outcome that finds the DCI ends the job and drops what was prepared for
// it, and error jobs and jobs with every size skipped fill their entry without a decode.
`include "cal_polar_typedef.svh"

module cal_polar_search #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter type req_t = cal_polar_pkg::req_t,
    parameter type rsp_t = cal_polar_pkg::rsp_t,
    parameter type decode_req_t = cal_polar_pkg::decode_req_t,
    parameter type decode_rsp_t = cal_polar_pkg::decode_rsp_t,
    parameter type code_table_t = cal_polar_pkg::code_table_t,
    localparam int unsigned Sizes = Cfg.Sizes,
    localparam int unsigned SizeIndexW = `CAL_POLAR_INDEX_W(Cfg.Sizes)
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the intake
    input  logic                   job_valid,
    output logic                   job_ready,
    input  req_t                   job_req,
    input  cal_polar_pkg::status_e job_status,
    input  logic                   job_buffer,
    output logic                   release_valid,
    output logic                   release_buffer,

    // Rate recovery
    output logic                     rate_valid,
    input  logic                     rate_ready,
    output cal_polar_pkg::rate_req_t rate_req,
    input  logic                     rate_done,

    // Decodes
    output logic                                          dec_valid,
    input  logic                                          dec_ready,
    output decode_req_t                                   dec_req,
    output code_table_t [cal_polar_pkg::NumTableSets-1:0] tables,
    input  logic                                          out_valid,
    output logic                                          out_ready,
    input  decode_rsp_t                                   out_rsp,

    // Response entries
    output logic alloc_valid,
    input  logic alloc_ready,
    input  logic alloc_entry,
    output logic fill_valid,
    output logic fill_entry,
    output rsp_t fill_rsp,

    // Events and state
    output logic                ev_decode,
    output logic                ev_found,
    output logic                ev_crc_stop,
    output logic                ev_metric_stop,
    output logic [SizeIndexW:0] ev_sizes_skipped,
    output logic                idle
);

  import cal_polar_pkg::*;
  import cal_polar_tables_pkg::CrcStart;

  localparam int unsigned NumSlots = 2;
  localparam int unsigned SizeCountW = SizeIndexW + 1;
  localparam int unsigned LimitN = MaxLogN + 1;
  localparam int unsigned EW = LimitN + 1;
  localparam int unsigned FrozenW = MaxLogN;

  typedef struct packed {
    logic               decodable;
    logic [KW-1:0]      k;
    logic [EW-1:0]      e;
    logic [LogNW-1:0]   log_n;
    rate_mode_e         mode;
    logic [LimitN-1:0]  puncture_limit;
    logic [FrozenW-1:0] frozen_below;
  } size_params_t;

  typedef struct packed {
    logic                  occupied;
    logic                  params_ready;
    logic                  ended;
    logic                  released;
    logic                  rates_done;
    logic                  buffer;
    logic                  entry;
    logic                  chan;
    logic [SizeCountW-1:0] next_size;
    logic [Sizes-1:0]      decoded;
  } slot_t;

  typedef enum logic [1:0] {
    WalkIdle,
    WalkPrepare,
    WalkReady
  } walk_e;

  // Rate plan of a job: which sizes need new channel LLRs, the last of them, the last size to
  // decode and the sizes flagged as skipped
  typedef struct packed {
    logic [Sizes-1:0]      need_rate;
    logic [SizeIndexW-1:0] last_rate;
    logic [SizeIndexW-1:0] last_decode;
    logic                  any_decode;
    logic [Sizes-1:0]      skipped;
  } plan_t;

  function automatic plan_t make_plan(size_params_t [Sizes-1:0] sizes,
                                      logic [NumSizesW-1:0] num_sizes);
    plan_t plan;
    logic [LogNW-1:0] previous_log_n;
    rate_mode_e previous_mode;
    plan = '0;
    previous_log_n = '0;
    previous_mode = ModeRepetition;
    for (int size = 0; size < Sizes; size++) begin
      if (NumSizesW'(size) < num_sizes) begin
        if (sizes[size].decodable) begin
          plan.need_rate[size] = !plan.any_decode || sizes[size].log_n != previous_log_n
              || sizes[size].mode != previous_mode;
          if (plan.need_rate[size]) begin
            plan.last_rate = SizeIndexW'(size);
          end
          plan.last_decode = SizeIndexW'(size);
          plan.any_decode = 1'b1;
          previous_log_n = sizes[size].log_n;
          previous_mode = sizes[size].mode;
        end else begin
          plan.skipped[size] = 1'b1;
        end
      end
    end
    return plan;
  endfunction

  // Slots
  slot_t        [NumSlots-1:0]            slot;
  req_t         [NumSlots-1:0]            job;
  size_params_t [NumSlots-1:0][Sizes-1:0] sizes;
  plan_t        [NumSlots-1:0]            plan;
  logic                                   head;

  for (genvar index = 0; index < NumSlots; index++) begin : g_plan
    assign plan[index] = make_plan(sizes[index], job[index].num_sizes);
  end

  // Core, walker and rate recovery state
  logic                   core_busy;
  logic                   core_slot;
  logic  [SizeIndexW-1:0] core_size;
  logic                   core_set;
  logic                   core_chan;

  walk_e                  walk_state;
  logic                   walk_slot;
  logic  [SizeIndexW-1:0] walk_size;
  logic                   walk_set;
  logic                   walk_chan;
  logic                   walk_rate_pending;
  logic                   walk_rate_wait;
  logic                   walk_setup_wait;

  logic                   rate_busy;
  logic                   rate_slot;
  logic  [SizeIndexW-1:0] rate_size;

  // Job intake and the fill port. An error job takes the fill port in the cycle it is taken and
  // holds back the core's outcome for that cycle, so alloc_valid never falls before the take.
  logic                   take_slot;
  logic                   job_good;
  logic                   slot_free;
  logic                   params_busy;
  logic                   take;
  logic                   take_error;
  logic                   take_good;

  assign take_slot = slot[head].occupied ? !head : head;
  assign job_good = job_status == StatusNotFound;
  assign slot_free = !slot[take_slot].occupied && !params_busy;
  assign alloc_valid = job_valid && (!job_good || slot_free);
  assign job_ready = alloc_valid && alloc_ready;
  assign take = job_valid && job_ready;
  assign take_error = take && !job_good;
  assign take_good = take && job_good;

  // Outcome of the core, and the job end it may cause
  logic outcome;
  logic found;
  logic outcome_ends;
  logic [InfoIdxW-1:0] unused_stop_bit;

  assign out_ready = core_busy && !take_error;
  assign outcome = out_valid && out_ready;
  assign found = out_rsp.end_kind == EndFound;
  assign unused_stop_bit = out_rsp.stop_bit;
  assign outcome_ends = outcome && (found || core_size == plan[core_slot].last_decode);

  // A job with no size to decode ends at once when the port is free
  logic [NumSlots-1:0] empty_end;
  logic                empty_fill;
  logic                empty_slot;

  for (genvar index = 0; index < NumSlots; index++) begin : g_empty
    assign empty_end[index] = slot[index].occupied && slot[index].params_ready
        && !slot[index].ended && !plan[index].any_decode;
  end

  assign empty_fill = |empty_end && !take_error && !outcome;
  assign empty_slot = !empty_end[0];

  // Response of the fill
  rsp_t             fill_next;
  logic             fill_next_valid;
  logic             fill_next_entry;
  logic [Sizes-1:0] found_mask;

  always_comb begin
    found_mask = '0;
    for (int size = 0; size < Sizes; size++) begin
      found_mask[size] = SizeIndexW'(size) <= core_size;
    end
  end

  always_comb begin
    fill_next = '0;
    fill_next_valid = 1'b0;
    fill_next_entry = 1'b0;
    if (take_error) begin
      fill_next_valid  = 1'b1;
      fill_next_entry  = alloc_entry;
      fill_next.job_id = job_req.job_id;
      fill_next.status = job_status;
    end else if (outcome_ends) begin
      fill_next_valid = 1'b1;
      fill_next_entry = slot[core_slot].entry;
      fill_next.job_id = job[core_slot].job_id;
      fill_next.sizes_decoded = slot[core_slot].decoded;
      if (found) begin
        fill_next.status = StatusFound;
        fill_next.size_index = core_size;
        fill_next.rnti_index = out_rsp.rnti_index;
        fill_next.a = job[core_slot].size_a[core_size];
        fill_next.payload = out_rsp.payload;
        fill_next.metric = out_rsp.metric;
        fill_next.sizes_skipped = plan[core_slot].skipped & found_mask;
      end else begin
        fill_next.status = StatusNotFound;
        fill_next.sizes_skipped = plan[core_slot].skipped;
      end
    end else if (empty_fill) begin
      fill_next_valid = 1'b1;
      fill_next_entry = slot[empty_slot].entry;
      fill_next.job_id = job[empty_slot].job_id;
      fill_next.status = StatusNotFound;
      fill_next.sizes_skipped = plan[empty_slot].skipped;
    end
  end

  function automatic logic [SizeIndexW:0] count_ones(logic [Sizes-1:0] flags);
    logic [SizeIndexW:0] count;
    count = '0;
    for (int size = 0; size < Sizes; size++) begin
      count = count + (SizeIndexW + 1)'(flags[size]);
    end
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid       <= 1'b0;
      fill_entry       <= 1'b0;
      ev_sizes_skipped <= '0;
      ev_decode        <= 1'b0;
      ev_found         <= 1'b0;
      ev_crc_stop      <= 1'b0;
      ev_metric_stop   <= 1'b0;
    end else begin
      fill_valid       <= fill_next_valid;
      fill_entry       <= fill_next_entry;
      ev_sizes_skipped <= fill_next_valid ? count_ones(fill_next.sizes_skipped) : '0;
      ev_decode        <= dec_valid && dec_ready;
      ev_found         <= outcome && out_rsp.end_kind == EndFound;
      ev_crc_stop      <= outcome && out_rsp.end_kind == EndCrcStop;
      ev_metric_stop   <= outcome && out_rsp.end_kind == EndMetricStop;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_next_valid) begin
      fill_rsp <= fill_next;
    end
  end

  // Code parameters of a new job, one size a cycle
  logic                          params_slot;
  logic         [SizeCountW-1:0] params_issue;
  logic                          params_in_valid;
  logic                          params_out_valid;
  logic         [SizeIndexW-1:0] params_out_tag;
  size_params_t                  params_out;

  logic         [        AW-1:0] params_in_a;

  // Sizes above num_sizes may hold any value, so they get the smallest A instead
  assign params_in_valid = params_busy && params_issue < SizeCountW'(Sizes);
  assign params_in_a = params_issue < SizeCountW'(job[params_slot].num_sizes)
      ? job[params_slot].size_a[SizeIndexW'(params_issue)] : AW'(MinA);

  cal_polar_code_params #(
      .Cfg(Cfg)
  ) u_params (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (params_in_valid),
      .in_tag            (SizeIndexW'(params_issue)),
      .in_a              (params_in_a),
      .in_al_log2        (job[params_slot].al_log2),
      .out_valid         (params_out_valid),
      .out_tag           (params_out_tag),
      .out_decodable     (params_out.decodable),
      .out_k             (params_out.k),
      .out_e             (params_out.e),
      .out_log_n         (params_out.log_n),
      .out_mode          (params_out.mode),
      .out_puncture_limit(params_out.puncture_limit),
      .out_frozen_below  (params_out.frozen_below)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_busy  <= 1'b0;
      params_slot  <= 1'b0;
      params_issue <= '0;
    end else if (take_good) begin
      params_busy  <= 1'b1;
      params_slot  <= take_slot;
      params_issue <= '0;
    end else if (params_busy) begin
      if (params_in_valid) begin
        params_issue <= params_issue + 1'b1;
      end
      if (params_out_valid && params_out_tag == SizeIndexW'(Sizes - 1)) begin
        params_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_good) begin
      job[take_slot] <= job_req;
    end
    if (params_out_valid) begin
      sizes[params_slot][params_out_tag] <= params_out;
    end
  end

  // Walker choice: the oldest job with sizes left, once its parameters are known
  logic [  NumSlots-1:0] has_work;
  logic                  pick_valid;
  logic                  pick_slot;
  logic [SizeIndexW-1:0] pick_size;
  logic                  pick_decode;
  logic                  walk_step;
  logic                  walk_start;
  logic                  walk_cancel;

  for (genvar index = 0; index < NumSlots; index++) begin : g_work
    assign has_work[index] = slot[index].occupied && slot[index].params_ready
        && !slot[index].ended
        && slot[index].next_size < SizeCountW'(job[index].num_sizes);
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = head;
    if (has_work[head]) begin
      pick_valid = 1'b1;
    end else if (has_work[!head] && (!slot[head].occupied || slot[head].params_ready)) begin
      pick_valid = 1'b1;
      pick_slot  = !head;
    end
  end

  assign pick_size   = SizeIndexW'(slot[pick_slot].next_size);
  assign pick_decode = sizes[pick_slot][pick_size].decodable;
  // No step in an outcome's cycle, which may end the picked job
  assign walk_step   = walk_state == WalkIdle && pick_valid && !outcome;
  assign walk_start  = walk_step && pick_decode;
  assign walk_cancel = outcome && found && walk_state != WalkIdle && walk_slot == core_slot;

  // Set-up engine, started a cycle after the walker from its own registers, to keep the pick
  // logic off the clear of 512 leaves
  logic                  setup_start;
  logic                  setup_busy;
  logic                  setup_done;
  logic                  setup_set;
  size_params_t          walk_params;
  logic         [AW-1:0] walk_a;

  assign walk_params = sizes[walk_slot][walk_size];
  assign walk_a = job[walk_slot].size_a[walk_size];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_start <= 1'b0;
    end else begin
      setup_start <= walk_start;
    end
  end

  cal_polar_setup #(
      .code_table_t(code_table_t)
  ) u_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (setup_start),
      .cancel        (walk_cancel),
      .start_set     (walk_set),
      .log_n         (walk_params.log_n),
      .mode          (walk_params.mode),
      .k             (walk_params.k),
      .a             (walk_a),
      .e             (walk_params.e),
      .puncture_limit(walk_params.puncture_limit),
      .frozen_below  (walk_params.frozen_below),
      .busy          (setup_busy),
      .done          (setup_done),
      .writing_set   (setup_set),
      .tables        (tables)
  );

  // Rate recovery requests
  logic rate_take;

  assign rate_valid = walk_state == WalkPrepare && walk_rate_pending;
  assign rate_take = rate_valid && rate_ready;
  assign rate_req.job_buffer = slot[walk_slot].buffer;
  assign rate_req.chan_buffer = walk_chan;
  assign rate_req.al_log2 = job[walk_slot].al_log2;
  assign rate_req.log_n = sizes[walk_slot][walk_size].log_n;
  assign rate_req.mode = sizes[walk_slot][walk_size].mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_busy <= 1'b0;
      rate_slot <= 1'b0;
      rate_size <= '0;
    end else if (rate_take) begin
      rate_busy <= 1'b1;
      rate_slot <= walk_slot;
      rate_size <= walk_size;
    end else if (rate_done) begin
      rate_busy <= 1'b0;
    end
  end

  // Walker
  logic dispatch;

  assign dec_valid = walk_state == WalkReady && !core_busy;
  assign dispatch  = dec_valid && dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state        <= WalkIdle;
      walk_slot         <= 1'b0;
      walk_size         <= '0;
      walk_set          <= 1'b0;
      walk_chan         <= 1'b0;
      walk_rate_pending <= 1'b0;
      walk_rate_wait    <= 1'b0;
      walk_setup_wait   <= 1'b0;
    end else begin
      unique case (walk_state)
        WalkIdle: begin
          if (walk_start) begin
            walk_state <= WalkPrepare;
            walk_slot <= pick_slot;
            walk_size <= pick_size;
            walk_set <= !core_set;
            walk_rate_pending <= plan[pick_slot].need_rate[pick_size];
            walk_rate_wait <= 1'b0;
            walk_setup_wait <= 1'b1;
            walk_chan <= plan[pick_slot].need_rate[pick_size] ? !core_chan : slot[pick_slot].chan;
          end
        end
        WalkPrepare: begin
          if (walk_cancel) begin
            walk_state <= WalkIdle;
          end else begin
            if (rate_take) begin
              walk_rate_pending <= 1'b0;
              walk_rate_wait    <= 1'b1;
            end
            if (rate_done && walk_rate_wait) begin
              walk_rate_wait <= 1'b0;
            end
            if (setup_done) begin
              walk_setup_wait <= 1'b0;
            end
            if (!walk_rate_pending && !walk_rate_wait && !walk_setup_wait) begin
              walk_state <= WalkReady;
            end
          end
        end
        WalkReady: begin
          if (walk_cancel) begin
            walk_state <= WalkIdle;
          end else if (dispatch) begin
            walk_state <= WalkIdle;
          end
        end
        default: walk_state <= WalkIdle;
      endcase
    end
  end

  // Descriptor, captured with the set-up start
  always_ff @(posedge clk) begin
    if (setup_start) begin
      dec_req.table_set    <= walk_set;
      dec_req.chan_buffer  <= walk_chan;
      dec_req.log_n        <= walk_params.log_n;
      dec_req.a            <= walk_a;
      dec_req.k            <= walk_params.k;
      dec_req.crc_start    <= walk_a <= AW'(MaxA) ? CrcStart[walk_a] : '0;
      dec_req.rnti         <= job[walk_slot].rnti;
      dec_req.rnti_mask    <= job[walk_slot].rnti_mask[walk_size];
      dec_req.metric_limit <= job[walk_slot].metric_limit;
    end
  end

  // Core ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_busy <= 1'b0;
      core_slot <= 1'b0;
      core_size <= '0;
      core_set  <= 1'b1;
      core_chan <= 1'b1;
    end else if (dispatch) begin
      core_busy <= 1'b1;
      core_slot <= walk_slot;
      core_size <= walk_size;
      core_set  <= walk_set;
      core_chan <= walk_chan;
    end else if (outcome) begin
      core_busy <= 1'b0;
    end
  end

  // Job buffer release: after the job's last rate recovery, or at its end, never under a read
  logic [NumSlots-1:0] want_release;
  logic                release_slot;

  for (genvar index = 0; index < NumSlots; index++) begin : g_release
    assign want_release[index] = slot[index].occupied && !slot[index].released
        && (slot[index].rates_done || slot[index].ended)
        && !(rate_busy && rate_slot == 1'(index))
        && !(walk_state == WalkPrepare && walk_slot == 1'(index) && walk_rate_pending);
  end

  assign release_slot   = want_release[head] ? head : !head;
  assign release_valid  = |want_release;
  assign release_buffer = slot[release_slot].buffer;

  // Slot state
  for (genvar index = 0; index < NumSlots; index++) begin : g_slot
    logic taken_here;
    logic ends_here;

    assign taken_here = take_good && take_slot == 1'(index);
    assign ends_here = (outcome_ends && !take_error && core_slot == 1'(index))
        || (empty_fill && empty_slot == 1'(index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot[index] <= '0;
      end else if (taken_here) begin
        slot[index].occupied     <= 1'b1;
        slot[index].params_ready <= 1'b0;
        slot[index].ended        <= 1'b0;
        slot[index].released     <= 1'b0;
        slot[index].rates_done   <= 1'b0;
        slot[index].buffer       <= job_buffer;
        slot[index].entry        <= alloc_entry;
        slot[index].chan         <= 1'b0;
        slot[index].next_size    <= '0;
        slot[index].decoded      <= '0;
      end else if (slot[index].occupied) begin
        if (params_out_valid && params_slot == 1'(index)
            && params_out_tag == SizeIndexW'(Sizes - 1)) begin
          slot[index].params_ready <= 1'b1;
        end
        if (walk_step && pick_slot == 1'(index)) begin
          slot[index].next_size <= slot[index].next_size + 1'b1;
        end
        if (rate_take && walk_slot == 1'(index)) begin
          slot[index].chan <= walk_chan;
        end
        if (rate_done && rate_slot == 1'(index) && rate_size == plan[index].last_rate) begin
          slot[index].rates_done <= 1'b1;
        end
        if (dispatch && walk_slot == 1'(index)) begin
          slot[index].decoded[walk_size] <= 1'b1;
        end
        if (ends_here) begin
          slot[index].ended <= 1'b1;
        end
        if (release_valid && release_slot == 1'(index)) begin
          slot[index].released <= 1'b1;
        end
        if (slot[index].ended && slot[index].released) begin
          slot[index].occupied <= 1'b0;
        end
      end
    end
  end

  // The head is the older slot whenever any slot holds a job
  logic [NumSlots-1:0] leaving;

  for (genvar index = 0; index < NumSlots; index++) begin : g_leaving
    assign leaving[index] = slot[index].occupied && slot[index].ended && slot[index].released;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= 1'b0;
    end else if (leaving[head] && (slot[!head].occupied || take_good)) begin
      head <= !head;
    end
  end

  assign idle = !slot[0].occupied && !slot[1].occupied && !params_busy && !core_busy
      && walk_state == WalkIdle && !rate_busy && !setup_busy && !fill_valid && !ev_decode
      && !ev_found && !ev_crc_stop && !ev_metric_stop && ev_sizes_skipped == '0;

`ifndef SYNTHESIS
  // Entries alternate in request order, and each is filled once
  logic                  alloc_seen;
  logic                  alloc_last;
  logic [NumEntries-1:0] entry_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_seen <= 1'b0;
      alloc_last <= 1'b0;
      entry_open <= '0;
    end else begin
      if (take) begin
        alloc_seen <= 1'b1;
        alloc_last <= alloc_entry;
      end
      if (fill_valid) begin
        entry_open[fill_entry] <= 1'b0;
      end
      if (take) begin
        entry_open[alloc_entry] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   take && alloc_seen |-> alloc_entry != alloc_last);
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !entry_open[alloc_entry]);
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> entry_open[fill_entry]);

  // A good job arrives with a well-formed request
  logic       job_req_error;
  req_rules_t unused_job_req_rules;

  cal_polar_req_check #(
      .Cfg(Cfg)
  ) u_req_check (
      .al_log2  (job_req.al_log2),
      .num_sizes(job_req.num_sizes),
      .size_a   (job_req.size_a),
      .rnti_mask(job_req.rnti_mask),
      .rules    (unused_job_req_rules),
      .error    (job_req_error)
  );

  assert property (@(posedge clk) disable iff (!rst_n) take_good |-> !job_req_error);

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && !dec_ready |=> dec_valid);
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && !dec_ready |=> $stable(
      dec_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> job_valid);
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> alloc_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rate_valid && !rate_ready && !walk_cancel |=> rate_valid && $stable(
      rate_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |-> core_busy);

  // The core's table set and channel buffer are never written while it owns them
  assert property (@(posedge clk) disable iff (!rst_n)
                   core_busy && setup_busy |-> setup_set != core_set);
  assert property (@(posedge clk) disable iff (!rst_n)
                   core_busy && rate_take |-> rate_req.chan_buffer != core_chan);
  assert property (@(posedge clk) disable iff (!rst_n)
                   dispatch |-> dec_req.table_set == walk_set && dec_req.chan_buffer == walk_chan);
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> !setup_busy && !setup_start);

  // A set-up start finds the walker preparing, so idle needs no term of its own for it
  assert property (@(posedge clk) disable iff (!rst_n) setup_start |-> walk_state == WalkPrepare);

  // Code parameters arrive only for a pass in flight, one per issue and in issue order
  logic [SizeCountW-1:0] params_received;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_received <= '0;
    end else if (take_good) begin
      params_received <= '0;
    end else if (params_out_valid) begin
      params_received <= params_received + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) params_out_valid |-> params_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
                   params_out_valid |-> params_received < params_issue
                   && params_out_tag == SizeIndexW'(params_received));
  assert property (@(posedge clk) disable iff (!rst_n) setup_start |-> walk_params.decodable);

  // Entries in order: an outcome always belongs to a live job, and a job ends once
  assert property (@(posedge clk) disable iff (!rst_n)
                   outcome |-> slot[core_slot].occupied && !slot[core_slot].ended);
  assert property (@(posedge clk) disable iff (!rst_n) take_good |-> !slot[take_slot].occupied);
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {take_error, outcome_ends, empty_fill}
  ) <= 1);

  // Buffers: no release under a rate read, and no rate after the job's buffer is gone
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> !(rate_busy && rate_slot == release_slot));
  assert property (@(posedge clk) disable iff (!rst_n)
                   rate_take |-> !slot[walk_slot].released && !slot[walk_slot].ended);
  assert property (@(posedge clk) disable iff (!rst_n)
                   dispatch |-> slot[walk_slot].occupied && !slot[walk_slot].ended);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_ready, alloc_valid, dec_valid, rate_valid, out_ready, release_valid, fill_valid, idle}
  ));

  // Sizes skipped, found late, and decoded from an earlier size's channel LLRs
  cov_size_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && !pick_decode);
  cov_found_second_size :
  cover property (@(posedge clk) disable iff (!rst_n)
                                         outcome && found && core_size == SizeIndexW'(1));
  cov_found_last_of_four :
  cover property (@(posedge clk) disable iff (!rst_n)
                                          outcome && found && core_size == SizeIndexW'(3)
                                          && job[core_slot].num_sizes == NumSizesW'(4));
  cov_rate_reused :
  cover property (@(posedge clk) disable iff (!rst_n)
                                   dispatch && !plan[walk_slot].need_rate[walk_size]);
`endif

endmodule
