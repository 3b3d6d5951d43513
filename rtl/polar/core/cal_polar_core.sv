// Polar decoder list decoder core (SCL, L = 8 in the shipped build)
//
// The schedule hands out rows of f and g work, and every live path runs each row on its
// processing elements (16 in the shipped build): the operands are loaded in one cycle (issue)
// from the stage memories, from the channel or from the row that is executing, and the elements
// compute in the next (execute). A row whose child is an information leaf stops the issue until
// the selection has returned the new list. The row after it then loads through the new slots'
// parents, so the next node starts three cycles after the leaf LLRs are ready.
`include "cal_polar_typedef.svh"

module cal_polar_core #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter int unsigned LogMaxN = cal_polar_pkg::MaxLogN,
    parameter type decode_req_t = cal_polar_pkg::decode_req_t,
    parameter type decode_rsp_t = cal_polar_pkg::decode_rsp_t,
    parameter type code_table_t = cal_polar_pkg::code_table_t,
    localparam int unsigned NumPe = Cfg.PePerPath,
    localparam int unsigned ChanW = Cfg.ChanBits,
    localparam int unsigned ChanRowW = LogMaxN - cal_polar_core_pkg::pe_log(Cfg.PePerPath)
) (
    input logic clk,
    input logic rst_n,

    // Decodes from the search
    input  logic                                          dec_valid,
    output logic                                          dec_ready,
    input  decode_req_t                                   dec_req,
    input  code_table_t [cal_polar_pkg::NumTableSets-1:0] tables,

    // Channel reads, registered here, data combinational from the channel buffers
    output logic                           chan_buffer,
    output logic [ChanRowW-1:0]            chan_row_a,
    output logic [ChanRowW-1:0]            chan_row_b,
    input  logic [   NumPe-1:0][ChanW-1:0] chan_llr_a,
    input  logic [   NumPe-1:0][ChanW-1:0] chan_llr_b,

    // Outcome, held until taken
    output logic        out_valid,
    input  logic        out_ready,
    output decode_rsp_t out_rsp,

    output logic idle
);

  import cal_polar_pkg::AW;
  import cal_polar_pkg::CrcW;
  import cal_polar_pkg::InfoIdxW;
  import cal_polar_pkg::KW;
  import cal_polar_pkg::MaxA;
  import cal_polar_pkg::RntiW;
  import cal_polar_pkg::role_t;
  import cal_polar_pkg::EndFound;
  import cal_polar_pkg::EndCrcStop;
  import cal_polar_pkg::EndMetricStop;

  localparam int unsigned NumPaths = Cfg.ListSize;
  localparam int unsigned NumRntis = Cfg.Rntis;
  localparam int unsigned IntW = Cfg.IntBits;
  localparam int unsigned MetricW = Cfg.MetricBits;
  localparam int unsigned LimitW = Cfg.LimitBits;
  localparam int unsigned PathW = $clog2(NumPaths);
  localparam int unsigned RntiIdxW = $clog2(NumRntis);
  localparam int unsigned PeLog = cal_polar_core_pkg::pe_log(Cfg.PePerPath);
  localparam int unsigned StageW = cal_polar_core_pkg::stage_bits(LogMaxN);
  localparam int unsigned RowW = cal_polar_core_pkg::row_bits(Cfg.PePerPath, LogMaxN);
  localparam int unsigned HalfW = RowW + 1;
  localparam int unsigned LeafW = LogMaxN;
  localparam int unsigned ElemW = cal_polar_core_pkg::elem_bits(Cfg.PePerPath);
  localparam int unsigned NumRoles = cal_polar_core_pkg::role_count(LogMaxN);
  localparam int unsigned RoleSelW = $clog2(NumRoles);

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

  typedef logic [NumPe-1:0][IntW-1:0] row_t;

  typedef enum logic [1:0] {
    StateIdle,
    StateRun,
    StateWinner,
    StateOut
  } state_e;

  state_e                                 state;

  // Descriptor
  logic                                   accept;
  logic                                   table_set;
  logic      [  StageW-1:0]               log_n;
  logic      [      KW-1:0]               info_count;
  logic      [      AW-1:0]               size_a;
  logic      [NumRntis-1:0][   RntiW-1:0] rnti;
  logic      [    CrcW-1:0]               crc_start;
  logic      [NumRntis-1:0]               rnti_mask;
  logic                                   paths_init;
  logic      [  LimitW-1:0]               limit;
  logic      [InfoIdxW-1:0]               info_k;
  logic      [InfoIdxW-1:0]               last_k;
  role_t                                  role;

  // Pipeline
  logic                                   op_valid;
  logic                                   op_ready;
  sched_op_t                              op;
  logic                                   issue_valid;
  sched_op_t                              issue_op;
  logic                                   issue_go;
  logic                                   issue_blocked;
  logic                                   exec_valid;
  sched_op_t                              exec_op;
  logic                                   flush;
  logic                                   flush_done;
  logic      [         1:0]               decide_stage;
  logic                                   new_list;

  // List
  logic      [NumPaths-1:0]               live;
  logic      [NumPaths-1:0]               live_now;
  logic                                   leaf_pending;
  logic      [   LeafW-2:0]               leaf_index;
  logic      [NumPaths-1:0][    IntW-1:0] leaf_llr;
  logic                                   decide_busy;
  logic                                   stop_check;
  logic                                   end_pending;

  // Selection and path state
  logic                                   sel_in_valid;
  logic                                   sel_out_valid;
  logic      [NumPaths-1:0]               sel_out_live;
  logic      [NumPaths-1:0][   PathW-1:0] sel_out_parent;
  logic      [NumPaths-1:0]               sel_out_bit;
  logic      [NumPaths-1:0][ MetricW-1:0] sel_out_metric;
  logic      [NumPaths-1:0]               pass;
  logic      [NumPaths-1:0][NumRntis-1:0] rnti_left;
  logic      [    MaxA-1:0]               winner_payload;
  logic      [RntiIdxW-1:0]               winner_rnti;

  // Datapath
  row_t      [NumPaths-1:0]               mem_a;
  row_t      [NumPaths-1:0]               mem_b;
  row_t      [NumPaths-1:0]               operand_a;
  row_t      [NumPaths-1:0]               operand_b;
  logic      [NumPaths-1:0][   NumPe-1:0] operand_u;
  logic      [NumPaths-1:0][   NumPe-1:0] load;
  row_t      [NumPaths-1:0]               result;
  row_t                                   chan_a;
  row_t                                   chan_b;
  logic      [    RowW-1:0]               issue_row_b;
  logic                                   forward_row;
  logic                                   forward_a;
  logic                                   forward_b;
  logic                                   mem_write;

  // Metrics
  logic      [NumPaths-1:0][ MetricW-1:0] metric;
  logic                                   pen_busy;
  logic                                   crc_fail;
  logic                                   limit_fail;
  logic                                   win_start;
  logic                                   win_valid;
  logic      [   PathW-1:0]               win_slot;
  logic      [ MetricW-1:0]               win_metric;
  logic                                   win_above;

  assign accept = dec_valid && dec_ready;
  assign dec_ready = rst_n && state == StateIdle;
  // Idle also waits for the selection and the penalty pipeline to drain, so no step is frozen
  // inside them when the clock stops
  assign idle = state == StateIdle && decide_stage == '0 && !pen_busy;
  assign out_valid = state == StateOut;

  // Schedule
  cal_polar_sched #(
      .Cfg       (Cfg),
      .LogMaxN   (LogMaxN),
      .sched_op_t(sched_op_t)
  ) u_sched (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (accept),
      .stop    (flush_done),
      .log_n   (StageW'(dec_req.log_n)),
      .zero    (tables[table_set].zero),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op      (op)
  );

  // Issue: operands of the next row. A stop does not hold the issue, because rows that still
  // load after it change nothing that the outcome reads, and the load enables then stay off the
  // metric compares.
  assign issue_blocked = (exec_valid && exec_op.leaf) || leaf_pending || (decide_busy && !new_list);
  assign issue_go = state == StateRun && issue_valid && !issue_blocked;
  assign op_ready = state == StateRun && (!issue_valid || issue_go);
  assign issue_row_b = issue_op.row + RowW'(issue_op.half);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_op    <= '0;
      chan_row_a  <= '0;
      chan_row_b  <= '0;
    end else if (flush_done || accept) begin
      issue_valid <= 1'b0;
    end else if (op_valid && op_ready) begin
      issue_valid <= 1'b1;
      issue_op    <= op;
      // The channel rows move only for root rows, so the channel read muxes stay still
      if (op.root) begin
        chan_row_a <= ChanRowW'(op.row);
        chan_row_b <= ChanRowW'(op.row) + ChanRowW'(op.half);
      end
    end else if (issue_go) begin
      issue_valid <= 1'b0;
    end
  end

  // The list that loads is the new one in the cycle the selection returns it. We time that cycle
  // with our own flops, which keeps the selection's out_valid off the operand muxes.
  assign new_list = decide_stage[1];
  assign live_now = new_list ? sel_out_live : live;

  for (genvar e = 0; e < NumPe; e++) begin : g_chan
    assign chan_a[e] = IntW'($signed(chan_llr_a[e]));
    assign chan_b[e] = IntW'($signed(chan_llr_b[e]));
  end

  // Forwarding of the executing row into the issuing one
  assign mem_write = exec_valid && !exec_op.done && !exec_op.zero && !exec_op.leaf;
  assign forward_row = mem_write && !issue_op.root && exec_op.stage == issue_op.stage + 1'b1;
  assign forward_a   = forward_row && (issue_op.stage <= StageW'(PeLog) || exec_op.row == issue_op.row);
  assign forward_b   = forward_row && (issue_op.stage <= StageW'(PeLog) || exec_op.row == issue_row_b);

  cal_polar_llr_mem #(
      .Cfg    (Cfg),
      .LogMaxN(LogMaxN)
  ) u_llr_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .wr_valid   (mem_write),
      .wr_stage   (exec_op.stage - 1'b1),
      .wr_row     (exec_op.row),
      .wr_path    (live),
      .wr_data    (result),
      .copy_valid (new_list),
      .copy_parent(sel_out_parent),
      .rd_stage   (issue_op.stage),
      .rd_row_a   (issue_op.row),
      .rd_row_b   (issue_row_b),
      .rd_path    (issue_go && !issue_op.done && !issue_op.root ? live_now : '0),
      .rd_a       (mem_a),
      .rd_b       (mem_b)
  );

  cal_polar_psum #(
      .Cfg    (Cfg),
      .LogMaxN(LogMaxN)
  ) u_psum (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .clear_valid(issue_go && !issue_op.done && !issue_op.right),
      .clear_stage(issue_op.stage - 1'b1),
      .copy_valid (new_list),
      .copy_parent(sel_out_parent),
      .copy_bit   (sel_out_bit),
      .leaf_index (leaf_index),
      .rd_stage   (issue_op.stage - 1'b1),
      .rd_row     (issue_op.row),
      .rd_bits    (operand_u)
  );

  for (genvar p = 0; p < NumPaths; p++) begin : g_path
    row_t forward_a_row;
    row_t forward_b_row;

    // A small node reads both halves from the one row that its parent wrote
    always_comb begin
      forward_a_row = result[p];
      forward_b_row = result[p];
      for (int s = 1; s <= PeLog; s++) begin
        if (issue_op.stage == StageW'(s)) begin
          forward_b_row = '0;
          for (int e = 0; e < (1 << (s - 1)); e++) begin
            forward_b_row[e] = result[p][e+(1<<(s-1))];
          end
        end
      end
    end

    assign operand_a[p] = issue_op.root ? chan_a : forward_a ? forward_a_row : mem_a[p];
    assign operand_b[p] = issue_op.root ? chan_b : forward_b ? forward_b_row : mem_b[p];

    for (genvar e = 0; e < NumPe; e++) begin : g_load
      assign load[p][e] = issue_go && !issue_op.done && live_now[p] && ElemW'(e) < issue_op.count;
    end

    cal_polar_pe #(
        .Cfg(Cfg)
    ) u_pe (
        .clk     (clk),
        .load    (load[p]),
        .right_in(issue_op.right),
        .a_in    (operand_a[p]),
        .b_in    (operand_b[p]),
        .u_in    (operand_u[p]),
        .result  (result[p])
    );
  end

  // Execute
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid <= 1'b0;
      exec_op    <= '0;
    end else begin
      exec_valid <= issue_go;
      if (issue_go) begin
        exec_op <= issue_op;
      end
    end
  end

  cal_polar_metric #(
      .Cfg(Cfg)
  ) u_metric (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .pen_valid  (exec_valid && exec_op.zero),
      .pen_single (exec_op.stage == StageW'(1)),
      .pen_count  (exec_op.count),
      .pen_path   (live),
      .pen_value  (result),
      .pen_busy   (pen_busy),
      .copy_valid (new_list),
      .copy_metric(sel_out_metric),
      .metric     (metric),
      .live       (live),
      .pass       (pass),
      .limit      (limit),
      .crc_fail   (crc_fail),
      .limit_fail (limit_fail),
      .win_start  (win_start),
      .win_valid  (win_valid),
      .win_slot   (win_slot),
      .win_metric (win_metric),
      .win_above  (win_above)
  );

  // Leaf values, no reset
  always_ff @(posedge clk) begin
    if (exec_valid && exec_op.leaf) begin
      for (int p = 0; p < NumPaths; p++) begin
        leaf_llr[p] <= result[p][0];
      end
      leaf_index <= exec_op.leaf_index[LeafW-2:0];
    end
  end

  // Decision step
  assign sel_in_valid = state == StateRun && leaf_pending && !pen_busy;

  cal_polar_select #(
      .Cfg(Cfg)
  ) u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sel_in_valid),
      .in_live   (live),
      .in_metric (metric),
      .in_llr    (leaf_llr),
      .out_valid (sel_out_valid),
      .out_live  (sel_out_live),
      .out_parent(sel_out_parent),
      .out_bit   (sel_out_bit),
      .out_metric(sel_out_metric)
  );

  // Role of the information bit being decided, steady from the selection's input to the update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role <= '0;
    end else if (info_k < InfoIdxW'(NumRoles)) begin
      role <= tables[table_set].role[RoleSelW'(info_k)];
    end
  end

  cal_polar_paths #(
      .Cfg(Cfg)
  ) u_paths (
      .clk           (clk),
      .rst_n         (rst_n),
      .init          (paths_init),
      .a             (size_a),
      .crc_start     (crc_start),
      .rnti          (rnti),
      .rnti_mask     (rnti_mask),
      .update        (sel_out_valid),
      .upd_live      (sel_out_live),
      .upd_parent    (sel_out_parent),
      .upd_bit       (sel_out_bit),
      .upd_role      (role),
      .pass          (pass),
      .mask          (rnti_left),
      .winner        (win_slot),
      .winner_payload(winner_payload),
      .winner_rnti   (winner_rnti)
  );

  // Stops after a decision step, checked on the state it left
  assign flush = state == StateRun && stop_check && (crc_fail || limit_fail);

  // The schedule and the issue stage are cleared a cycle after a stop, while the outcome is
  // already held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done   <= 1'b0;
      decide_stage <= '0;
    end else begin
      flush_done   <= flush;
      decide_stage <= {decide_stage[0], sel_in_valid};
    end
  end
  assign win_start = state == StateRun && end_pending && !pen_busy && !stop_check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= StateIdle;
      table_set    <= 1'b0;
      chan_buffer  <= 1'b0;
      log_n        <= '0;
      info_count   <= '0;
      size_a       <= '0;
      rnti         <= '0;
      crc_start    <= '0;
      rnti_mask    <= '0;
      paths_init   <= 1'b0;
      limit        <= '0;
      info_k       <= '0;
      last_k       <= '0;
      live         <= '0;
      leaf_pending <= 1'b0;
      decide_busy  <= 1'b0;
      stop_check   <= 1'b0;
      end_pending  <= 1'b0;
      out_rsp      <= '0;
    end else begin
      // The path state starts a cycle late, from our copy of the descriptor
      paths_init <= accept;

      case (state)
        StateIdle: begin
          if (accept) begin
            state        <= StateRun;
            table_set    <= dec_req.table_set;
            chan_buffer  <= dec_req.chan_buffer;
            log_n        <= StageW'(dec_req.log_n);
            info_count   <= dec_req.k;
            size_a       <= dec_req.a;
            rnti         <= dec_req.rnti;
            crc_start    <= dec_req.crc_start;
            rnti_mask    <= dec_req.rnti_mask;
            limit        <= dec_req.metric_limit;
            info_k       <= '0;
            last_k       <= '0;
            live         <= NumPaths'(1);
            leaf_pending <= 1'b0;
            decide_busy  <= 1'b0;
            stop_check   <= 1'b0;
            end_pending  <= 1'b0;
          end
        end

        StateRun: begin
          if (exec_valid && exec_op.leaf) begin
            leaf_pending <= 1'b1;
          end else if (sel_in_valid) begin
            leaf_pending <= 1'b0;
          end
          if (sel_in_valid) begin
            decide_busy <= 1'b1;
          end else if (sel_out_valid) begin
            decide_busy <= 1'b0;
          end
          stop_check <= sel_out_valid;
          if (sel_out_valid) begin
            live   <= sel_out_live;
            last_k <= info_k;
            info_k <= info_k + 1'b1;
          end
          if (exec_valid && exec_op.done) begin
            end_pending <= 1'b1;
          end

          if (flush) begin
            state            <= StateOut;
            out_rsp          <= '0;
            out_rsp.end_kind <= crc_fail ? EndCrcStop : EndMetricStop;
            out_rsp.stop_bit <= last_k;
          end else if (win_start) begin
            state <= StateWinner;
          end
        end

        StateWinner: begin
          end_pending <= 1'b0;
          if (win_valid) begin
            state            <= StateOut;
            out_rsp          <= '0;
            out_rsp.stop_bit <= InfoIdxW'(info_count);
            if (win_above) begin
              out_rsp.end_kind <= EndMetricStop;
            end else begin
              out_rsp.end_kind   <= EndFound;
              out_rsp.rnti_index <= winner_rnti;
              out_rsp.metric     <= win_metric;
              out_rsp.payload    <= winner_payload;
            end
          end
        end

        StateOut: begin
          if (out_ready) begin
            state <= StateIdle;
          end
        end

        default: state <= StateIdle;
      endcase
    end
  end

  // Sizes: lists and rows of a power of two from 2, and at least two channel rows
  if (NumPaths < 2 || (NumPaths & (NumPaths - 1)) != 0 || NumPe < 2 || (NumPe & (NumPe - 1)) != 0
      || LogMaxN <= PeLog || NumRntis < 2) begin : g_size_check
    $error(
        "cal_polar_core: unsupported sizes, L %0d, %0d elements a path, N %0d, %0d RNTIs",
        NumPaths,
        NumPe,
        1 << LogMaxN,
        NumRntis
    );
  end

  // Widths: a channel LLR never reaches the most negative internal value, a row's penalty and an
  // LLR magnitude fit the metric, and the metric's largest value is above every limit
  if (ChanW >= IntW || IntW - 1 + PeLog > MetricW || LimitW < 1 || LimitW >= MetricW)
  begin : g_width_check
    $error(
        "cal_polar_core: unsupported widths, channel %0d, internal %0d, metric %0d, limit %0d",
        ChanW,
        IntW,
        MetricW,
        LimitW
    );
  end

  // Records against those that CAL_POLAR_TYPEDEF_INTERNAL builds from Cfg and LogMaxN, so a core
  // built at other sizes with the shipped records stops here instead of cutting fields
  typedef decode_req_t given_req_t;
  typedef decode_rsp_t given_rsp_t;
  typedef code_table_t given_table_t;
  localparam given_req_t GivenReq = '0;
  localparam given_rsp_t GivenRsp = '0;
  localparam given_table_t GivenTable = '0;

  if (1) begin : g_records
    `CAL_POLAR_TYPEDEF_INTERNAL(Cfg, LogMaxN)

    localparam decode_req_t CfgReq = '0;
    localparam decode_rsp_t CfgRsp = '0;
    localparam code_table_t CfgTable = '0;
    localparam logic [9:0][15:0] GivenW = {
      16'($bits(given_req_t)),
      16'($bits(GivenReq.rnti)),
      16'($bits(GivenReq.rnti_mask)),
      16'($bits(GivenReq.metric_limit)),
      16'($bits(given_rsp_t)),
      16'($bits(GivenRsp.rnti_index)),
      16'($bits(GivenRsp.metric)),
      16'($bits(given_table_t)),
      16'($bits(GivenTable.zero)),
      16'($bits(GivenTable.role))
    };
    localparam logic [9:0][15:0] CfgW = {
      16'($bits(decode_req_t)),
      16'($bits(CfgReq.rnti)),
      16'($bits(CfgReq.rnti_mask)),
      16'($bits(CfgReq.metric_limit)),
      16'($bits(decode_rsp_t)),
      16'($bits(CfgRsp.rnti_index)),
      16'($bits(CfgRsp.metric)),
      16'($bits(code_table_t)),
      16'($bits(CfgTable.zero)),
      16'($bits(CfgTable.role))
    };

    if (GivenW != CfgW) begin : g_record_error
      $error("cal_polar_core: records differ from CAL_POLAR_TYPEDEF_INTERNAL(Cfg, LogMaxN)");
    end
  end
