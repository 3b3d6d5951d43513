// Checks of one CCE of one occasion, the bitmap counterpart of cal_formal_node
module cal_formal_cce
  import cal_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic     [OccW-1:0] occasion,
    input logic     [CceW-1:0] cce,
    input logic                plan_start,
    input logic                carrier_start,
    input logic                cand_fire,
    input cand_t               cand,
    input logic                cand_take,
    output logic               local_new,
    input logic                entry_valid,
    input entry_t              entry,
    input logic                undo_fire,
    input undo_t               undo,
    input logic                set_end_valid,
    input set_end_t            set_end,
    input logic                set_end_carrier,
    input logic                set_kept,
    input logic                snap_take,
    input logic                replay_end,
    input logic                rollback_check,
    input logic                tracker_idle,
    input logic                tracker_bit
);

  // Offset of the CCE from a start, or out of range
  function automatic logic covers(logic [CceW-1:0] first, logic [15:0] bits);
    logic [CceW-1:0] offset;
    offset = cce - first;
    return cce >= first && offset < CceW'(16) && bits[offset[3:0]];
  endfunction

  logic in_cand;
  logic in_entry;
  logic in_undo;

  assign in_cand = cand_fire && !cand.set_end && cand.occasion == occasion && covers(
      cand.start, 16'((17'd1 << level_size(cand.level)) - 1'b1)
  );
  assign in_entry = entry_valid && entry.occasion == occasion && covers(
      entry.start, entry.cce_delta
  );
  assign in_undo = undo_fire && undo.occasion == occasion && covers(undo.start, undo.cce_delta);

  logic [1:0][NumSets-1:0] cand_sets;
  logic local_seen;
  logic written;
  logic snap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_sets <= '0;
      written <= 1'b0;
      snap <= 1'b0;
    end else begin
      if (plan_start) begin
        cand_sets <= '0;
        written   <= 1'b0;
      end else begin
        if (in_cand) begin
          cand_sets[cand.carrier[0]][cand.set] <= 1'b1;
        end
        if (in_entry) begin
          written <= 1'b1;
        end else if (in_undo) begin
          written <= 1'b0;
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

  logic new_at_write;
  logic from_own_set;
  logic kept_complete;
  logic undo_written;
  logic map_matches;
  logic undo_new;
  logic replay_exact;
  logic rollback_exact;

  assign new_at_write = !in_entry || !written;
  assign from_own_set = !in_entry || cand_sets[entry.carrier[0]][entry.set];
  assign kept_complete = !(set_end_valid && set_kept && cand_sets[set_end_carrier][set_end.set])
      || written;
  assign undo_written = !in_undo || written;
  assign map_matches = !tracker_idle || tracker_bit == written;
  assign undo_new = !in_undo || !snap;
  assign replay_exact = !replay_end || written == snap;
  assign rollback_exact = !rollback_check || tracker_bit == snap;

  // The proof takes each check as an immediate assertion, the simulation as a concurrent one
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p4_new_at_write : assert (new_at_write);
      p4_from_own_set : assert (from_own_set);
      p4_kept_complete : assert (kept_complete);
      p3_undo_written : assert (undo_written);
      p3_undo_new : assert (undo_new);
      p3_replay_exact : assert (replay_exact);
      p3_map_matches : assert (map_matches);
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
  p3_undo_written :
  assert property (@(posedge clk) disable iff (!rst_n) in_undo |-> written);
  p3_undo_new :
  assert property (@(posedge clk) disable iff (!rst_n) in_undo |-> !snap);
  p3_replay_exact :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end |-> written == snap);
  p3_map_matches :
  assert property (@(posedge clk) disable iff (!rst_n) tracker_idle |-> tracker_bit == written);
  p3_rollback_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rollback_check |-> tracker_bit == snap);
`endif

endmodule
