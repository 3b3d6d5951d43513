// Feedback registers on the internal register bus: interrupts, cell events, last plan and reads
//
// A request is registered, decoded and applied in the next cycle, and its response leaves one
// cycle after that, so every access takes exactly two cycles. Status and event bits are set by
// the pulses from the feedback unit and cleared by writing ones. A set and a clear of the same
// bit in one cycle leave it set, so no event is lost.
module cal_fb_regs #(
    parameter int unsigned NumCells = 8,
    parameter type reg_req_t = cal_pkg::reg_req_t,
    parameter type reg_rsp_t = cal_pkg::reg_rsp_t,
    localparam int unsigned NumIrqCauses = cal_regs_pkg::NumIrqCauses,
    localparam int unsigned NumCellEvents = cal_regs_pkg::EventLatePlan + 1,
    localparam int unsigned NumCellCounters = cal_regs_pkg::NumCellCounters,
    localparam int unsigned NumGlobalCounters = 3
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        reg_req_valid,
    input  reg_req_t                                                    reg_req,
    output logic                                                        reg_rsp_valid,
    output reg_rsp_t                                                    reg_rsp,
    input  logic     [     NumIrqCauses-1:0]                            irq_set,
    input  logic     [         NumCells-1:0][  NumCellEvents-1:0]       event_set,
    input  logic     [         NumCells-1:0]                            last_plan_load,
    input  logic     [                 31:0]                            last_plan_word,
    input  logic     [                 31:0]                            last_plan_slot,
    input  logic     [         NumCells-1:0][NumCellCounters-1:0][31:0] cell_count,
    input  logic     [NumGlobalCounters-1:0][               31:0]       global_count,
    input  logic     [         NumCells-1:0][               31:0]       cell_state,
    output logic                                                        irq,
    output logic                                                        idle
);

  import cal_pkg::*;
  import cal_regs_pkg::*;

  localparam int unsigned CounterIdxW = $clog2(NumCellCounters);
  localparam int unsigned GlobalIdxW = $clog2(NumGlobalCounters);

  typedef enum logic [3:0] {
    TargetNone,
    TargetIrqStatus,
    TargetIrqEnable,
    TargetGlobalCount,
    TargetCellCount,
    TargetCellState,
    TargetCellEvents,
    TargetLastPlan,
    TargetLastPlanSlot
  } target_e;

  // Request register
  logic     req_valid_q;
  reg_req_t req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= reg_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_req_valid) begin
      req_q <= reg_req;
    end
  end

  // Address decode
  target_e                   target;
  logic    [ GlobalIdxW-1:0] global_index;
  logic    [CounterIdxW-1:0] counter_index;
  logic    [            7:0] offset;
  logic    [      CellW-1:0] cell_index;
  logic    [   NumCells-1:0] cell_hit;
  logic                      cell_scoped;
  logic                      read_only;
  logic                      error;

  assign offset = req_q.addr[7:0];
  assign cell_index = req_q.addr[10:8];

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      // Only a live access selects a cell, so the read mux stays still between accesses
      cell_hit[c] = req_valid_q && (cell_index == CellW'(c));
    end
  end

  always_comb begin
    target        = TargetNone;
    global_index  = '0;
    counter_index = CounterIdxW'(offset[5:2]);
    if (req_q.addr[15:8] == RegIrqStatus[15:8]) begin
      case (req_q.addr)
        RegIrqStatus: target = TargetIrqStatus;
        RegIrqEnable: target = TargetIrqEnable;
        RegTickErrors: begin
          target       = TargetGlobalCount;
          global_index = GlobalIdxW'(0);
        end
        RegStaleResults: begin
          target       = TargetGlobalCount;
          global_index = GlobalIdxW'(1);
        end
        RegBadResults: begin
          target       = TargetGlobalCount;
          global_index = GlobalIdxW'(2);
        end
        default:      target = TargetNone;
      endcase
    end else if (req_q.addr[15:11] == CounterBase[15:11]) begin
      if (offset[7:6] == 2'b00 && offset[1:0] == 2'b00 && int'(offset[5:2]) < NumCellCounters) begin
        target = TargetCellCount;
      end else begin
        case (offset)
          CellState[7:0]:    target = TargetCellState;
          CellEvents[7:0]:   target = TargetCellEvents;
          CellLastPlan[7:0]:     target = TargetLastPlan;
          CellLastPlanSlot[7:0]: target = TargetLastPlanSlot;
          default:               target = TargetNone;
        endcase
      end
    end
  end

  assign cell_scoped = (target == TargetCellCount) || (target == TargetCellState)
      || (target == TargetCellEvents) || (target == TargetLastPlan)
      || (target == TargetLastPlanSlot);
  assign read_only = (target == TargetGlobalCount) || (target == TargetCellCount)
      || (target == TargetCellState) || (target == TargetLastPlan)
      || (target == TargetLastPlanSlot);
  assign error = (target == TargetNone) || (cell_scoped && !(|cell_hit))
      || (req_q.write && read_only);

  // Write data under the byte strobes
  logic [31:0] write_mask;
  logic [31:0] write_ones;
  logic        write_ok;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      write_mask[8*b+:8] = {8{req_q.strb[b]}};
    end
  end

  assign write_ok   = req_valid_q && req_q.write && !error;
  assign write_ones = req_q.wdata & write_mask;

  // Interrupt status and enable
  logic [NumIrqCauses-1:0] irq_status;
  logic [NumIrqCauses-1:0] irq_enable;
  logic [NumIrqCauses-1:0] irq_clear;
  logic                    irq_next;

  assign irq_clear = (write_ok && target == TargetIrqStatus) ? write_ones[NumIrqCauses-1:0] : '0;
  assign irq_next  = |(irq_status & irq_enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (write_ok && target == TargetIrqEnable) begin
        irq_enable <= (irq_enable & ~write_mask[NumIrqCauses-1:0]) | write_ones[NumIrqCauses-1:0];
      end
      irq <= irq_next;
    end
  end

  // Cell events and last plan
  logic [NumCells-1:0][NumCellEvents-1:0] cell_events;
  logic [NumCells-1:0][             31:0] last_plan;
  logic [NumCells-1:0][             31:0] last_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_events <= '0;
      last_plan   <= '0;
      last_slot   <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (write_ok && target == TargetCellEvents && cell_hit[c]) begin
          cell_events[c] <= (cell_events[c] & ~write_ones[NumCellEvents-1:0]) | event_set[c];
        end else begin
          cell_events[c] <= cell_events[c] | event_set[c];
        end
        if (last_plan_load[c]) begin
          last_plan[c] <= last_plan_word;
          last_slot[c] <= last_plan_slot;
        end
      end
    end
  end

  // Read data
  logic [NumCellCounters-1:0][31:0] row_count;
  logic [               31:0]       row_state;
  logic [  NumCellEvents-1:0]       row_events;
  logic [               31:0]       row_last_plan;
  logic [               31:0]       row_last_slot;
  logic [               31:0]       row_counter;
  logic [               31:0]       global_counter;
  logic [               31:0]       read_data;

  always_comb begin
    row_count     = '0;
    row_state     = '0;
    row_events    = '0;
    row_last_plan = '0;
    row_last_slot = '0;
    for (int c = 0; c < NumCells; c++) begin
      if (cell_hit[c]) begin
        row_count     = row_count | cell_count[c];
        row_state     = row_state | cell_state[c];
        row_events    = row_events | cell_events[c];
        row_last_plan = row_last_plan | last_plan[c];
        row_last_slot = row_last_slot | last_slot[c];
      end
    end
  end

  always_comb begin
    row_counter    = '0;
    global_counter = '0;
    for (int k = 0; k < NumCellCounters; k++) begin
      if (counter_index == CounterIdxW'(k)) begin
        row_counter = row_count[k];
      end
    end
    for (int k = 0; k < NumGlobalCounters; k++) begin
      if (global_index == GlobalIdxW'(k)) begin
        global_counter = global_count[k];
      end
    end
  end

  always_comb begin
    read_data = '0;
    if (!error && !req_q.write) begin
      case (target)
        TargetIrqStatus:   read_data = 32'(irq_status);
        TargetIrqEnable:   read_data = 32'(irq_enable);
        TargetGlobalCount: read_data = global_counter;
        TargetCellCount:   read_data = row_counter;
        TargetCellState:   read_data = row_state;
        TargetCellEvents:  read_data = 32'(row_events);
        TargetLastPlan:     read_data = row_last_plan;
        TargetLastPlanSlot: read_data = row_last_slot;
        default:            read_data = '0;
      endcase
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp_valid <= 1'b0;
    end else begin
      reg_rsp_valid <= req_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_q) begin
      reg_rsp.rdata <= read_data;
      reg_rsp.error <= error;
    end
  end

  // Writable fields are all in the low byte
  logic unused_write;

  assign unused_write = ^write_ones[31:NumIrqCauses];

  // The irq flop trails its terms by a cycle, so we stay awake until it has caught up
  assign idle = !req_valid_q && !reg_rsp_valid && (irq == irq_next);

`ifndef SYNTHESIS
  // Checkers sample rst_n in delayed terms, which are not flops of the design
  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) reg_req_valid |-> ##2 reg_rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> $past(reg_req_valid, 2));
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(irq_next));
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_q |-> !$isunknown(req_q.addr));
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid_q && target == TargetGlobalCount |-> int'(global_index) < NumGlobalCounters);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
