// Commit validation of one cell's shadow
//
// We latch the cell's shadow settings, then read its three CORESET rows and ten set rows from the
// shadow bank, at most one every other cycle so that the variant list keeps up. Each rule sets its
// bit in a failure vector. Once every row is in we count the occasion bitmap, and the done pulse
// carries the lowest failing code, or RefuseNone when the shadow passes.
module cal_store_validate (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,
    input  logic               [   cal_pkg::CellW-1:0] start_cell,
    input  cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0] shadow_cfg,
    input  logic               [cal_pkg::MaxCells-1:0] shadow_numerology_high,
    output logic                                       int_req_valid,
    input  logic                                       int_req_ready,
    output logic               [   cal_pkg::CellW-1:0] int_req_cell,
    output logic               [ cal_pkg::RowIdxW-1:0] int_req_row,
    input  logic                                       int_rsp_valid,
    input  logic               [    cal_pkg::RowW-1:0] row_data,
    output logic                                       list_clear,
    output logic                                       list_row_valid,
    output logic                                       list_row_class,
    output logic               [    cal_pkg::DciW-1:0] list_row_size0,
    output logic               [    cal_pkg::DciW-1:0] list_row_size1,
    input  logic                                       list_overflow,
    input  logic                                       list_busy,
    output logic                                       busy,
    output logic                                       done_valid,
    output cal_pkg::refuse_e                           done_reason,
    output cal_pkg::n_cce_t    [cal_pkg::MaxCells-1:0] pending_n_cce
);

  import cal_pkg::*;

  localparam int unsigned NumSymbols = 14;
  localparam int unsigned NumCoresetIds = 1 << CoresetW;
  localparam int unsigned OccCountW = $clog2(NumCoresetIds * NumSymbols + 1);
  localparam int unsigned NumCodes = 16;
  localparam logic [RowIdxW-1:0] LastRow = RowIdxW'(RowsPerBank - 1);
  localparam logic [PeriodW-1:0] MaxPeriod = PeriodW'(MaxPeriodicity);
  localparam logic [CandLimitW-1:0] MaxCand = CandLimitW'(MaxCandLimit);
  localparam logic [CceCntW-1:0] MaxCce = CceCntW'(2048);
  localparam logic [MW-1:0] MaxM = MW'(8);
  localparam logic [NCceW-1:0] MaxNCce = NCceW'(256);

  typedef enum logic [2:0] {
    ValIdle,
    ValSettings,
    ValRows,
    ValDrain,
    ValCount,
    ValDecide
  } val_state_e;

  // Symbols that would run past the slot for a CORESET duration
  function automatic logic [NumSymbols-1:0] late_symbols(logic [1:0] duration);
    case (duration)
      2'd2:    return NumSymbols'(1) << (NumSymbols - 1);
      2'd3:    return NumSymbols'(3) << (NumSymbols - 2);
      default: return '0;
    endcase
  endfunction

  function automatic logic [3:0] popcount_symbols(logic [NumSymbols-1:0] bits);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < NumSymbols; i++) begin
      count = count + 4'(bits[i]);
    end
    return count;
  endfunction

  val_state_e                              state;
  logic       [      CellW-1:0]            cell_q;

  // Settings operands
  logic                                    numerology_high_q;
  logic       [ CandLimitW-1:0]            cand_limit_q;
  logic       [    CceCntW-1:0]            cce_limit_q;
  logic       [      HashW-1:0]            hash_d_q;
  logic       [NumCoresets-1:0][HashW-1:0] hash_a_q;

  always_ff @(posedge clk) begin
    if (start) begin
      numerology_high_q <= shadow_numerology_high[start_cell];
      cand_limit_q      <= shadow_cfg[start_cell].cand_limit;
      cce_limit_q       <= shadow_cfg[start_cell].cce_limit;
      hash_d_q          <= shadow_cfg[start_cell].hash_d;
      hash_a_q          <= shadow_cfg[start_cell].hash_a;
    end
  end

  // Row reads
  logic [RowIdxW-1:0] issue_row;
  logic               issue_done;
  logic               cooldown;
  logic               grant;
  logic [RowIdxW-1:0] rsp_row;
  logic               take_rsp;

  assign int_req_valid = (state == ValRows) && !issue_done && !cooldown;
  assign int_req_cell = cell_q;
  assign int_req_row = issue_row;
  assign grant = int_req_valid && int_req_ready;
  assign take_rsp = int_rsp_valid && (state == ValRows);

  // Row stage
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved and planning-only fields of a row are not checked
  set_row_t     set_row;
  coreset_row_t coreset_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign set_row = set_row_t'(row_data);
  assign coreset_row = coreset_row_t'(row_data);

  logic                          stage_valid;
  logic                          stage_is_set;
  logic [  CoresetW-1:0]         stage_index;
  logic                          set_enable_q;
  logic                          set_common_q;
  logic                          set_class_q;
  logic [      SetW-1:0]         set_prio_q;
  logic [  CoresetW-1:0]         set_coreset_q;
  logic [NumSymbols-1:0]         set_symbols_q;
  logic [   PeriodW-1:0]         set_period_q;
  logic [   PeriodW-1:0]         set_offset_q;
  logic [   PeriodW-1:0]         set_duration_q;
  logic [      DciW-1:0]         set_size0_q;
  logic [      DciW-1:0]         set_size1_q;
  logic [ NumLevels-1:0][MW-1:0] set_m_q;
  logic                          coreset_enable_q;
  logic [           1:0]         coreset_duration_q;
  logic [     NCceW-1:0]         coreset_n_cce_q;

  always_ff @(posedge clk) begin
    if (take_rsp && (rsp_row >= FirstSetRow)) begin
      set_enable_q   <= set_row.enable;
      set_common_q   <= set_row.common;
      set_class_q    <= set_row.scrambling_class;
      set_prio_q     <= set_row.prio;
      set_coreset_q  <= set_row.coreset;
      set_symbols_q  <= set_row.symbols;
      set_period_q   <= set_row.periodicity;
      set_offset_q   <= set_row.offset;
      set_duration_q <= set_row.duration;
      set_size0_q    <= set_row.dci_size0;
      set_size1_q    <= set_row.dci_size1;
      set_m_q        <= set_row.m;
    end
    if (take_rsp && (rsp_row < FirstSetRow)) begin
      coreset_enable_q   <= coreset_row.enable;
      coreset_duration_q <= coreset_row.duration;
      coreset_n_cce_q    <= coreset_row.n_cce;
    end
    if (take_rsp) begin
      stage_index <= CoresetW'(rsp_row);
    end
  end

  // N of each CORESET, kept until the cell's swap. A disabled CORESET keeps 0, so no Y is
  // ever reduced by an N that was not checked.
  always_ff @(posedge clk) begin
    for (int coreset = 0; coreset < NumCoresets; coreset++) begin
      if (stage_valid && !stage_is_set && stage_index == CoresetW'(coreset)) begin
        pending_n_cce[cell_q][coreset] <= coreset_enable_q ? coreset_n_cce_q : '0;
      end
    end
  end

  // Rule checks
  logic [NumCoresetIds-1:0]                 coreset_on;
  logic [NumCoresetIds-1:0][           1:0] coreset_duration;
  logic [NumCoresetIds-1:0][NumSymbols-1:0] occupied;
  logic [    (1<<SetW)-1:0]                 prio_seen;
  logic [     NumCodes-1:1]                 fail;
  logic [     NumCodes-1:1]                 row_fail;
  logic [     NumCodes-1:1]                 settings_fail;
  logic                                     set_checked;
  logic                                     coreset_checked;
  logic                                     m_too_big;

  assign set_checked = stage_valid && stage_is_set && set_enable_q;
  assign coreset_checked = stage_valid && !stage_is_set && coreset_enable_q;

  always_comb begin
    m_too_big = 1'b0;
    for (int level = 0; level < NumLevels; level++) begin
      m_too_big |= set_m_q[level] > MaxM;
    end
  end

  always_comb begin
    row_fail = '0;
    row_fail[RefusePeriodicity] = set_checked && (set_period_q == '0 || set_period_q > MaxPeriod);
    row_fail[RefuseOffset] = set_checked && (set_offset_q >= set_period_q);
    row_fail[RefuseDuration] = set_checked
        && (set_duration_q == '0 || set_duration_q > set_period_q);
    row_fail[RefuseM] = set_checked && m_too_big;
    row_fail[RefuseNCce] = coreset_checked && (coreset_n_cce_q == '0 || coreset_n_cce_q > MaxNCce);
    row_fail[RefuseSymbol] = set_checked &&
        |(set_symbols_q & late_symbols(coreset_duration[set_coreset_q]));
    row_fail[RefusePriority] = set_checked && !set_common_q && prio_seen[set_prio_q];
    row_fail[RefuseDciSize] = set_checked && (set_size0_q == '0);
    row_fail[RefuseCoreset] = (set_checked && !coreset_on[set_coreset_q])
        || (coreset_checked && coreset_duration_q == '0);
  end

  always_comb begin
    settings_fail = '0;
    settings_fail[RefuseNumerology] = numerology_high_q;
    settings_fail[RefuseLimit] = (cand_limit_q > MaxCand) || (cce_limit_q > MaxCce);
    settings_fail[RefuseHash] = (hash_d_q < HashW'(2)) || (hash_a_q[0] >= hash_d_q)
        || (hash_a_q[1] >= hash_d_q) || (hash_a_q[2] >= hash_d_q);
  end

  // Variants of each enabled set
  assign list_clear = start;
  assign list_row_valid = set_checked;
  assign list_row_class = set_class_q;
  assign list_row_size0 = set_size0_q;
  assign list_row_size1 = set_size1_q;

  // Occasion count and verdict
  logic    [ CoresetW-1:0] count_index;
  logic    [OccCountW-1:0] occasion_count;
  logic    [ NumCodes-1:1] final_fail;
  refuse_e                 verdict;

  always_comb begin
    final_fail = fail;
    final_fail[RefuseOccasions] = occasion_count > OccCountW'(MaxOccasions);
    final_fail[RefuseVariants] = list_overflow;
    verdict = RefuseNone;
    for (int code = NumCodes - 1; code >= 1; code--) begin
      if (final_fail[code]) begin
        verdict = refuse_e'(code);
      end
    end
  end

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= ValIdle;
      cell_q           <= '0;
      issue_row        <= '0;
      issue_done       <= 1'b0;
      cooldown         <= 1'b0;
      rsp_row          <= '0;
      stage_valid      <= 1'b0;
      stage_is_set     <= 1'b0;
      coreset_on       <= '0;
      coreset_duration <= '0;
      occupied         <= '0;
      prio_seen        <= '0;
      fail             <= '0;
      count_index      <= '0;
      occasion_count   <= '0;
      done_valid       <= 1'b0;
      done_reason      <= RefuseNone;
    end else begin
      done_valid  <= 1'b0;
      cooldown    <= grant;
      stage_valid <= take_rsp;
      if (take_rsp) begin
        stage_is_set <= rsp_row >= FirstSetRow;
      end

      // Row bookkeeping
      if (stage_valid && !stage_is_set) begin
        coreset_on[stage_index]       <= coreset_enable_q;
        coreset_duration[stage_index] <= coreset_duration_q;
      end
      if (set_checked) begin
        occupied[set_coreset_q] <= occupied[set_coreset_q] | set_symbols_q;
        if (!set_common_q) begin
          prio_seen[set_prio_q] <= 1'b1;
        end
      end
      fail <= fail | row_fail;

      unique case (state)
        ValIdle: begin
          if (start) begin
            state            <= ValSettings;
            cell_q           <= start_cell;
            issue_row        <= '0;
            issue_done       <= 1'b0;
            rsp_row          <= '0;
            coreset_on       <= '0;
            coreset_duration <= '0;
            occupied         <= '0;
            prio_seen        <= '0;
            fail             <= '0;
          end
        end
        ValSettings: begin
          fail  <= settings_fail;
          state <= ValRows;
        end
        ValRows: begin
          if (grant) begin
            issue_row  <= issue_row + 1'b1;
            issue_done <= issue_row == LastRow;
          end
          if (take_rsp) begin
            rsp_row <= rsp_row + 1'b1;
            if (rsp_row == LastRow) begin
              state <= ValDrain;
            end
          end
        end
        ValDrain: begin
          if (!stage_valid && !list_busy) begin
            state          <= ValCount;
            count_index    <= '0;
            occasion_count <= '0;
          end
        end
        ValCount: begin
          occasion_count <= occasion_count + OccCountW'(popcount_symbols(occupied[count_index]));
          count_index    <= count_index + 1'b1;
          if (count_index == CoresetW'(NumCoresetIds - 1)) begin
            state <= ValDecide;
          end
        end
        ValDecide: begin
          state       <= ValIdle;
          done_valid  <= 1'b1;
          done_reason <= verdict;
        end
        default: state <= ValIdle;
      endcase
    end
  end

  assign busy = (state != ValIdle) || done_valid;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ValIdle);
  assert property (@(posedge clk) disable iff (!rst_n) int_rsp_valid |-> !int_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == ValRows |-> int'(issue_row) <= RowsPerBank);
  assert property (@(posedge clk) disable iff (!rst_n)
                   int_req_valid && !int_req_ready |=> int_req_valid && $stable(
      int_req_row
  ));
`endif

endmodule
