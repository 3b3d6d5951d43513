// Polar decoder pipeline without its core: intake, search with rate recovery, and output
//
// A small model stands in for the core. It takes a descriptor when it likes, answers with a free
// outcome after any number of cycles and holds the outcome until the search takes it. While it
// holds a descriptor it reads one channel row of its own choosing. Every unit runs on one clock,
// so the clock gates of the top and their masks are not part of this harness.
`include "cal_polar_typedef.svh"

module cal_polar_formal_flow
  import cal_polar_formal_pkg::FlowCfg;
  import cal_polar_formal_pkg::req_t;
  import cal_polar_formal_pkg::rsp_t;
  import cal_polar_formal_pkg::decode_req_t;
  import cal_polar_formal_pkg::decode_rsp_t;
  import cal_polar_formal_pkg::code_table_t;
#(
    // Responses are checked against the jobs that the search takes rather than the requests, for
    // the proofs that replace the intake
    parameter bit FromJobs = 1'b0,
    // Rate recovery has its channel buffers, for the check of their write ports
    parameter bit RealRate = 1'b1,
    // Width of the order checks' counters, enough for the requests in flight
    parameter int unsigned OrderCountW = 6
) (
    input logic clk,
    input logic rst_n,

    // Requests and LLR packets, free
    input  logic        req_valid,
    output logic        req_ready,
    input  req_t        req,
    input  logic        llr_tvalid,
    output logic        llr_tready,
    input  logic [63:0] llr_tdata,
    input  logic [ 7:0] llr_tkeep,
    input  logic        llr_tlast,
    input  logic [15:0] llr_tuser,

    // Responses
    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp,

    // Choices of the core model
    input logic                                                               core_take,
    input logic                                                               core_finish,
    input decode_rsp_t                                                        core_outcome,
    input logic        [cal_polar_pkg::MaxLogN-$clog2(FlowCfg.PePerPath)-1:0] core_row,

    // Request or job that the proof follows, chosen as it enters
    input logic watch
);

  import cal_polar_pkg::*;

  localparam cal_polar_cfg_t Cfg = FlowCfg;
  localparam int unsigned BufferWidth = LlrsPerBeat * Cfg.LlrBits;

  // Intake to search
  logic                                                              job_valid;
  logic                                                              job_ready;
  req_t                                                              job_req;
  status_e                                                           job_status;
  logic                                                              job_buffer;
  logic                                                              release_valid;
  logic                                                              release_buffer;
  logic                                                              jb_read;
  logic                                                              jb_buffer;
  logic        [                        BeatW-1:0]                   jb_addr;
  logic        [                  BufferWidth-1:0]                   jb_rdata;
  logic                                                              intake_idle;
  logic                                                              unused_intake_events;
  logic                                                              ev_job;
  logic                                                              ev_req_error;
  logic                                                              ev_llr_error;
  logic                                                              ev_id_discard;

  // Search to rate recovery, core and output
  logic                                                              rate_valid;
  logic                                                              rate_ready;
  rate_req_t                                                         rate_req;
  logic                                                              rate_done;
  logic                                                              rate_idle;
  logic                                                              dec_valid;
  logic                                                              dec_ready;
  decode_req_t                                                       dec_req;
  code_table_t [                 NumTableSets-1:0]                   tables;
  logic                                                              out_valid;
  logic                                                              out_ready;
  decode_rsp_t                                                       out_rsp;
  logic                                                              alloc_valid;
  logic                                                              alloc_ready;
  logic                                                              alloc_entry;
  logic                                                              fill_valid;
  logic                                                              fill_entry;
  rsp_t                                                              fill_rsp;
  logic                                                              search_idle;
  logic                                                              output_idle;
  logic                                                              ev_decode;
  logic                                                              ev_found;
  logic                                                              ev_crc_stop;
  logic                                                              ev_metric_stop;
  logic        [  `CAL_POLAR_INDEX_W(Cfg.Sizes):0]                   ev_sizes_skipped;

  // Core model
  logic                                                              chan_buffer;
  logic        [MaxLogN-$clog2(Cfg.PePerPath)-1:0]                   chan_row;
  logic        [                Cfg.PePerPath-1:0][Cfg.ChanBits-1:0] chan_llr_a;
  logic        [                Cfg.PePerPath-1:0][Cfg.ChanBits-1:0] chan_llr_b;

  cal_polar_intake #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req           (req),
      .llr_tvalid    (llr_tvalid),
      .llr_tready    (llr_tready),
      .llr_tdata     (llr_tdata),
      .llr_tkeep     (llr_tkeep),
      .llr_tlast     (llr_tlast),
      .llr_tuser     (llr_tuser),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_req       (job_req),
      .job_status    (job_status),
      .job_buffer    (job_buffer),
      .release_valid (release_valid),
      .release_buffer(release_buffer),
      .jb_read       (jb_read),
      .jb_buffer     (jb_buffer),
      .jb_addr       (jb_addr),
      .jb_rdata      (jb_rdata),
      .ev_job        (ev_job),
      .ev_req_error  (ev_req_error),
      .ev_llr_error  (ev_llr_error),
      .ev_id_discard (ev_id_discard),
      .idle          (intake_idle)
  );

  cal_polar_search #(
      .Cfg         (Cfg),
      .req_t       (req_t),
      .rsp_t       (rsp_t),
      .decode_req_t(decode_req_t),
      .decode_rsp_t(decode_rsp_t),
      .code_table_t(code_table_t)
  ) u_search (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_req         (job_req),
      .job_status      (job_status),
      .job_buffer      (job_buffer),
      .release_valid   (release_valid),
      .release_buffer  (release_buffer),
      .rate_valid      (rate_valid),
      .rate_ready      (rate_ready),
      .rate_req        (rate_req),
      .rate_done       (rate_done),
      .dec_valid       (dec_valid),
      .dec_ready       (dec_ready),
      .dec_req         (dec_req),
      .tables          (tables),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_rsp         (out_rsp),
      .alloc_valid     (alloc_valid),
      .alloc_ready     (alloc_ready),
      .alloc_entry     (alloc_entry),
      .fill_valid      (fill_valid),
      .fill_entry      (fill_entry),
      .fill_rsp        (fill_rsp),
      .ev_decode       (ev_decode),
      .ev_found        (ev_found),
      .ev_crc_stop     (ev_crc_stop),
      .ev_metric_stop  (ev_metric_stop),
      .ev_sizes_skipped(ev_sizes_skipped),
      .idle            (search_idle)
  );

  cal_polar_rate #(
      .Cfg(Cfg)
  ) u_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .rate_valid (rate_valid),
      .rate_ready (rate_ready),
      .rate_req   (rate_req),
      .rate_done  (rate_done),
      .jb_read    (jb_read),
      .jb_buffer  (jb_buffer),
      .jb_addr    (jb_addr),
      .jb_rdata   (jb_rdata),
      .chan_buffer(chan_buffer),
      .chan_row_a (chan_row),
      .chan_row_b (chan_row),
      .chan_llr_a (chan_llr_a),
      .chan_llr_b (chan_llr_b),
      .idle       (rate_idle)
  );

  cal_polar_output #(
      .rsp_t(rsp_t)
  ) u_output (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_entry(alloc_entry),
      .fill_valid (fill_valid),
      .fill_entry (fill_entry),
      .fill_rsp   (fill_rsp),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp        (rsp),
      .idle       (output_idle)
  );

  assign unused_intake_events = ^{ev_job, ev_req_error, ev_llr_error, ev_id_discard, ev_decode,
                                  ev_found, ev_crc_stop, ev_metric_stop, ev_sizes_skipped,
                                  intake_idle, search_idle, rate_idle, output_idle, chan_llr_b};

  // Core model
  typedef enum logic [1:0] {
    CoreIdle,
    CoreBusy,
    CoreOut
  } core_e;

  core_e core_state;
  logic  core_accept;
  logic  core_set;

  assign dec_ready   = core_state == CoreIdle && core_take;
  assign core_accept = dec_valid && dec_ready;
  assign out_valid   = core_state == CoreOut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_state  <= CoreIdle;
      core_set    <= 1'b0;
      chan_buffer <= 1'b0;
      chan_row    <= '0;
      out_rsp     <= '0;
    end else begin
      case (core_state)
        CoreIdle: begin
          if (core_accept) begin
            core_state  <= CoreBusy;
            core_set    <= dec_req.table_set;
            chan_buffer <= dec_req.chan_buffer;
            chan_row    <= core_row;
          end
        end
        CoreBusy: begin
          if (core_finish) begin
            core_state <= CoreOut;
            out_rsp    <= core_outcome;
          end
        end
        default: begin
          if (out_ready) begin
            core_state <= CoreIdle;
          end
        end
      endcase
    end
  end

  // The outcome is one of the three ends, with an RNTI index that the build has
  logic outcome_legal;

  assign outcome_legal = core_outcome.end_kind != 2'd3 && 32'(core_outcome.rnti_index) < Cfg.Rntis;

  // Property 3: every response is owed and carries the id of the oldest request without one.
  // The intake also hands the jobs over in request order.
  logic req_accept;
  logic job_take;
  logic rsp_send;
  logic rsp_owed;
  logic rsp_in_order;
  logic job_owed;
  logic job_in_order;
  logic rsp_room;
  logic job_room;

  assign req_accept = req_valid && req_ready;
  assign job_take   = job_valid && job_ready;
  assign rsp_send   = rsp_valid && rsp_ready;

  cal_polar_formal_order #(
      .CountW(OrderCountW)
  ) u_response_order (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_fire (FromJobs ? job_take : req_accept),
      .in_id   (FromJobs ? job_req.job_id : req.job_id),
      .out_fire(rsp_send),
      .out_id  (rsp.job_id),
      .watch   (watch),
      .owed    (rsp_owed),
      .in_order(rsp_in_order),
      .room    (rsp_room)
  );

  cal_polar_formal_order #(
      .CountW(OrderCountW)
  ) u_job_order (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_fire (req_accept),
      .in_id   (req.job_id),
      .out_fire(job_take),
      .out_id  (job_req.job_id),
      .watch   (watch),
      .owed    (job_owed),
      .in_order(job_in_order),
      .room    (job_room)
  );

  // Property 4: a job buffer is not written while rate recovery reads it
  logic       rate_active;
  logic       rate_buffer;
  logic [1:0] jb_write;
  logic       jb_exclusive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_active <= 1'b0;
      rate_buffer <= 1'b0;
    end else if (rate_valid && rate_ready) begin
      rate_active <= 1'b1;
      rate_buffer <= rate_req.job_buffer;
    end else if (rate_done) begin
      rate_active <= 1'b0;
    end
  end

  if (!FromJobs) begin : g_jb_write
    assign jb_write[0] = u_intake.g_buffer[0].u_ram.enable && u_intake.g_buffer[0].u_ram.write;
    assign jb_write[1] = u_intake.g_buffer[1].u_ram.enable && u_intake.g_buffer[1].u_ram.write;
  end else begin : g_no_jb_write
    assign jb_write = '0;
  end
  assign jb_exclusive = !(rate_active && jb_write[rate_buffer])
      && !(rate_valid && rate_ready && jb_write[rate_req.job_buffer]);

  // Property 4: set-up and rate recovery leave alone the table set and channel buffer that the
  // core holds, from the cycle that accepts its descriptor to the cycle that takes its outcome. We
  // look at the write side of the set-up and of each channel buffer.
  logic       core_holds;
  logic       hold_now;
  logic       hold_set;
  logic       hold_chan;
  logic       setup_writes_held;
  logic [1:0] chan_write;
  logic       table_exclusive;
  logic       chan_exclusive;

  assign core_holds = core_state != CoreIdle;
  assign hold_now = core_accept || (core_holds && !(out_valid && out_ready));
  assign hold_set = core_accept ? dec_req.table_set : core_set;
  assign hold_chan = core_accept ? dec_req.chan_buffer : chan_buffer;

  assign setup_writes_held = (u_search.u_setup.start && u_search.u_setup.start_set == hold_set)
      || (u_search.u_setup.busy && u_search.u_setup.writing_set == hold_set);
  if (RealRate) begin : g_chan_write
    assign chan_write[0] = u_rate.g_buffer[0].u_buffer.clear || |u_rate.g_buffer[0].u_buffer.write;
    assign chan_write[1] = u_rate.g_buffer[1].u_buffer.clear || |u_rate.g_buffer[1].u_buffer.write;
  end else begin : g_no_chan_write
    assign chan_write = '0;
  end

  // Rate recovery at work on a channel buffer, from its request to rate_done
  logic rate_chan_active;
  logic rate_chan;
  logic chan_request_exclusive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_chan_active <= 1'b0;
      rate_chan        <= 1'b0;
    end else if (rate_valid && rate_ready) begin
      rate_chan_active <= 1'b1;
      rate_chan        <= rate_req.chan_buffer;
    end else if (rate_done) begin
      rate_chan_active <= 1'b0;
    end
  end

  assign chan_request_exclusive = !(hold_now && ((rate_chan_active && rate_chan == hold_chan)
      || (rate_valid && rate_ready && rate_req.chan_buffer == hold_chan)));

  // Rate recovery writes only the channel buffer of the request it works on
  logic rate_writes_own;

  assign rate_writes_own = (!chan_write[0] || (rate_chan_active && !rate_chan))
      && (!chan_write[1] || (rate_chan_active && rate_chan));
  assign table_exclusive = !(hold_now && setup_writes_held);
  assign chan_exclusive = !(hold_now && chan_write[hold_chan]);