`ifndef SYNTHESIS

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_rsp
  ));
  assert property (@(posedge clk) disable iff (!rst_n) state != StateIdle |-> (live & (live + 1'b1)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) state == StateRun |-> live != '0);
  assert property (@(posedge clk) disable iff (!rst_n) sel_out_valid |-> $countones(
      sel_out_live
  ) <= NumPaths);
  assert property (@(posedge clk) disable iff (!rst_n) sel_out_valid |-> $countones(
      sel_out_live
  ) <= 2 * $countones(
      live
  ));
  assert property (@(posedge clk) disable iff (!rst_n) sel_in_valid |=> !sel_in_valid ##1 !sel_in_valid);
  assert property (@(posedge clk) disable iff (!rst_n) sel_in_valid |-> ##2 sel_out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) sel_out_valid |-> decide_busy);
  assert property (@(posedge clk) disable iff (!rst_n) new_list == sel_out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) issue_go && issue_op.root |-> issue_op.stage == log_n);
  assert property (@(posedge clk) disable iff (!rst_n) sel_out_valid |-> !exec_valid);
  assert property (@(posedge clk) disable iff (!rst_n) stop_check |-> info_k <= InfoIdxW'(info_count));

  // A code spans at least two channel rows and at most the largest code
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept |-> 32'(dec_req.log_n) > PeLog && 32'(dec_req.log_n) <= LogMaxN);

  // Leaf values hold outside the cycle after a leaf row. Case equality keeps flops that were
  // never loaded from failing the check.
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(exec_valid && exec_op.leaf) |=> leaf_llr === $past(
      leaf_llr
  ) && leaf_index === $past(
      leaf_index
  ));

  // Operand isolation: elements of paths that are not live, and above the row's width, hold
  for (genvar p = 0; p < NumPaths; p++) begin : g_load_check
    for (genvar e = 0; e < NumPe; e++) begin : g_element
      assert property (@(posedge clk) disable iff (!rst_n)
                       load[p][e] |-> live_now[p] && ElemW'(e) < issue_op.count);
    end
  end

  // Stops, and a live metric at full scale
  logic [NumPaths-1:0] full_scale;

  for (genvar p = 0; p < NumPaths; p++) begin : g_full_scale
    assign full_scale[p] = live[p] && metric[p] == '1;
  end

  // verilog_format: off
  cov_crc_stop: cover property (@(posedge clk) disable iff (!rst_n) flush && crc_fail);
  cov_metric_stop_run: cover property (@(posedge clk) disable iff (!rst_n)
                                       flush && !crc_fail && info_k < InfoIdxW'(info_count));
  cov_metric_stop_winner: cover property (@(posedge clk) disable iff (!rst_n)
                                          state == StateWinner && win_valid && win_above);
  cov_metric_saturated: cover property (@(posedge clk) disable iff (!rst_n)
                                        state == StateRun && full_scale != '0);
  // verilog_format: on
`endif

endmodule
