// Checks of one monitored candidate variant: occasion, level, start CCE and variant id
//
// We follow one (node, variant) item through the tracker and the pending list. Proving the checks
// for a free item in the proof, or for every item in simulation, covers the whole node table.
module cal_formal_node
  import cal_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic     [  OccW-1:0] occasion,
    input logic     [LevelW-1:0] level,
    input logic     [  CceW-1:0] start,
    input logic     [  VidW-1:0] vid,
    input logic                  plan_start,
    input logic                  carrier_start,
    input logic                  cand_fire,
    input cand_t                 cand,
    input logic                  cand_take,
    output logic                 local_new,
    input logic                  entry_valid,
    input entry_t                entry,
    input logic                  undo_fire,
    input undo_t                 undo,
    input logic                  set_end_valid,
    input set_end_t              set_end,
    input logic                  set_end_carrier,
    input logic                  set_kept,
    input logic                  snap_take,
    input logic                  replay_end,
    input logic                  rollback_check,
    input logic                  tracker_idle,
    input logic                  quiet,
    input logic                  pend_fire,
    input entry_t                pend,
    input logic                  tracker_bit
);

  localparam int unsigned OwedW = 3;

  logic in_cand;
  logic in_entry;
  logic in_undo;
  logic in_pend;

  assign in_cand = cand_fire && !cand.set_end && cand.occasion == occasion && cand.level == level
      && cand.start == start && cand.vids[vid];
  assign in_entry = entry_valid && entry.occasion == occasion && entry.level == level
      && entry.start == start && entry.vids[vid];
  assign in_undo = undo_fire && undo.occasion == occasion && undo.level == level
      && undo.start == start && undo.vids[vid];
  assign in_pend = pend_fire && !pend.plan_end && pend.occasion == occasion && pend.level == level
      && pend.start == start && pend.vids[vid];

  // Tracker side, per plan
  logic [1:0][NumSets-1:0] cand_sets;
  logic local_seen;
  logic written;
  logic trial;
  logic snap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_sets <= '0;
      written <= 1'b0;
      trial <= 1'b0;
      snap <= 1'b0;
    end else begin
      if (plan_start) begin
        cand_sets <= '0;
        written <= 1'b0;
        trial <= 1'b0;
      end else begin
        if (in_cand) begin
          cand_sets[cand.carrier[0]][cand.set] <= 1'b1;
        end
        if (in_entry) begin
          written <= 1'b1;
        end else if (in_undo) begin
          written <= 1'b0;
        end
        if (in_entry && !entry.common) begin
          trial <= 1'b1;
        end else if (set_end_valid) begin
          trial <= 1'b0;
        end
      end
      if (snap_take) begin
        snap <= plan_start ? 1'b0 : tracker_bit;
      end
    end
  end

  // What the current carrier has monitored so far, as the harness model accepts candidates
  assign local_new = in_cand && !local_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_seen <= 1'b0;
    end else if (plan_start || carrier_start) begin
      local_seen <= 1'b0;
    end else if (in_cand && cand_take) begin
      local_seen <= 1'b1;
    end
  end

  // Pending side: admissions not yet presented, and presentations in the current pend plan
  logic [OwedW-1:0] owed;
  logic pended;
  logic admitted;

  assign admitted = (in_entry && entry.common) || (set_end_valid && set_kept && trial);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed   <= '0;
      pended <= 1'b0;
    end else begin
      owed <= owed + OwedW'(admitted) - OwedW'(in_pend);
      if (pend_fire && pend.plan_end) begin
        pended <= 1'b0;
      end else if (in_pend) begin
        pended <= 1'b1;
      end
    end
  end

  // Checks
  logic new_at_write;
  logic from_own_set;
  logic kept_complete;
  logic undo_written;
  logic table_matches;
  logic undo_new;
  logic replay_exact;
  logic rollback_exact;
  logic pend_once;
  logic pend_owed;
  logic pend_complete;

  assign new_at_write = !in_entry || !written;
  assign from_own_set = !in_entry || cand_sets[entry.carrier[0]][entry.set];
  assign kept_complete = !(set_end_valid && set_kept && cand_sets[set_end_carrier][set_end.set])
      || written;
  assign undo_written = !in_undo || written;
  assign table_matches = !tracker_idle || tracker_bit == written;
  assign undo_new = !in_undo || !snap;
  assign replay_exact = !replay_end || written == snap;
  assign rollback_exact = !rollback_check || tracker_bit == snap;
  assign pend_once = !in_pend || !pended;
  assign pend_owed = !in_pend || owed != '0;
  assign pend_complete = !quiet || owed == '0;

  // The proof takes each check as an immediate assertion, the simulation as a concurrent one
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p4_new_at_write : assert (new_at_write);
      p4_from_own_set : assert (from_own_set);
      p4_kept_complete : assert (kept_complete);
      p4_pend_once : assert (pend_once);
      p4_pend_owed : assert (pend_owed);
      p4_pend_complete : assert (pend_complete);
      p4_pend_range : assert (owed != '1);
      p3_undo_written : assert (undo_written);
      p3_undo_new : assert (undo_new);
      p3_replay_exact : assert (replay_exact);
      p3_table_matches : assert (table_matches);
      p3_rollback_exact : assert (rollback_exact);
    end
  end
`else
  p4_new_at_write :
  assert property (@(posedge clk) disable iff (!rst_n) in_entry |-> !written);
  p4_from_own_set :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_entry |-> cand_sets[entry.carrier[0]][entry.set]);
  p4_kept_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
                   set_end_valid && set_kept && cand_sets[set_end_carrier][set_end.set]
                   |-> written);
  p4_pend_once :
  assert property (@(posedge clk) disable iff (!rst_n) in_pend |-> !pended);
  p4_pend_owed :
  assert property (@(posedge clk) disable iff (!rst_n) in_pend |-> owed != '0);
  p4_pend_complete :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> owed == '0);
  p4_pend_range :
  assert property (@(posedge clk) disable iff (!rst_n) owed != '1);
  p3_undo_written :
  assert property (@(posedge clk) disable iff (!rst_n) in_undo |-> written);
  p3_undo_new :
  assert property (@(posedge clk) disable iff (!rst_n) in_undo |-> !snap);
  p3_replay_exact :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end |-> written == snap);
  p3_table_matches :
  assert property (@(posedge clk) disable iff (!rst_n) tracker_idle |-> tracker_bit == written);
  p3_rollback_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rollback_check |-> tracker_bit == snap);
`endif

endmodule