`ifdef FORMAL
  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
    assume (outcome_legal);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p3_response_room : assert (rsp_room);
      p3_response_owed : assert (!rsp_send || rsp_owed);
      p3_response_order : assert (!rsp_send || rsp_in_order);
      p3_job_room : assert (FromJobs || job_room);
      p3_job_owed : assert (FromJobs || !job_take || job_owed);
      p3_job_order : assert (FromJobs || !job_take || job_in_order);
      p4_job_buffer : assert (jb_exclusive);
      p4_table_set : assert (table_exclusive);
      p4_chan_buffer : assert (chan_exclusive);
      p4_chan_request : assert (chan_request_exclusive);
      p4_rate_writes : assert (rate_writes_own);
    end
  end

  // Events past the depth that the cover tasks reach. The reach tasks expect each of these to
  // fail within their bound.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      r_rate_while_write : assert (!(rate_active && jb_write[!rate_buffer]));
      r_chan_write : assert (!(|chan_write));
      r_good_job : assert (!(job_take && job_status == StatusNotFound));
    end
  end
`else
  p3_response_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_room);
  p3_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_send |-> rsp_owed);
  p3_response_order :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_send |-> rsp_in_order);
  p3_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) FromJobs || job_room);
  p3_job_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !FromJobs && job_take |-> job_owed);
  p3_job_order :
  assert property (@(posedge clk) disable iff (!rst_n) !FromJobs && job_take |-> job_in_order);

  // Every response against a queue of all accepted ids
  logic [JobIdW-1:0] id_queue[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_queue.delete();
    end else begin
      if (rsp_send) begin
        void'(id_queue.pop_front());
      end
      if (FromJobs ? job_take : req_accept) begin
        id_queue.push_back(FromJobs ? job_req.job_id : req.job_id);
      end
    end
  end

  p3_response_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_send |-> id_queue.size() != 0 && rsp.job_id == id_queue[0]);
  p4_job_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) rate_active || rate_valid && rate_ready |-> jb_exclusive);
  p4_table_set :
  assert property (@(posedge clk) disable iff (!rst_n) hold_now |-> !setup_writes_held);
  p4_chan_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) hold_now |-> !chan_write[hold_chan]);
  p4_chan_request :
  assert property (@(posedge clk) disable iff (!rst_n) hold_now |-> chan_request_exclusive);
  p4_rate_writes :
  assert property (@(posedge clk) disable iff (!rst_n) |chan_write |-> rate_writes_own);

  // The contents seen by the core, which the proofs take from the set-up's and buffers' ports
  p4_table_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_holds && !(out_valid && out_ready) |=> !core_holds || $stable(
      tables[core_set]
  ));
  p4_chan_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_holds && !(out_valid && out_ready) |=> !core_holds || $stable(
      chan_llr_a
  ));
