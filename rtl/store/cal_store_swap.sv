// Bank swap of a cell with a pending commit, with the checks that span cells
//
// We look up the cell's new scheduling settings, check the scheduling rule against the active
// settings of the other cells and then scan the set rows of the scheduling group, the scheduling
// cell first, feeding the variant list. The same scan captures the set summaries of the new bank.
// On success the bank flips, the active settings load at once and the new active rows are copied
// into the shadow bank in the background.
module cal_store_swap #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                                                             init_done,
    input  logic                                                             apb_claim,
    input  logic                                                             swap_req_valid,
    output logic                                                             swap_req_ready,
    input  cal_pkg::swap_req_t                                               swap_req,
    output logic                                                             swap_rsp_valid,
    output cal_pkg::swap_rsp_t                                               swap_rsp,
    input  logic               [cal_pkg::MaxCells-1:0]                       commit_pending,
    input  cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0]                       shadow_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the cells of the build are read
    input  cal_pkg::n_cce_t    [cal_pkg::MaxCells-1:0]                       pending_n_cce,
    /* verilator lint_on UNUSEDSIGNAL */
    output cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0]                       cell_cfg,
    output cal_pkg::n_cce_t    [cal_pkg::MaxCells-1:0]                       coreset_n_cce,
    output cal_pkg::set_sum_t  [cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] set_sum,
    output logic               [cal_pkg::MaxCells-1:0]                       active_bank,
    output logic                                                             busy,
    output logic               [   cal_pkg::CellW-1:0]                       busy_cell,
    output logic                                                             decide_valid,
    output logic                                                             decide_ok,
    output cal_pkg::refuse_e                                                 decide_reason,
    output logic                                                             int_req_valid,
    input  logic                                                             int_req_ready,
    output logic                                                             int_req_write,
    output logic               [   cal_pkg::CellW-1:0]                       int_req_cell,
    output logic                                                             int_req_shadow,
    output logic               [ cal_pkg::RowIdxW-1:0]                       int_req_row,
    output logic                                                             int_req_capture,
    input  logic                                                             int_rsp_valid,
    input  logic               [    cal_pkg::RowW-1:0]                       row_data,
    output logic                                                             list_clear,
    output logic                                                             list_row_valid,
    output logic                                                             list_row_class,
    output logic               [    cal_pkg::DciW-1:0]                       list_row_size0,
    output logic               [    cal_pkg::DciW-1:0]                       list_row_size1,
    input  logic                                                             list_overflow,
    input  logic                                                             list_busy
);

  import cal_pkg::*;
  import cal_bits_pkg::*;

  localparam logic [SetW-1:0] LastSet = SetW'(NumSets - 1);
  localparam logic [RowIdxW-1:0] LastRow = RowIdxW'(RowsPerBank - 1);

  typedef enum logic [2:0] {
    SwapIdle,
    SwapLookup,
    SwapCheck,
    SwapScan,
    SwapDrain,
    SwapCopyRead,
    SwapCopyWait,
    SwapCopyWrite
  } swap_state_e;

  swap_state_e             state;
  logic        [CellW-1:0] cell_q;
  logic                    take;

  assign swap_req_ready = init_done && (state == SwapIdle) && !apb_claim;
  assign take = swap_req_valid && swap_req_ready;
  assign busy = state != SwapIdle;
  assign busy_cell = cell_q;

  // New scheduling settings of the cell
  logic             pending_q;
  logic             new_scheduled_q;
  logic [CellW-1:0] new_sched_cell_q;
  logic [CellW-1:0] group_head_q;

  always_ff @(posedge clk) begin
    if (state == SwapLookup) begin
      pending_q        <= commit_pending[cell_q];
      new_scheduled_q  <= shadow_cfg[cell_q].scheduled;
      new_sched_cell_q <= shadow_cfg[cell_q].sched_cell;
      group_head_q     <= shadow_cfg[cell_q].scheduled ? shadow_cfg[cell_q].sched_cell : cell_q;
    end
  end

  // Scheduling rule and group members
  logic [MaxCells-1:0] schedules_cell;
  logic [MaxCells-1:0] in_group;
  logic                head_in_build;
  logic                scheduling_fail;

  always_comb begin
    for (int d = 0; d < MaxCells; d++) begin
      schedules_cell[d] = cell_cfg[d].configured && cell_cfg[d].scheduled
          && (cell_cfg[d].sched_cell == cell_q) && (CellW'(d) != cell_q);
      in_group[d] = (CellW'(d) != group_head_q) && ((CellW'(d) == cell_q)
          || (cell_cfg[d].configured && cell_cfg[d].scheduled
          && (cell_cfg[d].sched_cell == group_head_q)));
    end
  end

  assign head_in_build = int'(new_sched_cell_q) < Cfg.NumCells;
  assign scheduling_fail = new_scheduled_q && (!Cfg.CrossCarrier || (new_sched_cell_q == cell_q)
      || !head_in_build || !cell_cfg[new_sched_cell_q].configured
      || cell_cfg[new_sched_cell_q].scheduled || (|schedules_cell));

  // Group scan, the head's ten set rows first, then each other member's
  logic [MaxCells-1:0] members_left;
  logic [MaxCells-1:0] next_member;
  logic [   CellW-1:0] next_member_cell;
  logic                group_alone;
  logic [   CellW-1:0] scan_cell;
  logic                scan_is_new;
  logic                scan_members;
  logic [    SetW-1:0] scan_set;
  logic                cooldown;
  logic                grant;

  assign next_member = MaxCells'(lowest_onehot(scan_t'(members_left)));
  assign next_member_cell = CellW'(onehot_index(scan_t'(next_member)));

  logic [RowIdxW-1:0] copy_row;

  always_comb begin
    int_req_valid = 1'b0;
    int_req_write = 1'b0;
    int_req_cell = cell_q;
    int_req_shadow = 1'b0;
    int_req_row = copy_row;
    int_req_capture = 1'b0;
    unique case (state)
      SwapScan: begin
        int_req_valid = !cooldown;
        int_req_cell = scan_cell;
        int_req_shadow = scan_is_new;
        int_req_row = FirstSetRow + RowIdxW'(scan_set);
      end
      SwapCopyRead: begin
        int_req_valid   = 1'b1;
        int_req_capture = 1'b1;
      end
      SwapCopyWrite: begin
        int_req_valid  = 1'b1;
        int_req_write  = 1'b1;
        int_req_shadow = 1'b1;
      end
      default: ;
    endcase
  end

  assign grant = int_req_valid && int_req_ready;

  // Scan responses
  /* verilator lint_off UNUSEDSIGNAL */
  // The scan needs word 0 and the DCI sizes only
  set_row_t                   scan_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       rsp_members;
  logic                       rsp_is_new;
  logic     [       SetW-1:0] rsp_set;
  logic                       take_rsp;
  logic     [(1 << SetW)-1:0] head_enable;
  logic     [(1 << SetW)-1:0] head_class;
  set_sum_t [    NumSets-1:0] new_sum;

  assign scan_row = set_row_t'(row_data);
  assign take_rsp = int_rsp_valid && ((state == SwapScan) || (state == SwapDrain));

  always_ff @(posedge clk) begin
    if (grant && (state == SwapScan)) begin
      rsp_members <= scan_members;
      rsp_is_new  <= scan_is_new;
      rsp_set     <= scan_set;
    end
    if (take_rsp && !rsp_members) begin
      head_enable[rsp_set] <= scan_row.enable;
      head_class[rsp_set]  <= scan_row.scrambling_class;
    end
    if (take_rsp && rsp_is_new) begin
      new_sum[rsp_set] <= '{
          enable: scan_row.enable,
          common: scan_row.common,
          group_mask: scan_row.group_mask,
          prio: scan_row.prio,
          coreset: scan_row.coreset,
          scrambling_class: scan_row.scrambling_class
      };
    end
  end

  // The head's set k supplies the class, a member only joins where that set is enabled
  assign list_clear = take;
  assign list_row_valid = take_rsp && !group_alone && scan_row.enable
      && (!rsp_members || head_enable[rsp_set]);
  assign list_row_class = rsp_members ? head_class[rsp_set] : scan_row.scrambling_class;
  assign list_row_size0 = scan_row.dci_size0;
  assign list_row_size1 = scan_row.dci_size1;

  // Decision
  logic scan_done;
  logic check_decide;

  assign check_decide = (state == SwapCheck) && (!pending_q || scheduling_fail);
  assign scan_done = (state == SwapDrain) && !int_rsp_valid && !list_busy;
  assign decide_valid = (check_decide && pending_q) || scan_done;
  assign decide_ok = scan_done && !list_overflow;
  assign decide_reason = check_decide ? RefuseScheduling
      : list_overflow ? RefuseVariants : RefuseNone;

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= SwapIdle;
      cell_q         <= '0;
      members_left   <= '0;
      group_alone    <= 1'b0;
      scan_cell      <= '0;
      scan_is_new    <= 1'b0;
      scan_members   <= 1'b0;
      scan_set       <= '0;
      cooldown       <= 1'b0;
      copy_row       <= '0;
      swap_rsp_valid <= 1'b0;
      swap_rsp       <= '0;
    end else begin
      swap_rsp_valid <= 1'b0;
      cooldown       <= grant;

      unique case (state)
        SwapIdle: begin
          if (take) begin
            state  <= SwapLookup;
            cell_q <= swap_req.cell_index;
          end
        end
        SwapLookup: begin
          state <= SwapCheck;
        end
        SwapCheck: begin
          if (check_decide) begin
            state          <= SwapIdle;
            swap_rsp_valid <= 1'b1;
            swap_rsp       <= '{cell_index: cell_q, ok: 1'b0};
          end else begin
            state        <= SwapScan;
            members_left <= in_group;
            group_alone  <= !(|in_group);
            scan_cell    <= group_head_q;
            scan_is_new  <= group_head_q == cell_q;
            scan_members <= 1'b0;
            scan_set     <= '0;
          end
        end
        SwapScan: begin
          if (grant) begin
            scan_set <= scan_set + 1'b1;
            if (scan_set == LastSet) begin
              scan_set <= '0;
              if (|members_left) begin
                scan_cell    <= next_member_cell;
                scan_is_new  <= next_member_cell == cell_q;
                scan_members <= 1'b1;
                members_left <= members_left & ~next_member;
              end else begin
                state <= SwapDrain;
              end
            end
          end
        end
        SwapDrain: begin
          if (scan_done) begin
            state          <= list_overflow ? SwapIdle : SwapCopyRead;
            copy_row       <= '0;
            swap_rsp_valid <= 1'b1;
            swap_rsp       <= '{cell_index: cell_q, ok: !list_overflow};
          end
        end
        SwapCopyRead: begin
          if (grant) begin
            state <= SwapCopyWait;
          end
        end
        SwapCopyWait: begin
          if (int_rsp_valid) begin
            state <= SwapCopyWrite;
          end
        end
        SwapCopyWrite: begin
          if (grant) begin
            copy_row <= copy_row + 1'b1;
            state    <= (copy_row == LastRow) ? SwapIdle : SwapCopyRead;
          end
        end
        default: state <= SwapIdle;
      endcase
    end
  end

  // Active settings, summaries and banks
  for (genvar c = 0; c < MaxCells; c++) begin : g_active
    if (c < Cfg.NumCells) begin : g_cell
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cell_cfg[c]      <= '0;
          set_sum[c]       <= '0;
          active_bank[c]   <= 1'b0;
          coreset_n_cce[c] <= '0;
        end else if (decide_ok && (cell_q == CellW'(c))) begin
          cell_cfg[c]            <= shadow_cfg[c];
          cell_cfg[c].configured <= 1'b1;
          set_sum[c]             <= new_sum;
          active_bank[c]         <= !active_bank[c];
          coreset_n_cce[c]       <= pending_n_cce[c];
        end
      end
    end else begin : g_absent
      assign cell_cfg[c] = '0;
      assign set_sum[c] = '0;
      assign active_bank[c] = 1'b0;
      assign coreset_n_cce[c] = '0;
    end
  end

`ifndef SYNTHESIS
  // A swap asks for a cell that was pending when the request was raised
  logic [MaxCells-1:0] pending_before;
  logic                requested_before;

  always_ff @(posedge clk) begin
    pending_before   <= commit_pending;
    requested_before <= swap_req_valid;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_req_valid && !requested_before
                   |-> commit_pending[swap_req.cell_index]
                   || pending_before[swap_req.cell_index]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_req_valid && !swap_req_ready |=> swap_req_valid && $stable(
      swap_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   swap_req_valid |-> int'(swap_req.cell_index) < Cfg.NumCells);

  // One answer per request, and the cell stays pending until it
  assert property (@(posedge clk) disable iff (!rst_n) swap_rsp_valid |-> state != SwapLookup);
  assert property (@(posedge clk) disable iff (!rst_n)
                   busy && (state != SwapCopyRead) && (state != SwapCopyWait)
                   && (state != SwapCopyWrite) && (state != SwapLookup) && pending_q
                   |-> commit_pending[cell_q]);
  assert property (@(posedge clk) disable iff (!rst_n) decide_ok |-> decide_valid);
  assert property (@(posedge clk) disable iff (!rst_n) int_req_valid && !int_req_ready |=> $stable(
      {int_req_cell, int_req_row}
  ));
`endif

endmodule
