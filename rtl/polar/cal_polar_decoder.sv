// CRC-aided list polar decoder with DCI-size blind search
//
// The intake, the search with rate recovery, and the core each run behind their own clock gate,
// while the response entries and the registers run on the free clock. Every valid and ready that
// leaves a gated unit is masked with that unit's enable, so no handshake completes on a side whose
// clock is stopped.
`include "cal_polar_typedef.svh"

module cal_polar_decoder #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter type req_t = cal_polar_pkg::req_t,
    parameter type rsp_t = cal_polar_pkg::rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic test_mode,

    // APB4 completer
    input  logic [cal_polar_pkg::ApbAddrW-1:0] paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [                       31:0] pwdata,
    input  logic [                        3:0] pstrb,
    input  logic [                        2:0] pprot,
    output logic [                       31:0] prdata,
    output logic                               pready,
    output logic                               pslverr,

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

    // Responses
    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp,

    output logic                                    irq,
    output logic [cal_polar_pkg::NumGatedUnits-1:0] unit_clk_en
);

  import cal_polar_pkg::*;

  `CAL_POLAR_TYPEDEF_INTERNAL(Cfg, MaxLogN)

  localparam int unsigned SizeIndexW = `CAL_POLAR_INDEX_W(Cfg.Sizes);
  localparam int unsigned BufferWidth = LlrsPerBeat * Cfg.LlrBits;
  localparam int unsigned RowW = MaxLogN - $clog2(Cfg.PePerPath);

  // Configurations that the units around the core are built for. Sizes is a power of two so that
  // the index of a size in use never reads past its array, and BUILD holds the counts. The core refuses the sizes and
  // widths that it cannot hold itself.
  if (Cfg.LlrBits != 8 || Cfg.ChanBits < 2 || Cfg.ChanBits > Cfg.LlrBits
      || !(Cfg.Sizes inside {1, 2, 4}) || Cfg.Rntis > 15 || Cfg.IntBits > 15
      || !(Cfg.ListSize inside {2, 4, 8}) || !(Cfg.PePerPath inside {4, 8, 16})
      || Cfg.LimitBits < 1) begin : g_config_error
    $error("cal_polar_decoder: configuration out of range");
  end

  // Port records against those that CAL_POLAR_TYPEDEF_PORTS builds from Cfg: the records and
  // their fields whose widths follow Cfg
  typedef req_t port_req_t;
  typedef rsp_t port_rsp_t;

  if (1) begin : g_ports
    `CAL_POLAR_TYPEDEF_PORTS(Cfg)

    localparam req_t CfgReq = '0;
    localparam rsp_t CfgRsp = '0;
    localparam logic [10:0][15:0] PortW = {
      16'($bits(port_req_t)),
      16'($bits(req.size_a)),
      16'($bits(req.rnti_mask)),
      16'($bits(req.rnti)),
      16'($bits(req.metric_limit)),
      16'($bits(port_rsp_t)),
      16'($bits(rsp.size_index)),
      16'($bits(rsp.rnti_index)),
      16'($bits(rsp.metric)),
      16'($bits(rsp.sizes_skipped)),
      16'($bits(rsp.sizes_decoded))
    };
    localparam logic [10:0][15:0] CfgW = {
      16'($bits(req_t)),
      16'($bits(CfgReq.size_a)),
      16'($bits(CfgReq.rnti_mask)),
      16'($bits(CfgReq.rnti)),
      16'($bits(CfgReq.metric_limit)),
      16'($bits(rsp_t)),
      16'($bits(CfgRsp.size_index)),
      16'($bits(CfgRsp.rnti_index)),
      16'($bits(CfgRsp.metric)),
      16'($bits(CfgRsp.sizes_skipped)),
      16'($bits(CfgRsp.sizes_decoded))
    };

    if (PortW != CfgW) begin : g_port_error
      $error("cal_polar_decoder: req_t or rsp_t differs from CAL_POLAR_TYPEDEF_PORTS(Cfg)");
    end
  end

  // Reset and clocks
  logic                     rst_n_sync;
  logic                     out_of_reset;
  logic [NumGatedUnits-1:0] power_enable;
  logic [NumGatedUnits-1:0] gated_clk;

  cal_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .test_mode (test_mode),
      .rst_n_sync(rst_n_sync)
  );

  // No port takes or offers a transfer while the pin or its synchronized copy holds reset
  assign out_of_reset = rst_n && rst_n_sync;

  for (genvar unit = 0; unit < NumGatedUnits; unit++) begin : g_gate
    cal_clock_gate u_gate (
        .clk        (clk),
        .enable     (power_enable[unit]),
        .test_enable(test_mode),
        .gated_clk  (gated_clk[unit])
    );
  end

  assign unit_clk_en = power_enable | {NumGatedUnits{test_mode}};

  // Intake outputs
  logic                                              intake_req_ready;
  logic                                              intake_llr_tready;
  logic                                              job_valid;
  req_t                                              job_req;
  status_e                                           job_status;
  logic                                              job_buffer;
  logic        [  BufferWidth-1:0]                   jb_rdata;
  logic                                              intake_ev_job;
  logic                                              intake_ev_req_error;
  logic                                              intake_ev_llr_error;
  logic                                              intake_ev_id_discard;
  logic                                              intake_idle;

  // Search and rate recovery outputs
  logic                                              job_ready;
  logic                                              release_valid;
  logic                                              release_buffer;
  logic                                              rate_valid;
  logic                                              rate_ready;
  rate_req_t                                         rate_req;
  logic                                              rate_done;
  logic                                              dec_valid;
  decode_req_t                                       dec_req;
  code_table_t [ NumTableSets-1:0]                   tables;
  logic                                              out_ready;
  logic                                              alloc_valid;
  logic                                              fill_valid;
  logic                                              fill_entry;
  rsp_t                                              fill_rsp;
  logic                                              search_ev_decode;
  logic                                              search_ev_found;
  logic                                              search_ev_crc_stop;
  logic                                              search_ev_metric_stop;
  logic        [     SizeIndexW:0]                   search_ev_sizes_skipped;
  logic                                              search_idle;
  logic                                              jb_read;
  logic                                              jb_buffer;
  logic        [        BeatW-1:0]                   jb_addr;
  logic        [Cfg.PePerPath-1:0][Cfg.ChanBits-1:0] chan_llr_a;
  logic        [Cfg.PePerPath-1:0][Cfg.ChanBits-1:0] chan_llr_b;
  logic                                              rate_idle;

  // Core outputs
  logic                                              dec_ready;
  logic                                              chan_buffer;
  logic        [         RowW-1:0]                   chan_row_a;
  logic        [         RowW-1:0]                   chan_row_b;
  logic                                              out_valid;
  decode_rsp_t                                       out_rsp;
  logic                                              core_idle;

  // Output entry outputs
  logic                                              alloc_ready;
  logic                                              alloc_entry;
  logic                                              entries_rsp_valid;
  logic                                              output_idle;

  // Clock enables. A unit is clocked while it has work or an input for it is valid. The terms
  // use the raw outputs of the other gated units: a stopped unit is idle and offers nothing, and
  // masked terms would close a loop through the enables.
  logic                                              intake_busy;
  logic                                              intake_enable;
  logic                                              search_enable;
  logic                                              core_enable;
  logic                                              in_reset;

  assign intake_busy = !intake_idle;
  assign intake_enable = intake_busy || req_valid || llr_tvalid || jb_read || release_valid;
  assign search_enable = !search_idle || !rate_idle || job_valid || out_valid;
  assign core_enable = !core_idle || dec_valid;

  // Every unit is also clocked while the synchronized reset is low. The flops are reset
  // asynchronously, but a simulation that starts from random state sees no falling edge on a reset
  // that starts low, and then only a clock edge applies the reset.
  assign in_reset = !rst_n_sync;

  always_comb begin
    power_enable = '0;
    power_enable[UnitIntake] = intake_enable || in_reset;
    power_enable[UnitSearch] = search_enable || in_reset;
    power_enable[UnitCore] = core_enable || in_reset;
  end

  // Handshakes between domains, each masked with the enable of the unit it leaves. A job and the
  // registered intake events imply a busy intake, so they are masked with that flop term alone,
  // which keeps the request and LLR ports off the paths into the search and into every counter
  // but JOBS, which counts the request handshake itself.
  logic job_valid_masked;
  logic job_ready_masked;
  logic release_valid_masked;
  logic jb_read_masked;
  logic dec_valid_masked;
  logic dec_ready_masked;
  logic out_valid_masked;
  logic out_ready_masked;
  logic alloc_valid_masked;
  logic fill_valid_masked;

  assign job_valid_masked = job_valid && intake_busy;
  assign job_ready_masked = job_ready && search_enable;
  assign release_valid_masked = release_valid && search_enable;
  assign jb_read_masked = jb_read && search_enable;
  assign dec_valid_masked = dec_valid && search_enable;
  assign dec_ready_masked = dec_ready && core_enable;
  assign out_valid_masked = out_valid && core_enable;
  assign out_ready_masked = out_ready && search_enable;
  assign alloc_valid_masked = alloc_valid && search_enable;
  assign fill_valid_masked = fill_valid && search_enable;

  assign req_ready = intake_req_ready && intake_enable && out_of_reset;
  assign llr_tready = intake_llr_tready && intake_enable && out_of_reset;
  assign rsp_valid = entries_rsp_valid && out_of_reset;

  // Intake
  cal_polar_intake #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_intake (
      .clk           (gated_clk[UnitIntake]),
      .rst_n         (rst_n_sync),
      .req_valid     (req_valid),
      .req_ready     (intake_req_ready),
      .req           (req),
      .llr_tvalid    (llr_tvalid),
      .llr_tready    (intake_llr_tready),
      .llr_tdata     (llr_tdata),
      .llr_tkeep     (llr_tkeep),
      .llr_tlast     (llr_tlast),
      .llr_tuser     (llr_tuser),
      .job_valid     (job_valid),
      .job_ready     (job_ready_masked),
      .job_req       (job_req),
      .job_status    (job_status),
      .job_buffer    (job_buffer),
      .release_valid (release_valid_masked),
      .release_buffer(release_buffer),
      .jb_read       (jb_read_masked),
      .jb_buffer     (jb_buffer),
      .jb_addr       (jb_addr),
      .jb_rdata      (jb_rdata),
      .ev_job        (intake_ev_job),
      .ev_req_error  (intake_ev_req_error),
      .ev_llr_error  (intake_ev_llr_error),
      .ev_id_discard (intake_ev_id_discard),
      .idle          (intake_idle)
  );

  // Search and code set-up
  cal_polar_search #(
      .Cfg         (Cfg),
      .req_t       (req_t),
      .rsp_t       (rsp_t),
      .decode_req_t(decode_req_t),
      .decode_rsp_t(decode_rsp_t),
      .code_table_t(code_table_t)
  ) u_search (
      .clk             (gated_clk[UnitSearch]),
      .rst_n           (rst_n_sync),
      .job_valid       (job_valid_masked),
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
      .dec_ready       (dec_ready_masked),
      .dec_req         (dec_req),
      .tables          (tables),
      .out_valid       (out_valid_masked),
      .out_ready       (out_ready),
      .out_rsp         (out_rsp),
      .alloc_valid     (alloc_valid),
      .alloc_ready     (alloc_ready),
      .alloc_entry     (alloc_entry),
      .fill_valid      (fill_valid),
      .fill_entry      (fill_entry),
      .fill_rsp        (fill_rsp),
      .ev_decode       (search_ev_decode),
      .ev_found        (search_ev_found),
      .ev_crc_stop     (search_ev_crc_stop),
      .ev_metric_stop  (search_ev_metric_stop),
      .ev_sizes_skipped(search_ev_sizes_skipped),
      .idle            (search_idle)
  );

  // Rate recovery, clocked with the search
  cal_polar_rate #(
      .Cfg(Cfg)
  ) u_rate (
      .clk        (gated_clk[UnitSearch]),
      .rst_n      (rst_n_sync),
      .rate_valid (rate_valid),
      .rate_ready (rate_ready),
      .rate_req   (rate_req),
      .rate_done  (rate_done),
      .jb_read    (jb_read),
      .jb_buffer  (jb_buffer),
      .jb_addr    (jb_addr),
      .jb_rdata   (jb_rdata),
      .chan_buffer(chan_buffer),
      .chan_row_a (chan_row_a),
      .chan_row_b (chan_row_b),
      .chan_llr_a (chan_llr_a),
      .chan_llr_b (chan_llr_b),
      .idle       (rate_idle)
  );

  // List decoder core
  cal_polar_core #(
      .Cfg         (Cfg),
      .LogMaxN     (MaxLogN),
      .decode_req_t(decode_req_t),
      .decode_rsp_t(decode_rsp_t),
      .code_table_t(code_table_t)
  ) u_core (
      .clk        (gated_clk[UnitCore]),
      .rst_n      (rst_n_sync),
      .dec_valid  (dec_valid_masked),
      .dec_ready  (dec_ready),
      .dec_req    (dec_req),
      .tables     (tables),
      .chan_buffer(chan_buffer),
      .chan_row_a (chan_row_a),
      .chan_row_b (chan_row_b),
      .chan_llr_a (chan_llr_a),
      .chan_llr_b (chan_llr_b),
      .out_valid  (out_valid),
      .out_ready  (out_ready_masked),
      .out_rsp    (out_rsp),
      .idle       (core_idle)
  );

  // Response entries, on the free clock
  cal_polar_output #(
      .rsp_t(rsp_t)
  ) u_output (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .alloc_valid(alloc_valid_masked),
      .alloc_ready(alloc_ready),
      .alloc_entry(alloc_entry),
      .fill_valid (fill_valid_masked),
      .fill_entry (fill_entry),
      .fill_rsp   (fill_rsp),
      .rsp_valid  (entries_rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp        (rsp),
      .idle       (output_idle)
  );

  // Events, each pulse masked with the enable of the unit it comes from
  events_t events;

  always_comb begin
    events = '0;
    events.job = intake_ev_job && intake_enable;
    events.req_error = intake_ev_req_error && intake_busy;
    events.llr_error = intake_ev_llr_error && intake_busy;
    events.id_discard = intake_ev_id_discard && intake_busy;
    events.decode = search_ev_decode && search_enable;
    events.found = search_ev_found && search_enable;
    events.crc_stop = search_ev_crc_stop && search_enable;
    events.metric_stop = search_ev_metric_stop && search_enable;
    events.sizes_skipped = search_enable ? search_ev_sizes_skipped : '0;
  end

  // Registers, on the free clock
  logic regs_pready;
  logic status_idle;

  assign status_idle = intake_idle && search_idle && rate_idle && core_idle && output_idle;

  cal_polar_regs #(
      .Cfg     (Cfg),
      .events_t(events_t)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (regs_pready),
      .pslverr           (pslverr),
      .events            (events),
      .status_idle       (status_idle),
      .status_core_busy  (!core_idle),
      .status_rsp_pending(rsp_valid),
      .irq               (irq)
  );

  assign pready = regs_pready && out_of_reset;

