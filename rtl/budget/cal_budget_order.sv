// Parts of the running plan and the order in which they are fetched
//
// A part is one set of the plan for one carrier. We work out every carrier's parts and the set
// order once the plan is accepted, then hand the parts out carrier by carrier, the scheduling
// cell's own carrier first, and within a carrier common sets by index and user-specific sets by
// priority. A drop of the carrier being fetched ends its parts at once.
module cal_budget_order #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                                                             start,
    input  logic               [cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] carrier_mask,
    input  logic               [   cal_pkg::CellW-1:0]                       plan_cell,
    input  logic               [   cal_pkg::CellW-1:0]                       run_carrier,
    input  logic                                                             stop,
    input  cal_pkg::cell_cfg_t [cal_pkg::MaxCells-1:0]                       cell_cfg,
    input  cal_pkg::set_sum_t  [cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] set_sum,
    input  logic                                                             fetch_idle,
    output logic                                                             next_valid,
    input  logic                                                             next_take,
    output logic               [    cal_pkg::SetW-1:0]                       next_set,
    output logic               [   cal_pkg::CellW-1:0]                       next_carrier,
    output logic               [cal_pkg::MaxCells-1:0]                       plan_carriers,
    output logic               [ cal_pkg::NumSets-1:0]                       run_parts,
    output logic               [    cal_pkg::SetW-1:0]                       part_count,
    output logic               [    cal_pkg::SetW-1:0]                       user_part_count,
    output logic                                                             busy
);

  import cal_pkg::*;
  import cal_bits_pkg::scan_t;
  import cal_bits_pkg::lowest_index;
  import cal_bits_pkg::onehot_index;

  localparam int unsigned NumCells = Cfg.NumCells;

  logic [MaxCells-1:0][NumSets-1:0] plan_mask;
  logic ordering;
  logic [NumSets-1:0] set_common;
  logic [NumSets-1:0][NumSets-1:0] ahead_next;
  logic [NumSets-1:0][NumSets-1:0] ahead;
  logic [MaxCells-1:0][NumSets-1:0] part_mask_next;
  logic [MaxCells-1:0][NumSets-1:0] part_mask;
  logic [MaxCells-1:0] carriers_next;
  logic [NumSets-1:0] remaining;
  logic [NumSets-1:0] first;

  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      set_common[set] = set_sum[plan_cell][set].common;
    end

    // ahead[set][other]: other is planned before set
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned other = 0; other < NumSets; other++) begin
        if (set_common[other]) begin
          ahead_next[set][other] = !set_common[set] || other < set;
        end else begin
          ahead_next[set][other] = !set_common[set]
              && set_sum[plan_cell][other].prio < set_sum[plan_cell][set].prio;
        end
      end
    end

    // A scheduled carrier joins only user-specific sets that its own cell has enabled
    for (int unsigned carrier = 0; carrier < MaxCells; carrier++) begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        if (carrier >= NumCells) begin
          part_mask_next[carrier][set] = 1'b0;
        end else if (CellW'(carrier) == plan_cell) begin
          part_mask_next[carrier][set] = plan_mask[carrier][set];
        end else begin
          part_mask_next[carrier][set] = Cfg.CrossCarrier && plan_mask[carrier][set]
              && !set_common[set] && cell_cfg[carrier].configured && cell_cfg[carrier].scheduled
              && cell_cfg[carrier].sched_cell == plan_cell && set_sum[carrier][set].enable;
        end
      end
      carriers_next[carrier] = part_mask_next[carrier] != '0;
    end

    for (int unsigned set = 0; set < NumSets; set++) begin
      first[set] = remaining[set] && !(|(remaining & ahead[set]));
    end

    run_parts = part_mask[run_carrier];
    part_count = SetW'($countones(run_parts));
    user_part_count = SetW'($countones(run_parts & ~set_common));
  end

  // Carriers left to fetch, the plan cell's own first
  logic [MaxCells-1:0] fetch_left;
  logic [CellW-1:0] fetch_carrier;
  logic [CellW-1:0] lowest_left;
  logic [CellW-1:0] advance_carrier;
  logic carrier_advance;
  logic fetch_dropped;

  assign lowest_left = CellW'(lowest_index(scan_t'(fetch_left[NumCells-1:0])));
  assign advance_carrier = fetch_left[plan_cell] ? plan_cell : lowest_left;
  assign carrier_advance = fetch_idle && remaining == '0 && fetch_left != '0;
  assign fetch_dropped = stop && fetch_carrier == run_carrier;

  assign next_valid = remaining != '0 && !fetch_dropped;
  assign next_set = SetW'(onehot_index(scan_t'(first)));
  assign next_carrier = fetch_carrier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_mask <= '0;
      ordering <= 1'b0;
      ahead <= '0;
      part_mask <= '0;
      plan_carriers <= '0;
      fetch_left <= '0;
      remaining <= '0;
    end else begin
      ordering <= start;
      if (start) begin
        plan_mask  <= carrier_mask;
        fetch_left <= '0;
        remaining  <= '0;
      end
      if (ordering) begin
        ahead <= ahead_next;
        part_mask <= part_mask_next;
        plan_carriers <= carriers_next;
        fetch_left <= carriers_next;
      end

      if (carrier_advance) begin
        remaining <= part_mask[advance_carrier];
        fetch_left[advance_carrier] <= 1'b0;
      end else if (fetch_dropped) begin
        remaining <= '0;
      end else if (next_take) begin
        remaining <= remaining & ~first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (carrier_advance) begin
      fetch_carrier <= advance_carrier;
    end
  end

  assign busy = ordering || fetch_left != '0 || remaining != '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) next_take |-> next_valid && fetch_idle);
  assert property (@(posedge clk) disable iff (!rst_n) next_valid |-> $onehot(first));
`endif

endmodule
