// Configuration store: APB registers, table RAM, commit validation and bank swap
//
// The APB front end, the validator and the swap unit share the table RAM through one internal
// port, and at most one of them owns it at a time. The calendar and the budget engine read the
// active bank ahead of that port. The validator and the swap unit also share the variant list,
// which is safe because a swap is never accepted while an APB access holds the engine.
module cal_cfg_store #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship,
    parameter type row_req_t = cal_pkg::row_req_t,
    parameter type row_rsp_t = cal_pkg::row_rsp_t,
    parameter type reg_req_t = cal_pkg::reg_req_t,
    parameter type reg_rsp_t = cal_pkg::reg_rsp_t
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic               [                 15:0]                       paddr,
    input  logic                                                             psel,
    input  logic                                                             penable,
    input  logic                                                             pwrite,
    input  logic               [                 31:0]                       pwdata,
    input  logic               [                  3:0]                       pstrb,
    input  logic               [                  2:0]                       pprot,
    output logic               [                 31:0]                       prdata,
    output logic                                                             pready,
    output logic                                                             pslverr,
    output logic                                                             init_done,
    input  logic                                                             cal_row_req_valid,
    output logic                                                             cal_row_req_ready,
    input  row_req_t                                                         cal_row_req,
    output logic                                                             cal_row_rsp_valid,
    output row_rsp_t                                                         cal_row_rsp,
    input  logic                                                             bud_row_req_valid,
    output logic                                                             bud_row_req_ready,
    input  row_req_t                                                         bud_row_req,
    output logic                                                             bud_row_rsp_valid,
    output row_rsp_t                                                         bud_row_rsp,
    input  logic                                                             swap_req_valid,
    output logic                                                             swap_req_ready,
    input  cal_pkg::swap_req_t                                               swap_req,
    output logic                                                             swap_rsp_valid,
    output cal_pkg::swap_rsp_t                                               swap_rsp,
    output cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0]                       cell_cfg,
    output cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0]                       pending_cfg,
    output cal_pkg::n_cce_t    [cal_pkg::MaxCells-1:0]                       coreset_n_cce,
    output cal_pkg::set_sum_t  [cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] set_sum,
    output logic               [cal_pkg::MaxCells-1:0]                       cell_active,
    output logic               [cal_pkg::MaxCells-1:0]                       commit_pending,
    output logic               [  cal_pkg::EpochW-1:0]                       epoch,
    output logic               [  cal_pkg::StampW-1:0]                       deadline,
    output logic                                                             fb_req_valid,
    output reg_req_t                                                         fb_req,
    input  logic                                                             fb_rsp_valid,
    input  reg_rsp_t                                                         fb_rsp,
    output logic                                                             commit_refused_valid,
    output logic               [   cal_pkg::CellW-1:0]                       commit_refused_cell,
    output logic                                                             commit_refused_at_swap,
    output logic                                                             idle
);

  import cal_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */
  // APB4 protection attributes do not change any access
  logic [2:0] unused_pprot;
  assign unused_pprot = pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Shared state
  cell_cfg_t [MaxCells-1:0] shadow_cfg;
  logic      [MaxCells-1:0] shadow_numerology_high;
  logic      [MaxCells-1:0] active_bank;
  n_cce_t    [MaxCells-1:0] pending_n_cce;
  row_rsp_t                 row_data;

  // The shadow is frozen while a commit is pending, so the feedback unit can take its settings
  assign pending_cfg = shadow_cfg;

  // Internal RAM port
  logic                     int_req_valid;
  logic                     int_req_ready;
  logic                     int_req_write;
  logic      [   CellW-1:0] int_req_cell;
  logic                     int_req_shadow;
  logic      [ RowIdxW-1:0] int_req_row;
  logic                     int_req_capture;
  logic                     int_req_merge;
  logic                     int_rsp_valid;

  logic                     apb_req_valid;
  logic                     apb_req_write;
  logic      [   CellW-1:0] apb_req_cell;
  logic      [ RowIdxW-1:0] apb_req_row;
  logic                     apb_req_capture;
  logic      [         1:0] apb_req_word;
  logic      [        31:0] apb_req_wdata;
  logic      [         3:0] apb_req_strb;

  logic                     val_req_valid;
  logic      [   CellW-1:0] val_req_cell;
  logic      [ RowIdxW-1:0] val_req_row;

  logic                     swap_int_valid;
  logic                     swap_int_write;
  logic      [   CellW-1:0] swap_int_cell;
  logic                     swap_int_shadow;
  logic      [ RowIdxW-1:0] swap_int_row;
  logic                     swap_int_capture;

  // Swap unit
  logic                     swap_busy;
  logic      [   CellW-1:0] swap_cell;
  logic                     swap_decide_valid;
  logic                     swap_decide_ok;
  refuse_e                  swap_decide_reason;
  logic                     apb_claim;

  // Validator
  logic                     validate_start;
  logic      [   CellW-1:0] validate_cell;
  logic                     validate_busy;
  logic                     validate_done;
  refuse_e                  validate_reason;

  // Variant list
  logic                     list_clear;
  logic                     list_row_valid;
  logic                     list_row_class;
  logic      [    DciW-1:0] list_row_size0;
  logic      [    DciW-1:0] list_row_size1;
  logic                     list_overflow;
  logic                     list_busy;

  logic                     val_list_clear;
  logic                     val_list_valid;
  logic                     val_list_class;
  logic      [    DciW-1:0] val_list_size0;
  logic      [    DciW-1:0] val_list_size1;
  logic                     swap_list_clear;
  logic                     swap_list_valid;
  logic                     swap_list_class;
  logic      [    DciW-1:0] swap_list_size0;
  logic      [    DciW-1:0] swap_list_size1;

  logic                     table_idle;
  logic                     apb_idle;

  // Port owner, the swap unit first, then the validator, then APB
  always_comb begin
    if (swap_busy) begin
      int_req_valid   = swap_int_valid;
      int_req_write   = swap_int_write;
      int_req_cell    = swap_int_cell;
      int_req_shadow  = swap_int_shadow;
      int_req_row     = swap_int_row;
      int_req_capture = swap_int_capture;
      int_req_merge   = 1'b0;
    end else if (validate_busy) begin
      int_req_valid   = val_req_valid;
      int_req_write   = 1'b0;
      int_req_cell    = val_req_cell;
      int_req_shadow  = 1'b1;
      int_req_row     = val_req_row;
      int_req_capture = 1'b0;
      int_req_merge   = 1'b0;
    end else begin
      int_req_valid   = apb_req_valid;
      int_req_write   = apb_req_write;
      int_req_cell    = apb_req_cell;
      int_req_shadow  = 1'b1;
      int_req_row     = apb_req_row;
      int_req_capture = apb_req_capture;
      int_req_merge   = 1'b1;
    end
  end

  assign list_clear = val_list_clear || swap_list_clear;
  assign list_row_valid = swap_busy ? swap_list_valid : val_list_valid;
  assign list_row_class = swap_busy ? swap_list_class : val_list_class;
  assign list_row_size0 = swap_busy ? swap_list_size0 : val_list_size0;
  assign list_row_size1 = swap_busy ? swap_list_size1 : val_list_size1;

  cal_store_apb #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_apb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .paddr                 (paddr),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .init_done             (init_done),
      .cell_cfg              (cell_cfg),
      .shadow_cfg            (shadow_cfg),
      .shadow_numerology_high(shadow_numerology_high),
      .cell_active           (cell_active),
      .commit_pending        (commit_pending),
      .epoch                 (epoch),
      .deadline              (deadline),
      .swap_busy             (swap_busy),
      .swap_cell             (swap_cell),
      .swap_decide_valid     (swap_decide_valid),
      .swap_decide_ok        (swap_decide_ok),
      .swap_decide_reason    (swap_decide_reason),
      .apb_claim             (apb_claim),
      .int_req_valid         (apb_req_valid),
      .int_req_ready         (int_req_ready && !swap_busy && !validate_busy),
      .int_req_write         (apb_req_write),
      .int_req_cell          (apb_req_cell),
      .int_req_row           (apb_req_row),
      .int_req_capture       (apb_req_capture),
      .int_req_word          (apb_req_word),
      .int_req_wdata         (apb_req_wdata),
      .int_req_strb          (apb_req_strb),
      .int_rsp_valid         (int_rsp_valid),
      .row_data              (row_data),
      .validate_start        (validate_start),
      .validate_cell         (validate_cell),
      .validate_done         (validate_done),
      .validate_reason       (validate_reason),
      .fb_req_valid          (fb_req_valid),
      .fb_req                (fb_req),
      .fb_rsp_valid          (fb_rsp_valid),
      .fb_rsp                (fb_rsp),
      .commit_refused_valid  (commit_refused_valid),
      .commit_refused_cell   (commit_refused_cell),
      .commit_refused_at_swap(commit_refused_at_swap),
      .idle                  (apb_idle)
  );

  cal_store_validate u_validate (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start                 (validate_start),
      .start_cell            (validate_cell),
      .shadow_cfg            (shadow_cfg),
      .shadow_numerology_high(shadow_numerology_high),
      .int_req_valid         (val_req_valid),
      .int_req_ready         (int_req_ready && !swap_busy),
      .int_req_cell          (val_req_cell),
      .int_req_row           (val_req_row),
      .int_rsp_valid         (int_rsp_valid),
      .row_data              (row_data),
      .list_clear            (val_list_clear),
      .list_row_valid        (val_list_valid),
      .list_row_class        (val_list_class),
      .list_row_size0        (val_list_size0),
      .list_row_size1        (val_list_size1),
      .list_overflow         (list_overflow),
      .list_busy             (list_busy),
      .busy                  (validate_busy),
      .done_valid            (validate_done),
      .done_reason           (validate_reason),
      .pending_n_cce         (pending_n_cce)
  );

  cal_store_swap #(
      .Cfg(Cfg)
  ) u_swap (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .apb_claim      (apb_claim),
      .swap_req_valid (swap_req_valid),
      .swap_req_ready (swap_req_ready),
      .swap_req       (swap_req),
      .swap_rsp_valid (swap_rsp_valid),
      .swap_rsp       (swap_rsp),
      .commit_pending (commit_pending),
      .shadow_cfg     (shadow_cfg),
      .pending_n_cce  (pending_n_cce),
      .cell_cfg       (cell_cfg),
      .coreset_n_cce  (coreset_n_cce),
      .set_sum        (set_sum),
      .active_bank    (active_bank),
      .busy           (swap_busy),
      .busy_cell      (swap_cell),
      .decide_valid   (swap_decide_valid),
      .decide_ok      (swap_decide_ok),
      .decide_reason  (swap_decide_reason),
      .int_req_valid  (swap_int_valid),
      .int_req_ready  (int_req_ready),
      .int_req_write  (swap_int_write),
      .int_req_cell   (swap_int_cell),
      .int_req_shadow (swap_int_shadow),
      .int_req_row    (swap_int_row),
      .int_req_capture(swap_int_capture),
      .int_rsp_valid  (int_rsp_valid),
      .row_data       (row_data),
      .list_clear     (swap_list_clear),
      .list_row_valid (swap_list_valid),
      .list_row_class (swap_list_class),
      .list_row_size0 (swap_list_size0),
      .list_row_size1 (swap_list_size1),
      .list_overflow  (list_overflow),
      .list_busy      (list_busy)
  );

  cal_store_variants u_variants (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (list_clear),
      .row_valid(list_row_valid),
      .row_class(list_row_class),
      .row_size0(list_row_size0),
      .row_size1(list_row_size1),
      .overflow (list_overflow),
      .busy     (list_busy)
  );

  cal_store_table #(
      .Cfg      (Cfg),
      .row_req_t(row_req_t),
      .row_rsp_t(row_rsp_t)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .cal_row_req_valid(cal_row_req_valid),
      .cal_row_req_ready(cal_row_req_ready),
      .cal_row_req      (cal_row_req),
      .cal_row_rsp_valid(cal_row_rsp_valid),
      .bud_row_req_valid(bud_row_req_valid),
      .bud_row_req_ready(bud_row_req_ready),
      .bud_row_req      (bud_row_req),
      .bud_row_rsp_valid(bud_row_rsp_valid),
      .row_data         (row_data),
      .active_bank      (active_bank),
      .int_req_valid    (int_req_valid),
      .int_req_ready    (int_req_ready),
      .int_req_write    (int_req_write),
      .int_req_cell     (int_req_cell),
      .int_req_shadow   (int_req_shadow),
      .int_req_row      (int_req_row),
      .int_req_capture  (int_req_capture),
      .int_req_merge    (int_req_merge),
      .int_req_word     (apb_req_word),
      .int_req_wdata    (apb_req_wdata),
      .int_req_strb     (apb_req_strb),
      .int_rsp_valid    (int_rsp_valid),
      .idle             (table_idle)
  );

  assign cal_row_rsp = row_data;
  assign bud_row_rsp = row_data;

  assign idle = table_idle && apb_idle && !validate_busy && !swap_busy && !swap_rsp_valid
      && !swap_req_valid;

`ifndef SYNTHESIS
  // One owner of the internal port
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {swap_int_valid, val_req_valid, apb_req_valid}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(swap_busy && validate_busy));
  assert property (@(posedge clk) disable iff (!rst_n) swap_req_valid && swap_req_ready
                   |-> !validate_busy && !apb_claim);

  // No table write lands in the shadow of a pending cell
  assert property (@(posedge clk) disable iff (!rst_n)
                   int_req_valid && int_req_ready && int_req_write && int_req_shadow
                   |-> !commit_pending[int_req_cell]);

  // The swap answers only for a cell it took
  assert property (@(posedge clk) disable iff (!rst_n) swap_rsp_valid |-> !$past(swap_rsp_valid));

  // Nothing leaves the store before the start-up clear is done
  assert property (@(posedge clk) disable iff (!rst_n)
                   !init_done |-> !pready && !cal_row_req_ready && !bud_row_req_ready
                   && !swap_req_ready);
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> init_done);
`endif

endmodule
