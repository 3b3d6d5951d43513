// Plan tags, Y valid flags, and the Y and plan requests of one evaluated tick at a time
module cal_plan_issue #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                load_valid,
    output logic                                                                load_ready,
    input  logic               [      cal_pkg::CellW-1:0]                       load_cell,
    input  logic               [     cal_pkg::FrameW-1:0]                       load_frame,
    input  logic               [      cal_pkg::SlotW-1:0]                       load_slot,
    input  logic               [     cal_pkg::StampW-1:0]                       load_arrival,
    input  logic               [   cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] load_mask,
    input  logic               [cal_pkg::NumCoresets-1:0]                       load_coresets,
    input  logic                                                                flush_valid,
    input  logic               [      cal_pkg::CellW-1:0]                       flush_cell,
    output logic                                                                y_valid,
    input  logic                                                                y_ready,
    output cal_pkg::y_req_t                                                     y_req,
    output logic                                                                plan_valid,
    input  logic                                                                plan_ready,
    output cal_pkg::plan_req_t                                                  plan,
    input  logic                                                                ctx_free_valid,
    output logic                                                                plan_sent,
    output logic                                                                busy,
    output logic                                                                tags_in_use
);

  import cal_pkg::*;
  import cal_bits_pkg::*;

  localparam int unsigned InUseW = $clog2(NumContexts + 1);

  typedef enum logic [1:0] {
    IssueIdle,
    IssueTag,
    IssueY,
    IssuePlan
  } issue_state_e;

  issue_state_e state_q;
  logic [InUseW-1:0] in_use_q;
  logic [TagW-1:0] next_tag_q;
  logic [NumCoresets-1:0] coresets_left_q;
  logic y_valid_q;
  logic [CoresetW-1:0] y_coreset_q;
  logic y_restart_q;
  logic plan_valid_q;
  logic [Cfg.NumCells-1:0][NumCoresets-1:0] y_known_q;

  // Plan fields, held from the load to the plan handshake
  logic [CellW-1:0] cell_q;
  logic [FrameW-1:0] frame_q;
  logic [SlotW-1:0] slot_q;
  logic [StampW-1:0] arrival_q;
  logic [MaxCells-1:0][NumSets-1:0] mask_q;

  logic tag_free;
  logic y_handshake;
  logic plan_handshake;
  logic [CoresetW-1:0] next_coreset;
  logic [NumCoresets-1:0] cell_known;

  assign tag_free = (in_use_q != InUseW'(NumContexts));
  assign y_handshake = y_valid_q && y_ready;
  assign plan_handshake = plan_valid_q && plan_ready;
  assign next_coreset = CoresetW'(lowest_index(scan_t'(coresets_left_q)));

  always_comb begin
    cell_known = '0;
    for (int member = 0; member < Cfg.NumCells; member++) begin
      if (cell_q == CellW'(member)) begin
        cell_known = y_known_q[member];
      end
    end
  end

  assign load_ready = (state_q == IssueIdle);
  assign busy = (state_q != IssueIdle);
  assign tags_in_use = (in_use_q != '0);
  assign plan_sent = plan_handshake;

  // Requests
  assign y_valid = y_valid_q;
  assign y_req.tag = next_tag_q;
  assign y_req.cell_index = cell_q;
  assign y_req.coreset = y_coreset_q;
  assign y_req.frame = frame_q;
  assign y_req.slot = slot_q;
  assign y_req.restart = y_restart_q;

  assign plan_valid = plan_valid_q;
  assign plan.tag = next_tag_q;
  assign plan.cell_index = cell_q;
  assign plan.frame = frame_q;
  assign plan.slot = slot_q;
  assign plan.arrival = arrival_q;
  assign plan.carrier_mask = mask_q;

  // Request sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= IssueIdle;
      coresets_left_q <= '0;
      y_valid_q       <= 1'b0;
      y_coreset_q     <= '0;
      y_restart_q     <= 1'b0;
      plan_valid_q    <= 1'b0;
    end else begin
      unique case (state_q)
        IssueIdle: begin
          if (load_valid) begin
            coresets_left_q <= load_coresets;
            state_q         <= IssueTag;
          end
        end
        IssueTag: begin
          if (tag_free) begin
            if (coresets_left_q != '0) begin
              y_valid_q <= 1'b1;
              y_coreset_q <= next_coreset;
              y_restart_q <= !cell_known[next_coreset];
              coresets_left_q[next_coreset] <= 1'b0;
              state_q <= IssueY;
            end else begin
              plan_valid_q <= 1'b1;
              state_q      <= IssuePlan;
            end
          end
        end
        IssueY: begin
          if (y_handshake) begin
            if (coresets_left_q != '0) begin
              y_coreset_q <= next_coreset;
              y_restart_q <= !cell_known[next_coreset];
              coresets_left_q[next_coreset] <= 1'b0;
            end else begin
              y_valid_q    <= 1'b0;
              plan_valid_q <= 1'b1;
              state_q      <= IssuePlan;
            end
          end
        end
        IssuePlan: begin
          if (plan_handshake) begin
            plan_valid_q <= 1'b0;
            state_q      <= IssueIdle;
          end
        end
        default: state_q <= IssueIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid && load_ready) begin
      cell_q    <= load_cell;
      frame_q   <= load_frame;
      slot_q    <= load_slot;
      arrival_q <= load_arrival;
      mask_q    <= load_mask;
    end
  end

  // Tags, freed by the emitter in the order they were handed out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q <= '0;
      in_use_q   <= '0;
    end else begin
      if (plan_handshake) begin
        next_tag_q <= next_tag_q + 1'b1;
      end
      if (plan_handshake && !ctx_free_valid) begin
        in_use_q <= in_use_q + 1'b1;
      end else if (ctx_free_valid && !plan_handshake) begin
        in_use_q <= in_use_q - 1'b1;
      end
    end
  end

  // Y valid flags, set by a request and cleared by a swap of the cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_known_q <= '0;
    end else begin
      for (int member = 0; member < Cfg.NumCells; member++) begin
        if (flush_valid && flush_cell == CellW'(member)) begin
          y_known_q[member] <= '0;
        end else if (y_handshake && cell_q == CellW'(member)) begin
          y_known_q[member][y_coreset_q] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic y_stall;
  logic plan_stall;

  assign y_stall = y_valid && !y_ready;
  assign plan_stall = plan_valid && !plan_ready;

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) y_stall |=> y_valid);
  assert property (@(posedge clk) disable iff (!rst_n) y_stall |=> $stable(y_req));
  assert property (@(posedge clk) disable iff (!rst_n) plan_stall |=> plan_valid);
  assert property (@(posedge clk) disable iff (!rst_n) plan_stall |=> $stable(plan));
  assert property (@(posedge clk) disable iff (!rst_n) !(y_valid && plan_valid));

  // Tags
  assert property (@(posedge clk) disable iff (!rst_n) in_use_q <= InUseW'(NumContexts));
  assert property (@(posedge clk) disable iff (!rst_n) ctx_free_valid |-> in_use_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) y_valid || plan_valid |-> tag_free);

  // Plans
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid |-> plan.carrier_mask != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_valid |-> load_mask != '0 && int'(load_cell) < Cfg.NumCells);
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> state_q == IssueIdle);
`endif

endmodule
