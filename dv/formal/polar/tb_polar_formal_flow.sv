// Random-stimulus run of the order and ownership properties with the real units
`timescale 1ns / 1ps

module tb_polar_formal_flow;
  import cal_polar_formal_pkg::*;

  int unsigned                                                        cycles = 20000;
  // Every response comes within this many cycles of the last one unless something hangs
  int unsigned                                                        watchdog = 3000;

  logic                                                               clk = 1'b0;
  logic                                                               rst_n = 1'b0;

  logic                                                               req_valid;
  logic                                                               req_ready;
  req_t                                                               req;
  logic                                                               llr_tvalid;
  logic                                                               llr_tready;
  logic        [                                                63:0] llr_tdata;
  logic        [                                                 7:0] llr_tkeep;
  logic                                                               llr_tlast;
  logic        [                                                15:0] llr_tuser;
  logic                                                               rsp_valid;
  logic                                                               rsp_ready;
  rsp_t                                                               rsp;
  logic                                                               core_take;
  logic                                                               core_finish;
  decode_rsp_t                                                        core_outcome;
  logic        [cal_polar_pkg::MaxLogN-$clog2(FlowCfg.PePerPath)-1:0] core_row;
  logic                                                               watch;

  always #1 clk = !clk;

  cal_polar_formal_flow u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req         (req),
      .llr_tvalid  (llr_tvalid),
      .llr_tready  (llr_tready),
      .llr_tdata   (llr_tdata),
      .llr_tkeep   (llr_tkeep),
      .llr_tlast   (llr_tlast),
      .llr_tuser   (llr_tuser),
      .rsp_valid   (rsp_valid),
      .rsp_ready   (rsp_ready),
      .rsp         (rsp),
      .core_take   (core_take),
      .core_finish (core_finish),
      .core_outcome(core_outcome),
      .core_row    (core_row),
      .watch       (watch)
  );

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Requests: mostly AL 1 and 2 to keep packets short, some errors
  typedef struct {
    logic [15:0] id;
    int unsigned al_log2;
    bit          request_error;
  } sent_t;

  sent_t       waiting        [$];
  int unsigned next_id;
  bit          sending = 1'b1;

  function automatic req_t draw_request(output bit request_error);
    req_t request;
    request = '0;
    request.job_id = 16'(next_id);
    request.al_log2 = 3'(chance(70) ? $urandom_range(1) : $urandom_range(4));
    request.num_sizes = 3'($urandom_range(FlowCfg.Sizes, 1));
    for (int size = 0; size < FlowCfg.Sizes; size++) begin
      request.size_a[size] = 8'(chance(70) ? $urandom_range(84, 12) : $urandom_range(140, 12));
      request.rnti_mask[size] = 2'($urandom_range(3, 1));
    end
    request.rnti = {$urandom(), $urandom()};
    request.metric_limit = chance(50) ? '0 : 11'($urandom());
    request_error = 1'b0;
    if (chance(15)) begin
      request_error = 1'b1;
      if (chance(50)) begin
        request.al_log2 = 3'($urandom_range(7, 5));
      end else begin
        request.size_a[0] = 8'($urandom_range(11));
      end
    end
    return request;
  endfunction

  // Handshakes sampled half way between the falling edge that drives and the rising edge that
  // takes them, when the inputs have settled and the flops have not moved yet
  logic req_fire;
  logic llr_fire;

  always @(negedge clk) begin
    #0.5;
    req_fire = req_valid && req_ready;
    llr_fire = llr_tvalid && llr_tready;
  end

  initial begin
    req_valid = 1'b0;
    req = '0;
    next_id = 100;
    @(posedge rst_n);
    while (sending) begin
      @(negedge clk);
      if (req_fire) begin
        req_valid = 1'b0;
      end
      if (!req_valid && chance(30)) begin
        bit request_error;
        req = draw_request(request_error);
        req_valid = 1'b1;
        waiting.push_back('{id: req.job_id, al_log2: req.al_log2, request_error: request_error});
        next_id++;
      end
    end
    while (req_valid) begin
      @(negedge clk);
      if (req_fire) begin
        req_valid = 1'b0;
      end
    end
  end

  // Packets follow their requests with gaps. Some are one beat short or long (LLR errors), and
  // some are preceded by a stray packet of another id, which the intake discards.
  task automatic send_packet(logic [15:0] id, int unsigned beats, logic [7:0] last_keep);
    for (int beat = 0; beat < beats; beat++) begin
      while (chance(
          10
      )) begin
        llr_tvalid = 1'b0;
        @(negedge clk);
      end
      llr_tvalid = 1'b1;
      llr_tdata  = {$urandom(), $urandom()};
      llr_tuser  = id;
      llr_tlast  = beat == beats - 1;
      llr_tkeep  = llr_tlast ? last_keep : 8'hFF;
      @(negedge clk);
      while (!llr_fire) begin
        @(negedge clk);
      end
    end
    llr_tvalid = 1'b0;
  endtask

  initial begin
    llr_tvalid = 1'b0;
    llr_tdata  = '0;
    llr_tkeep  = '0;
    llr_tlast  = 1'b0;
    llr_tuser  = '0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (waiting.size() != 0) begin
        sent_t       job;
        int unsigned beats;
        job = waiting.pop_front();
        if (chance(5)) begin
          send_packet(job.id ^ 16'h8000, $urandom_range(3, 1), 8'hFF);
        end
        beats = (108 * (1 << (job.al_log2 > 4 ? 0 : job.al_log2)) + 7) / 8;
        if (!job.request_error && chance(8)) begin
          beats = chance(50) ? beats - 1 : beats + 1;
        end
        send_packet(job.id, beats, job.al_log2 == 0 ? 8'h0F : 8'hFF);
      end
    end
  end

  // Core model choices and response backpressure
  always @(negedge clk) begin
    core_take = chance(40);
    core_finish = chance(chance(50) ? 5 : 50);
    core_outcome = '0;
    core_outcome.end_kind = cal_polar_pkg::decode_end_e'($urandom_range(2));
    core_outcome.rnti_index = 1'($urandom_range(1));
    core_outcome.metric = 11'($urandom());
    core_outcome.payload = {5{$urandom()}};
    core_row = $bits(core_row)'($urandom());
    rsp_ready = chance(chance(10) ? 10 : 70);
    watch = chance(20);
  end

  // Events the run must reach
  int unsigned responses = 0;
  int unsigned decoded = 0;
  int unsigned request_errors = 0;
  int unsigned llr_errors = 0;
  int unsigned setup_held = 0;
  int unsigned chan_write_held = 0;
  int unsigned rate_while_write = 0;
  int unsigned quiet = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (rsp_valid && rsp_ready) begin
        responses <= responses + 1;
        decoded <= decoded + 32'(rsp.sizes_decoded != '0);
        request_errors <= request_errors + 32'(rsp.status == cal_polar_pkg::StatusReqError);
        llr_errors <= llr_errors + 32'(rsp.status == cal_polar_pkg::StatusLlrError);
      end
      setup_held <= setup_held + 32'(u_harness.hold_now && u_harness.u_search.u_setup.busy);
      chan_write_held <= chan_write_held + 32'(u_harness.hold_now && |u_harness.chan_write);
      rate_while_write <= rate_while_write
          + 32'(u_harness.rate_active && u_harness.jb_write[!u_harness.rate_buffer]);
      quiet <= rsp_valid && rsp_ready || u_harness.id_queue.size() == 0 ? 0 : quiet + 1;
      if (quiet > watchdog) begin
        $fatal(1, "no response in %0d cycles with %0d owed", watchdog, u_harness.id_queue.size());
      end
    end
  end

  initial begin
    void'($value$plusargs("CYCLES=%d", cycles));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);

    // Drain: every accepted request must get its response
    sending = 1'b0;
    wait (waiting.size() == 0 && !req_valid && u_harness.id_queue.size() == 0);
    repeat (10) @(posedge clk);
    $display("responses %0d, decoded %0d, request errors %0d, LLR errors %0d", responses, decoded,
             request_errors, llr_errors);
    $display(
        "set-up while held %0d, channel writes while held %0d, rate recovery beside a write %0d",
        setup_held, chan_write_held, rate_while_write);
    if (responses < 50 || decoded == 0 || request_errors == 0 || llr_errors == 0
        || setup_held == 0 || chan_write_held == 0 || rate_while_write == 0
        || u_harness.id_queue.size() != 0) begin
      $error("the run did not reach every case");
      $display("0 passed, 1 failed");
    end else begin
      $display("1 passed, 0 failed");
    end
    $finish;
  end

endmodule
