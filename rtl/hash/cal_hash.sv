// Hash engine: Y per CORESET and one candidate start CCE a cycle
//
// The Y unit computes Y for each request of the calendar and keeps Y mod floor(N/L) of the five
// levels for its tag and CORESET. Descriptors queue two deep, and each one waits at the head until
// those remainders are valid. The set-up pipeline works out the constants of all five levels for
// one descriptor a cycle, and the stream then sends its candidates in level and m order, followed
// by a set-end marker when the descriptor ends a set.
module cal_hash #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship,
    parameter type desc_t = cal_pkg::desc_t,
    parameter type cand_t = cal_pkg::cand_t
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0] cell_cfg,
    input  cal_pkg::n_cce_t    [cal_pkg::MaxCells-1:0] coreset_n_cce,
    input  logic                                       y_valid,
    output logic                                       y_ready,
    input  cal_pkg::y_req_t                            y_req,
    input  logic                                       desc_valid,
    output logic                                       desc_ready,
    input  desc_t                                      desc,
    output logic                                       cand_valid,
    input  logic                                       cand_ready,
    output cand_t                                      cand,
    output logic                                       level_empty_valid,
    output logic               [   cal_pkg::CellW-1:0] level_empty_cell,
    output logic                                       y_idle,
    output logic                                       idle
);

  import cal_pkg::*;
  import cal_hash_pkg::*;

  localparam int unsigned DescDepth = 2;

  // Readies stay low in reset and for one cycle after it
  logic running_q;
  logic y_valid_taken;
  logic y_ready_unit;
  logic desc_valid_taken;
  logic desc_ready_fifo;
  logic desc_taken;
  logic desc_has_items;
  logic port_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign y_valid_taken = y_valid && running_q;
  assign y_ready = y_ready_unit && running_q;
  assign desc_valid_taken = desc_valid && running_q;
  assign desc_ready = port_free && running_q;
  assign desc_taken = desc_valid_taken && port_free;

  // Y unit
  y_mod_table_t y_mod;
  y_flags_t     y_value_valid;
  y_n_cce_t     y_n_cce;

  cal_y_unit #(
      .Cfg(Cfg)
  ) u_y_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .cell_cfg     (cell_cfg),
      .coreset_n_cce(coreset_n_cce),
      .y_valid      (y_valid_taken),
      .y_ready      (y_ready_unit),
      .y_req        (y_req),
      .y_mod        (y_mod),
      .y_value_valid(y_value_valid),
      .y_n_cce      (y_n_cce),
      .y_idle       (y_idle)
  );

  // Port register. A descriptor without candidates or set-end marker is dropped here, so it
  // costs the stream no cycle, and its shape check ends in a flop instead of the queue's push.
  logic  port_valid_q;
  logic  port_items_q;
  desc_t port_q;
  logic  port_push;

  assign port_push = port_valid_q && port_items_q;
  assign port_free = !port_push || desc_ready_fifo;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
    end else if (port_free) begin
      port_valid_q <= desc_valid_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_taken) begin
      port_q       <= desc;
      port_items_q <= desc_has_items;
    end
  end

  // Descriptor queue
  logic  head_valid;
  logic  head_pop;
  desc_t head;
  logic  desc_empty;

  cal_fifo #(
      .data_t(desc_t),
      .Depth (DescDepth)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_push),
      .in_ready (desc_ready_fifo),
      .in_data  (port_q),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .empty    (desc_empty)
  );

  // Set-up pipeline
  logic                         setup_valid;
  logic                         setup_ready;
  cand_t                        setup_cand;
  logic                         setup_set_last;
  logic         [    NCceW-1:0] setup_n_cce;
  logic         [NumLevels-1:0] setup_levels;
  level_const_t [NumLevels-1:0] setup_const;
  logic                         setup_idle;

  cal_cand_setup #(
      .desc_t(desc_t),
      .cand_t(cand_t)
  ) u_setup (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_taken       (desc_taken),
      .desc             (desc),
      .desc_has_items   (desc_has_items),
      .head_valid       (head_valid),
      .head_pop         (head_pop),
      .head             (head),
      .y_mod            (y_mod),
      .y_value_valid    (y_value_valid),
      .y_n_cce          (y_n_cce),
      .setup_valid      (setup_valid),
      .setup_ready      (setup_ready),
      .setup_cand       (setup_cand),
      .setup_set_last   (setup_set_last),
      .setup_n_cce      (setup_n_cce),
      .setup_levels     (setup_levels),
      .setup_const      (setup_const),
      .level_empty_valid(level_empty_valid),
      .level_empty_cell (level_empty_cell),
      .idle             (setup_idle)
  );

  // Candidate stream
  logic stream_idle;

  cal_cand_stream #(
      .cand_t(cand_t)
  ) u_stream (
      .clk           (clk),
      .rst_n         (rst_n),
      .setup_valid   (setup_valid),
      .setup_ready   (setup_ready),
      .setup_cand    (setup_cand),
      .setup_set_last(setup_set_last),
      .setup_n_cce   (setup_n_cce),
      .setup_levels  (setup_levels),
      .setup_const   (setup_const),
      .cand_valid    (cand_valid),
      .cand_ready    (cand_ready),
      .cand          (cand),
      .idle          (stream_idle)
  );

  assign idle = y_idle && !port_valid_q && desc_empty && setup_idle && stream_idle;

`ifndef SYNTHESIS
  // Set-end markers owed to set_last descriptors taken in: the port register, the queue, the
  // capture register, the set-up stages, the stream's descriptor, its two stages and its output
  // queue
  localparam int unsigned MaxOwed = 1 + DescDepth + 1 + SetupSteps + 1 + 1 + 2 + 4;

  logic [4:0] set_ends_owed_q;
  logic       owe;
  logic       repay;

  assign owe   = desc_valid && desc_ready && desc.set_last;
  assign repay = cand_valid && cand_ready && cand.set_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_ends_owed_q <= '0;
    end else if (owe && !repay) begin
      set_ends_owed_q <= set_ends_owed_q + 1'b1;
    end else if (repay && !owe) begin
      set_ends_owed_q <= set_ends_owed_q - 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) repay |-> set_ends_owed_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) set_ends_owed_q <= 5'(MaxOwed));
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> set_ends_owed_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> y_idle);

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
                   cand_valid && !cand_ready |=> cand_valid && $stable(
      cand
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ));
  assert property (@(posedge clk) disable iff (!rst_n) y_valid && !y_ready |=> y_valid && $stable(
      y_req
  ));
`endif

endmodule