`endif

  // Events the proofs must reach
  logic [1:0] responses;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responses <= '0;
    end else begin
      if (rsp_send && responses != 2'd3) begin
        responses <= responses + 1'b1;
      end
    end
  end

  c_response :
  cover property (@(posedge clk) rst_n && rsp_send);
  c_error_response :
  cover property (@(posedge clk) rst_n && rsp_send && rsp.status == StatusReqError);
  c_llr_error_response :
  cover property (@(posedge clk) rst_n && rsp_send && rsp.status == StatusLlrError);
  c_decoded_response :
  cover property (@(posedge clk) rst_n && rsp_send && rsp.sizes_decoded != '0);
  c_second_response :
  cover property (@(posedge clk) rst_n && rsp_send && responses == 2'd1);
  c_rate_while_write :
  cover property (@(posedge clk) rst_n && rate_active && jb_write[!rate_buffer]);
  c_setup_while_held :
  cover property (@(posedge clk) rst_n && hold_now && u_search.u_setup.busy);
  c_chan_write_while_held :
  cover property (@(posedge clk) rst_n && hold_now && |chan_write);
  c_rate_while_held :
  cover property (@(posedge clk) rst_n && hold_now && rate_chan_active);
  c_chan_write :
  cover property (@(posedge clk) rst_n && |chan_write);

endmodule