`ifndef SYNTHESIS
  // Port handshakes
  assert property (@(posedge clk) disable iff (!rst_n_sync) rsp_valid && !rsp_ready |=> rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n_sync) rsp_valid && !rsp_ready |=> $stable(
      rsp
  ));

  // Nothing crosses a domain from or into a stopped unit
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   job_valid_masked && job_ready_masked |-> intake_enable && search_enable);
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   dec_valid_masked && dec_ready_masked |-> search_enable && core_enable);
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   out_valid_masked && out_ready_masked |-> search_enable && core_enable);
  assert property (@(posedge clk) disable iff (!rst_n_sync) jb_read_masked |-> intake_enable);
  assert property (@(posedge clk) disable iff (!rst_n_sync) release_valid_masked |-> intake_enable);

  // A stopped unit is idle and offers nothing
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   !intake_enable |-> !job_valid && intake_idle);
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   !search_enable |-> !dec_valid && !jb_read && !release_valid && !alloc_valid
                   && !fill_valid);
  assert property (@(posedge clk) disable iff (!rst_n_sync) !core_enable |-> !out_valid);
  assert property (@(posedge clk) disable iff (!rst_n_sync)
                   job_valid || intake_ev_req_error || intake_ev_llr_error || intake_ev_id_discard
                   |-> intake_busy);

  // Nothing is taken or offered in reset
  assert property (@(posedge clk) !out_of_reset |-> !req_ready && !llr_tready && !rsp_valid
                   && !pready);
  assert property (@(posedge clk) disable iff (!rst_n_sync) !$isunknown(
      {req_ready, llr_tready, rsp_valid, pready, irq, unit_clk_en}
  ));
`endif

endmodule
