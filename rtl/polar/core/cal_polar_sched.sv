// Polar decoder successive-cancellation schedule
//
// We walk the tree depth first, left child first, and hand out one row of f or g work per
// advance. A child that is a zero node gets only its penalty pass and is not descended into. A
// finished node returns to the nearest ancestor whose right child is still to do, found from the
// trailing ones of its heap index. The walk depends on the code alone, so it runs ahead of the
// datapath and waits only for op_ready.
module cal_polar_sched #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter int unsigned LogMaxN = cal_polar_pkg::MaxLogN,
    parameter type sched_op_t = cal_polar_core_pkg::sched_op_t,
    localparam int unsigned StageW = cal_polar_core_pkg::stage_bits(LogMaxN),
    localparam int unsigned NodeMapW = 2 << LogMaxN
) (
    input logic clk,
    input logic rst_n,

    input logic                start,
    input logic                stop,
    input logic [  StageW-1:0] log_n,
    input logic [NodeMapW-1:0] zero,

    output logic      op_valid,
    input  logic      op_ready,
    output sched_op_t op
);

  localparam int unsigned NumPe = Cfg.PePerPath;
  localparam int unsigned PeLog = cal_polar_core_pkg::pe_log(Cfg.PePerPath);
  localparam int unsigned RowW = cal_polar_core_pkg::row_bits(Cfg.PePerPath, LogMaxN);
  localparam int unsigned HalfW = RowW + 1;
  localparam int unsigned HeapW = LogMaxN + 1;
  localparam int unsigned LeafW = LogMaxN;
  localparam int unsigned ElemW = cal_polar_core_pkg::elem_bits(Cfg.PePerPath);
  localparam int unsigned MaxN = 1 << LogMaxN;
  localparam int unsigned TrailW = $clog2(HeapW + 1);

  logic              walking;
  logic              ending;
  logic [ HeapW-1:0] heap;
  logic [StageW-1:0] stage;
  logic              right;
  logic [  RowW-1:0] row;
  logic [StageW-1:0] root_stage;
  logic [ HeapW-1:0] root_heap;

  logic [       1:0] child_zero;
  logic              zero_child;
  logic [ HalfW-1:0] half;
  logic              last;
  logic              advance;
  logic [TrailW-1:0] trailing;
  logic [ HeapW-1:0] ancestor;
  logic              tree_done;

  // Children of the current node
  assign child_zero = zero[{heap[LogMaxN-1:0], 1'b0}+:2];
  assign zero_child = right ? child_zero[1] : child_zero[0];
  assign half = (stage >= StageW'(PeLog + 1)) ? HalfW'(1) << (stage - StageW'(PeLog + 1)) : HalfW'(1);
  assign last = {1'b0, row} == half - HalfW'(1);

  always_comb begin
    op = '0;
    op.done = ending;
    op.right = right;
    op.zero = zero_child;
    op.leaf = stage == StageW'(1) && !zero_child;
    op.root = stage == root_stage;
    op.stage = stage;
    op.row = row;
    op.last = last;
    op.half = half;
    op.count = (stage >= StageW'(PeLog + 1)) ? ElemW'(NumPe) : ElemW'(1) << (stage - StageW'(1));
    op.leaf_index = {heap[LeafW-2:0], right};
    if (ending) begin
      op.zero = 1'b0;
      op.leaf = 1'b0;
      op.root = 1'b0;
    end
  end

  assign op_valid = walking || ending;
  assign advance  = op_valid && op_ready;

  // Return point of a finished node
  always_comb begin
    trailing = '0;
    for (int b = 0; b < HeapW; b++) begin
      if (heap[b] && trailing == TrailW'(b)) begin
        trailing = TrailW'(b + 1);
      end
    end
  end
  assign ancestor  = heap >> trailing;
  assign tree_done = ancestor <= root_heap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking    <= 1'b0;
      ending     <= 1'b0;
      heap       <= '0;
      stage      <= '0;
      right      <= 1'b0;
      row        <= '0;
      root_stage <= '0;
      root_heap  <= '0;
    end else if (stop) begin
      walking <= 1'b0;
      ending  <= 1'b0;
    end else if (start) begin
      walking    <= 1'b1;
      ending     <= 1'b0;
      heap       <= HeapW'(1) << (StageW'(LogMaxN) - log_n);
      stage      <= log_n;
      right      <= 1'b0;
      row        <= '0;
      root_stage <= log_n;
      root_heap  <= HeapW'(1) << (StageW'(LogMaxN) - log_n);
    end else if (advance) begin
      if (ending) begin
        ending <= 1'b0;
      end else if (!last) begin
        row <= row + 1'b1;
      end else begin
        row <= '0;
        if (!zero_child && stage != StageW'(1)) begin
          // Descend into the child
          heap  <= {heap[HeapW-2:0], right};
          stage <= stage - 1'b1;
          right <= 1'b0;
        end else if (!right) begin
          right <= 1'b1;
        end else if (tree_done) begin
          walking <= 1'b0;
          ending  <= 1'b1;
        end else begin
          // Right child of the first ancestor that is a left child
          heap  <= ancestor >> 1;
          stage <= stage + StageW'(trailing) + 1'b1;
          right <= 1'b1;
        end
      end
    end
  end

  // The operation record against the widths of this schedule, so one built for another size stops
  // here instead of cutting fields
  localparam sched_op_t OpZero = '0;
  if ($bits(OpZero.stage) != StageW || $bits(OpZero.row) != RowW || $bits(OpZero.half) != HalfW
      || $bits(OpZero.count) != ElemW || $bits(OpZero.leaf_index) != LeafW) begin : g_record_error
    $error("cal_polar_sched: sched_op_t does not hold the widths of LogMaxN and PePerPath");
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> stage >= StageW'(1));
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> stage <= root_stage);
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> heap < HeapW'(MaxN));
  assert property (@(posedge clk) disable iff (!rst_n) !(walking && ending));
`endif

endmodule
