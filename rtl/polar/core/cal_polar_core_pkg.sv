// Records shared by the units of the list decoder core
package cal_polar_core_pkg;

  // Stage memories hold rows of 16 LLRs. A node of stage s above 4 reads rows r and r + half.
  localparam int unsigned RowW = 4;
  localparam int unsigned HalfW = RowW + 1;
  localparam int unsigned HeapW = cal_polar_pkg::MaxLogN + 1;
  localparam int unsigned LeafW = cal_polar_pkg::MaxLogN;
  localparam int unsigned StageW = cal_polar_pkg::LogNW;
  localparam int unsigned ElemW = $clog2(cal_polar_pkg::NumPe + 1);

  // Partial sums of one path, stage s at bits 2^s - 1 and up
  localparam int unsigned PsumW = cal_polar_pkg::MaxN - 1;

  // Largest penalty of one row of 16 values
  localparam int unsigned PenaltyW = cal_polar_pkg::IntW - 1 + $clog2(cal_polar_pkg::NumPe);

  // One row of work: f (left) or g (right) at node stage `stage`, writing row `row` of the child
  // input at stage - 1, or only summing its penalty when the child is a zero node. `done` follows
  // the last row of a decode.
  typedef struct packed {
    logic              done;
    logic              right;
    logic              zero;
    logic              leaf;
    logic              root;
    logic [StageW-1:0] stage;
    logic [RowW-1:0]   row;
    logic              last;
    logic [HalfW-1:0]  half;
    logic [ElemW-1:0]  count;
    logic [LeafW-1:0]  leaf_index;
  } sched_op_t;

endpackage
