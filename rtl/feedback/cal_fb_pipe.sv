// Result and tick pipeline of the feedback unit
//
// Results are taken one a cycle and delayed by one cycle, so that each travels beside the tick
// event of its own port cycle. Both then run down one fixed pipeline through the id check at the
// emitter. At stage p5 the tick and the result come out decoded to their cells, and the feedback
// unit applies the tick before the result.
module cal_fb_pipe #(
    parameter int unsigned NumCells = 8
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           init_done,
    input  logic                                           res_tvalid,
    output logic                                           res_tready,
    input  logic                  [                  63:0] res_tdata,
    input  logic                  [   cal_pkg::EpochW-1:0] epoch,
    input  cal_pkg::cell_cfg_t    [ cal_pkg::MaxCells-1:0] cell_cfg,
    input  cal_pkg::cell_cfg_t    [ cal_pkg::MaxCells-1:0] pending_cfg,
    input  logic                                           tick,
    input  logic                  [    cal_pkg::CellW-1:0] tick_cell,
    input  logic                  [cal_pkg::QueueIdxW-1:0] tick_index,
    input  logic                                           tick_commit,
    input  logic                                           commit_refused_valid,
    input  logic                  [    cal_pkg::CellW-1:0] commit_refused_cell,
    input  logic                                           commit_refused_at_swap,
    output logic                                           ret_valid,
    output cal_pkg::id_ret_t                               ret,
    input  logic                                           ret_rsp_valid,
    input  logic                                           ret_rsp_outstanding,
    output logic                                           stale_p2,
    output logic                                           tick_p5,
    output logic                  [          NumCells-1:0] tick_hit_p5,
    output logic                  [cal_pkg::QueueIdxW-1:0] tick_index_p5,
    output cal_pkg::fb_settings_t                          tick_settings_p5,
    output logic                  [          NumCells-1:0] found_hit_p5,
    output cal_pkg::indication_e                           indication_p5,
    output logic                                           bad_p5,
    output logic                                           idle
);

  import cal_pkg::*;
  import cal_fb_pkg::cell_onehot;

  typedef struct packed {
    logic [CellW-1:0] cell_index;
    logic             found;
    indication_e      indication;
  } res_info_t;

  typedef struct packed {
    job_id_t   id;
    res_info_t info;
  } res_head_t;

  // Result intake
  result_t res_in;
  logic    res_take;

  assign res_in     = result_t'(res_tdata);
  assign res_tready = init_done;
  assign res_take   = res_tvalid && res_tready;

  // Stage p1: the result waits one cycle for the tick event of its port cycle
  logic      res_valid_p1;
  res_head_t res_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_p1 <= 1'b0;
    end else begin
      res_valid_p1 <= res_take;
    end
  end

  always_ff @(posedge clk) begin
    if (res_take) begin
      res_p1.id              <= res_in.id;
      res_p1.info.cell_index <= res_in.cell_index;
      res_p1.info.found      <= res_in.found;
      res_p1.info.indication <= res_in.indication;
    end
  end

  // Settings of an accepted tick
  //
  // A tick that finds a commit pending carries it, and we copy the pending settings it saw (the
  // store keeps the shadow still while a commit is pending). The next tick of the cell takes the
  // copy if a commit is still pending at its acceptance, and the live settings otherwise. That
  // pending commit may already be a newer one, which is why the copy is taken at the carrying tick.
  // A refusal at the swap ends the carry, and wins over a carry of the same cycle, because the tick
  // of that cycle was accepted before the refusal.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fb_settings_t settings_of(cell_cfg_t source);
    fb_settings_t settings;
    settings.switch_delay   = source.switch_delay;
    settings.skip_delay     = source.skip_delay;
    settings.fallback_delay = source.fallback_delay;
    settings.fallback_timer = source.fallback_timer;
    settings.timer_nonzero  = (source.fallback_timer != '0);
    settings.timer_one      = (source.fallback_timer == TimerW'(1));
    settings.skip_duration  = source.skip_duration;
    return settings;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic         [NumCells-1:0] carried;
  fb_settings_t [NumCells-1:0] carry_settings;
  logic         [NumCells-1:0] tick_hit;
  logic                        take_carried;
  fb_settings_t                carried_settings;
  fb_settings_t                tick_settings;
  fb_settings_t                tick_settings_p2;
  fb_settings_t                tick_settings_p3;
  fb_settings_t                tick_settings_p4;

  assign tick_hit = NumCells'(cell_onehot(tick, tick_cell));
  assign take_carried = tick_commit && (|(carried & tick_hit));

  always_comb begin
    carried_settings = '0;
    for (int c = 0; c < NumCells; c++) begin
      if (tick_hit[c]) begin
        carried_settings = carried_settings | carry_settings[c];
      end
    end
  end

  assign tick_settings = take_carried ? carried_settings : settings_of(cell_cfg[tick_cell]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carried <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (commit_refused_valid && commit_refused_at_swap
            && commit_refused_cell == CellW'(c)) begin
          carried[c] <= 1'b0;
        end else if (tick_hit[c]) begin
          carried[c] <= tick_commit;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      if (tick_hit[c] && tick_commit) begin
        carry_settings[c] <= settings_of(pending_cfg[c]);
      end
    end
  end

  // Stages p2 to p4: epoch check, id check at the emitter
  logic                      tick_p2;
  logic                      tick_p3;
  logic                      tick_p4;
  logic      [    CellW-1:0] tick_cell_p2;
  logic      [    CellW-1:0] tick_cell_p3;
  logic      [    CellW-1:0] tick_cell_p4;
  logic      [QueueIdxW-1:0] tick_index_p2;
  logic      [QueueIdxW-1:0] tick_index_p3;
  logic      [QueueIdxW-1:0] tick_index_p4;
  logic                      check_p2;
  logic                      check_p3;
  logic                      check_p4;
  res_info_t                 info_p2;
  res_info_t                 info_p3;
  res_info_t                 info_p4;
  id_ret_t                   ret_p2;
  logic                      epoch_match;

  assign epoch_match = (res_p1.id.epoch == epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_p2  <= 1'b0;
      tick_p3  <= 1'b0;
      tick_p4  <= 1'b0;
      check_p2 <= 1'b0;
      check_p3 <= 1'b0;
      check_p4 <= 1'b0;
      stale_p2 <= 1'b0;
    end else begin
      tick_p2  <= tick;
      tick_p3  <= tick_p2;
      tick_p4  <= tick_p3;
      check_p2 <= res_valid_p1 && epoch_match;
      check_p3 <= check_p2;
      check_p4 <= check_p3;
      stale_p2 <= res_valid_p1 && !epoch_match;
    end
  end

  always_ff @(posedge clk) begin
    if (tick) begin
      tick_cell_p2     <= tick_cell;
      tick_index_p2    <= tick_index;
      tick_settings_p2 <= tick_settings;
    end
    if (tick_p2) begin
      tick_cell_p3     <= tick_cell_p2;
      tick_index_p3    <= tick_index_p2;
      tick_settings_p3 <= tick_settings_p2;
    end
    if (tick_p3) begin
      tick_cell_p4     <= tick_cell_p3;
      tick_index_p4    <= tick_index_p3;
      tick_settings_p4 <= tick_settings_p3;
    end
    if (res_valid_p1 && epoch_match) begin
      info_p2      <= res_p1.info;
      ret_p2.lane  <= res_p1.id.lane;
      ret_p2.index <= res_p1.id.index;
    end
    if (check_p2) begin
      info_p3 <= info_p2;
    end
    if (check_p3) begin
      info_p4 <= info_p3;
    end
  end

  assign ret_valid = check_p2;
  assign ret       = ret_p2;

  // Stage p5: verdict and cell decode
  logic [NumCells-1:0] res_cell_p4;
  logic                res_good_p4;

  assign res_cell_p4 = NumCells'(cell_onehot(1'b1, info_p4.cell_index));
  assign res_good_p4 = ret_rsp_valid && ret_rsp_outstanding && (|res_cell_p4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_p5      <= 1'b0;
      tick_hit_p5  <= '0;
      found_hit_p5 <= '0;
      bad_p5       <= 1'b0;
    end else begin
      tick_p5      <= tick_p4;
      tick_hit_p5  <= NumCells'(cell_onehot(tick_p4, tick_cell_p4));
      found_hit_p5 <= res_cell_p4 & {NumCells{check_p4 && res_good_p4 && info_p4.found}};
      bad_p5       <= check_p4 && !res_good_p4;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_p4) begin
      tick_index_p5    <= tick_index_p4;
      tick_settings_p5 <= tick_settings_p4;
    end
    if (check_p4) begin
      indication_p5 <= info_p4.indication;
    end
  end

  assign idle = !res_take && !res_valid_p1 && !tick_p2 && !tick_p3 && !tick_p4 && !tick_p5
      && !check_p2 && !check_p3 && !check_p4 && !stale_p2 && !(|found_hit_p5) && !bad_p5;

  // Inputs that carry nothing for the pipeline
  logic unused_inputs;

  assign unused_inputs = ^{res_in.reserved, cell_cfg, pending_cfg};

`ifndef SYNTHESIS
  // Checkers sample rst_n in delayed terms, which are not flops of the design
  /* verilator lint_off SYNCASYNCNET */

  // Id check answers exactly two cycles after the request
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> ##IdCheckLatency ret_rsp_valid);
  // The emitter counts on this delay to leave out jobs handed to a lane after the result arrived
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> $past(
      res_take, ResultCheckDelay
  ));
  assert property (@(posedge clk) disable iff (!rst_n) ret_rsp_valid |-> $past(
      ret_valid, IdCheckLatency
  ));

  // No result before the store has cleared its tables
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !res_tready);

  // Result stream: valid holds with stable data until taken
  assert property (@(posedge clk) disable iff (!rst_n) res_tvalid && !res_tready |=> res_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n) res_tvalid && !res_tready |=> $stable(
      res_tdata
  ));

  // Ticks and results only name cells of the build, and at most one cell acts at a time
  logic [NumCells-1:0] tick_cell_known_p4;

  assign tick_cell_known_p4 = NumCells'(cell_onehot(1'b1, tick_cell_p4));

  assert property (@(posedge clk) disable iff (!rst_n) tick_p4 |-> |tick_cell_known_p4);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tick_hit_p5));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(found_hit_p5));
  assert property (@(posedge clk) disable iff (!rst_n) !((|found_hit_p5) && bad_p5));

  cov_stale_result: cover property (@(posedge clk) disable iff (!rst_n) stale_p2);
  cov_bad_result: cover property (@(posedge clk) disable iff (!rst_n) bad_p5);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
