// Polar decoder intake: request checks, packet pairing and the two job buffers
//
// Every accepted request stays in the request FIFO until the search takes its job, and a second
// FIFO of the same depth holds the pairing fields of the requests still waiting for a packet. The
// oldest waiting request pairs with the next packet whose first beat carries its id. Beats of a
// good request's packet are registered and then written into a free job buffer, and the job is
// offered to the search from the cycle after its last write.
module cal_polar_intake #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter type req_t = cal_polar_pkg::req_t,
    localparam int unsigned BufferWidth = cal_polar_pkg::LlrsPerBeat * Cfg.LlrBits
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic req_valid,
    output logic req_ready,
    input  req_t req,

    // LLR packets
    input  logic        llr_tvalid,
    output logic        llr_tready,
    input  logic [63:0] llr_tdata,
    input  logic [ 7:0] llr_tkeep,
    input  logic        llr_tlast,
    input  logic [15:0] llr_tuser,

    // Jobs to the search, in request order, after their packet has ended
    output logic                   job_valid,
    input  logic                   job_ready,
    output req_t                   job_req,
    output cal_polar_pkg::status_e job_status,
    output logic                   job_buffer,

    // Job buffer given back by the search
    input logic release_valid,
    input logic release_buffer,

    // Job buffer reads of rate recovery, data in the next cycle
    input  logic                            jb_read,
    input  logic                            jb_buffer,
    input  logic [cal_polar_pkg::BeatW-1:0] jb_addr,
    output logic [         BufferWidth-1:0] jb_rdata,

    // Events and state
    output logic ev_job,
    output logic ev_req_error,
    output logic ev_llr_error,
    output logic ev_id_discard,
    output logic idle
);

  import cal_polar_pkg::*;

  localparam int unsigned BeatShift = $clog2(LlrsPerBeat);
  localparam int unsigned AlIndexW = $clog2(MaxLogAl + 1);

  typedef struct packed {
    logic [JobIdW-1:0] job_id;
    logic [LogAlW-1:0] al_log2;
    logic              req_error;
  } waiting_t;

  typedef struct packed {
    status_e status;
    logic    buffer;
  } done_t;

  typedef enum logic [1:0] {
    ModeWrite,
    ModeSkip,
    ModeDiscard
  } mode_e;

  // Packet shape of an AL: E = 108 x AL soft bits in ceil(E/8) beats
  function automatic logic [BeatW-1:0] last_beat_index(logic [LogAlW-1:0] al_log2);
    logic [BeatW+BeatShift-1:0] llrs;
    llrs = (BeatW + BeatShift)'(LlrsPerE) << al_log2[AlIndexW-1:0];
    return BeatW'((llrs + (BeatW + BeatShift)'(LlrsPerBeat - 1)) >> BeatShift) - 1'b1;
  endfunction

  function automatic logic [LlrsPerBeat-1:0] last_beat_keep(logic [LogAlW-1:0] al_log2);
    logic [BeatShift-1:0] tail;
    tail = BeatShift'(LlrsPerE << al_log2[AlIndexW-1:0]);
    return tail == '0 ? '1 : LlrsPerBeat'((1 << tail) - 1);
  endfunction

  // Request FIFO, one entry per request until the search takes its job
  logic request_ready;
  logic request_accept;
  logic held_valid;
  logic job_take;
  logic request_empty;

  assign request_accept = req_valid && request_ready;
  assign job_take = job_valid && job_ready;

  cal_fifo #(
      .data_t(req_t),
      .Depth (ReqFifoDepth)
  ) u_request_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (request_ready),
      .in_data  (req),
      .out_valid(held_valid),
      .out_ready(job_take),
      .out_data (job_req),
      .empty    (request_empty)
  );

  // Requests waiting for their packet, oldest at the head
  waiting_t   waiting_in;
  req_rules_t req_rules;
  waiting_t   waiting;
  logic       waiting_ready;
  logic       waiting_valid;
  logic       pair_end;
  logic       unused_waiting_empty;

  assign waiting_in.job_id  = req.job_id;
  assign waiting_in.al_log2 = req.al_log2;

  cal_polar_req_check #(
      .Cfg(Cfg)
  ) u_req_check (
      .al_log2  (req.al_log2),
      .num_sizes(req.num_sizes),
      .size_a   (req.size_a),
      .rnti_mask(req.rnti_mask),
      .rules    (req_rules),
      .error    (waiting_in.req_error)
  );

  cal_fifo #(
      .data_t(waiting_t),
      .Depth (ReqFifoDepth)
  ) u_waiting_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_accept),
      .in_ready (waiting_ready),
      .in_data  (waiting_in),
      .out_valid(waiting_valid),
      .out_ready(pair_end),
      .out_data (waiting),
      .empty    (unused_waiting_empty)
  );

  // Packet state
  logic                      in_packet;
  mode_e                     packet_mode;
  logic  [        BeatW-1:0] beat_count;
  logic                      packet_error;
  logic                      packet_buffer;
  logic  [NumJobBuffers-1:0] buffer_taken;

  logic                      buffer_free;
  logic                      free_buffer;
  logic                      beat;
  logic                      first_beat;
  logic                      id_match;
  mode_e                     beat_mode;
  logic  [        BeatW-1:0] beat_index;
  logic                      beat_buffer;
  logic                      count_bad;
  logic                      keep_bad;
  logic                      beat_bad;
  logic                      beat_failed;
  logic                      write_beat;
  logic                      packet_end;
  logic                      llr_fail;
  logic                      take_buffer;

  assign buffer_free = !(&buffer_taken);
  assign free_buffer = buffer_taken[0];

  // A waiting request takes beats, unless it needs a buffer and none is free at its first beat
  assign llr_tready = waiting_valid && (in_packet || waiting.req_error || buffer_free);

  assign beat = llr_tvalid && llr_tready;
  assign first_beat = beat && !in_packet;
  assign id_match = llr_tuser == waiting.job_id;

  always_comb begin
    beat_mode = packet_mode;
    if (!in_packet) begin
      if (!id_match) begin
        beat_mode = ModeDiscard;
      end else if (waiting.req_error) begin
        beat_mode = ModeSkip;
      end else begin
        beat_mode = ModeWrite;
      end
    end
  end

  assign beat_index  = in_packet ? beat_count : '0;
  assign beat_buffer = in_packet ? packet_buffer : free_buffer;

  // Beat count and tkeep checks against the waiting request's AL
  always_comb begin
    if (llr_tlast) begin
      count_bad = beat_index != last_beat_index(waiting.al_log2);
      keep_bad  = llr_tkeep != last_beat_keep(waiting.al_log2);
    end else begin
      count_bad = beat_index == last_beat_index(waiting.al_log2);
      keep_bad  = llr_tkeep != '1;
    end
  end

  assign beat_bad = count_bad || keep_bad;

  assign beat_failed = beat_bad || (in_packet && packet_error);
  assign write_beat = beat && beat_mode == ModeWrite && !beat_failed;
  assign take_buffer = first_beat && beat_mode == ModeWrite;
  assign packet_end = beat && llr_tlast;
  assign pair_end = packet_end && beat_mode != ModeDiscard;
  assign llr_fail = packet_end && beat_mode == ModeWrite && beat_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet     <= 1'b0;
      packet_mode   <= ModeDiscard;
      beat_count    <= '0;
      packet_error  <= 1'b0;
      packet_buffer <= 1'b0;
    end else if (beat) begin
      in_packet     <= !llr_tlast;
      packet_mode   <= beat_mode;
      beat_count    <= beat_index + 1'b1;
      packet_error  <= beat_failed;
      packet_buffer <= beat_buffer;
    end
  end

  // Job buffers are taken at the first beat and given back by the search, or here on a failure
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_taken <= '0;
    end else begin
      if (take_buffer) begin
        buffer_taken[free_buffer] <= 1'b1;
      end
      if (llr_fail) begin
        buffer_taken[beat_buffer] <= 1'b0;
      end
      if (release_valid) begin
        buffer_taken[release_buffer] <= 1'b0;
      end
    end
  end

  // Registered beat: buffer write, job end and discard count
  logic                      stage_write;
  logic                      stage_done;
  logic                      stage_discard;
  logic                      stage_buffer;
  status_e                   stage_status;
  logic    [      BeatW-1:0] stage_addr;
  logic    [BufferWidth-1:0] stage_data;
  status_e                   end_status;

  always_comb begin
    end_status = StatusNotFound;
    if (beat_mode == ModeSkip) begin
      end_status = StatusReqError;
    end else if (beat_failed) begin
      end_status = StatusLlrError;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_write   <= 1'b0;
      stage_done    <= 1'b0;
      stage_discard <= 1'b0;
      stage_buffer  <= 1'b0;
      stage_status  <= StatusNotFound;
      stage_addr    <= '0;
    end else begin
      stage_write   <= write_beat;
      stage_done    <= pair_end;
      stage_discard <= first_beat && beat_mode == ModeDiscard;
      if (beat) begin
        stage_buffer <= beat_buffer;
        stage_status <= end_status;
        stage_addr   <= beat_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_beat) begin
      stage_data <= llr_tdata;
    end
  end

  // Jobs whose packet has ended, in request order
  done_t done_in;
  done_t done;
  logic  done_ready;
  logic  unused_done_empty;

  assign done_in.status = stage_status;
  assign done_in.buffer = stage_buffer;

  cal_fifo #(
      .data_t(done_t),
      .Depth (ReqFifoDepth)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_done),
      .in_ready (done_ready),
      .in_data  (done_in),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data (done),
      .empty    (unused_done_empty)
  );

  assign job_status = done.status;
  assign job_buffer = done.buffer;

  // Job buffers, written here and read by rate recovery
  logic [NumJobBuffers-1:0]                  ram_enable;
  logic [NumJobBuffers-1:0]                  ram_write;
  logic [NumJobBuffers-1:0][      BeatW-1:0] ram_addr;
  logic [NumJobBuffers-1:0][BufferWidth-1:0] ram_rdata;
  logic                                      read_buffer;

  for (genvar index = 0; index < NumJobBuffers; index++) begin : g_buffer
    assign ram_write[index]  = stage_write && stage_buffer == 1'(index);
    assign ram_enable[index] = ram_write[index] || (jb_read && jb_buffer == 1'(index));
    assign ram_addr[index]   = ram_write[index] ? stage_addr : jb_addr;

    cal_ram_1p #(
        .Depth(JobBufferDepth),
        .Width(BufferWidth)
    ) u_ram (
        .clk   (clk),
        .enable(ram_enable[index]),
        .write (ram_write[index]),
        .addr  (ram_addr[index]),
        .wdata (stage_data),
        .rdata (ram_rdata[index])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_buffer <= 1'b0;
    end else if (jb_read) begin
      read_buffer <= jb_buffer;
    end
  end

  assign jb_rdata = ram_rdata[read_buffer];

  // Events and state
  assign req_ready = request_ready;
  assign ev_job = request_accept;
  assign ev_req_error = stage_done && stage_status == StatusReqError;
  assign ev_llr_error = stage_done && stage_status == StatusLlrError;
  assign ev_id_discard = stage_discard;
  assign idle = request_empty && !in_packet && !stage_write && !stage_done && !stage_discard;

`ifndef SYNTHESIS
  // Job handshake
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> $stable(
      {job_req, job_status, job_buffer}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_status != StatusFound);
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid && job_status == StatusNotFound |-> buffer_taken[job_buffer]);

  // The three FIFOs move together: waiting and ended jobs are both part of the held requests
  assert property (@(posedge clk) disable iff (!rst_n) request_accept |-> waiting_ready);
  assert property (@(posedge clk) disable iff (!rst_n) stage_done |-> done_ready);
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> held_valid);
  assert property (@(posedge clk) disable iff (!rst_n) waiting_valid |-> held_valid);
  assert property (@(posedge clk) disable iff (!rst_n) in_packet |-> waiting_valid);

  // llr_tready falls only for lack of a waiting request or of a buffer
  assert property (@(posedge clk) disable iff (!rst_n)
                   !llr_tready |-> !waiting_valid
                   || (!in_packet && !waiting.req_error && !buffer_free));

  // Buffer ownership: no release of a free buffer or of the one being filled, no read of a free
  // buffer, and never a read and a write of one buffer in one cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> buffer_taken[release_buffer]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid && in_packet && packet_mode == ModeWrite
                   |-> release_buffer != packet_buffer);
  assert property (@(posedge clk) disable iff (!rst_n) jb_read |-> buffer_taken[jb_buffer]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(stage_write && jb_read && stage_buffer == jb_buffer));
  assert property (@(posedge clk) disable iff (!rst_n) take_buffer |-> buffer_free);
  assert property (@(posedge clk) disable iff (!rst_n) stage_write |-> int'(stage_addr) < MaxBeats);

  // Packet state
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_packet && packet_mode == ModeWrite |-> buffer_taken[packet_buffer]);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_ready, llr_tready, job_valid, idle}
  ));

  // Which LLR rules a packet broke so far
  logic packet_count_bad;
  logic packet_keep_bad;
  logic count_seen;
  logic keep_seen;

  assign count_seen = count_bad || (in_packet && packet_count_bad);
  assign keep_seen  = keep_bad || (in_packet && packet_keep_bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_count_bad <= 1'b0;
      packet_keep_bad  <= 1'b0;
    end else if (beat) begin
      packet_count_bad <= count_seen;
      packet_keep_bad  <= keep_seen;
    end
  end

  // Request and LLR errors, each rule alone
  logic one_rule;

  assign one_rule = request_accept && $onehot(req_rules);

  cov_req_error_al :
  cover property (@(posedge clk) disable iff (!rst_n) one_rule && req_rules.al);
  cov_req_error_sizes :
  cover property (@(posedge clk) disable iff (!rst_n) one_rule && req_rules.sizes);
  cov_req_error_a :
  cover property (@(posedge clk) disable iff (!rst_n) one_rule && req_rules.a);
  cov_req_error_mask :
  cover property (@(posedge clk) disable iff (!rst_n) one_rule && req_rules.mask);
  cov_llr_error_beats :
  cover property (@(posedge clk) disable iff (!rst_n) llr_fail && count_seen && !keep_seen);
  cov_llr_error_keep :
  cover property (@(posedge clk) disable iff (!rst_n) llr_fail && keep_seen && !count_seen);

  // Packet discarded by id, and a packet held back with both job buffers taken
  cov_id_discard :
  cover property (@(posedge clk) disable iff (!rst_n) first_beat && beat_mode == ModeDiscard);
  cov_job_buffers_full :
  cover property (@(posedge clk) disable iff (!rst_n)
                  llr_tvalid && waiting_valid && !in_packet && !waiting.req_error && !buffer_free);
`endif

endmodule
