// Pending list: entries on trial, admitted entries for the emitter, and the rollback replay
module cal_budget_pending #(
    parameter cal_pkg::cal_cfg_t Cfg        = cal_pkg::CfgFlagship,
    parameter int unsigned       RoomMargin = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                entry_valid,
    input  cal_pkg::entry_t                     entry,
    input  logic                                admit,
    input  logic                                end_write,
    input  logic            [cal_pkg::TagW-1:0] end_tag,
    output logic                                end_space,
    input  logic                                replay_start,
    output logic                                replay_done,
    output logic                                undo_valid,
    input  logic                                undo_ready,
    output cal_pkg::undo_t                      undo,
    output logic                                pend_valid,
    input  logic                                pend_ready,
    output cal_pkg::entry_t                     pend,
    output logic                                room,
    output logic                                empty
);

  import cal_pkg::*;

  localparam int unsigned Depth = Cfg.PendingDepth;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);

  // Pointers with a wrap bit
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] admit_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [PtrW-1:0] replay_ptr;
  logic [PtrW-1:0] used;
  logic replaying;

  assign used = write_ptr - read_ptr;

  // Write port
  logic   write_enable;
  entry_t write_data;

  assign write_enable = entry_valid || end_write;

  always_comb begin
    if (end_write) begin
      write_data = '0;
      write_data.plan_end = 1'b1;
      write_data.tag = end_tag;
    end else begin
      write_data = entry;
    end
  end

  // Read port, the replay first
  logic replay_issue;
  logic pend_issue;
  logic read_enable;
  logic [AddrW-1:0] read_addr;
  logic [EntryW-1:0] read_data;
  logic read_valid;
  logic read_replay;
  logic [CreditW-1:0] pend_credit;
  logic [CreditW-1:0] replay_credit;
  logic pend_pop;
  logic undo_pop;

  assign replay_issue = replaying && replay_ptr != write_ptr && replay_credit != CreditW'(OutDepth);
  assign pend_issue = !replaying && read_ptr != admit_ptr && pend_credit != CreditW'(OutDepth);
  assign read_enable = replay_issue || pend_issue;
  assign read_addr = replaying ? replay_ptr[AddrW-1:0] : read_ptr[AddrW-1:0];
  assign replay_done = replaying && replay_ptr == write_ptr && replay_credit == '0;
  assign pend_pop = pend_valid && pend_ready;
  assign undo_pop = undo_valid && undo_ready;

  cal_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .rdata       (read_data),
      .write_enable(write_enable),
      .write_addr  (write_ptr[AddrW-1:0]),
      .wdata       (write_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      admit_ptr <= '0;
      read_ptr <= '0;
      replay_ptr <= '0;
      replaying <= 1'b0;
      read_valid <= 1'b0;
      read_replay <= 1'b0;
      pend_credit <= '0;
      replay_credit <= '0;
      room <= 1'b0;
      end_space <= 1'b0;
    end else begin
      if (write_enable) begin
        write_ptr <= write_ptr + 1'b1;
      end else if (replay_done) begin
        write_ptr <= admit_ptr;
      end

      // Common entries and the plan end are admitted as written
      if ((entry_valid && entry.common) || end_write) begin
        admit_ptr <= write_ptr + 1'b1;
      end else if (admit) begin
        admit_ptr <= write_ptr;
      end

      if (pend_issue) begin
        read_ptr <= read_ptr + 1'b1;
      end

      if (replay_start) begin
        replaying  <= 1'b1;
        replay_ptr <= admit_ptr;
      end else if (replay_done) begin
        replaying <= 1'b0;
      end else if (replay_issue) begin
        replay_ptr <= replay_ptr + 1'b1;
      end

      read_valid <= read_enable;
      read_replay <= replay_issue;
      pend_credit <= pend_credit + CreditW'(pend_issue) - CreditW'(pend_pop);
      replay_credit <= replay_credit + CreditW'(replay_issue) - CreditW'(undo_pop);
      room <= used <= PtrW'(Depth - RoomMargin);
      // One cycle old, which is safe because only the plan-end entry is written while it is used
      end_space <= used != PtrW'(Depth);
    end
  end

  // Output queues, sized so a read can issue in every cycle, each followed by an output register
  entry_t read_entry;
  undo_t  read_undo;
  logic   pend_in_ready;
  logic   undo_in_ready;
  logic   pend_empty;
  logic   undo_empty;
  logic   pend_queue_valid;
  logic   pend_queue_ready;
  entry_t pend_queue_data;
  logic   undo_queue_valid;
  logic   undo_queue_ready;
  undo_t  undo_queue_data;

  assign read_entry = entry_t'(read_data);
  assign read_undo.occasion = read_entry.occasion;
  assign read_undo.level = read_entry.level;
  assign read_undo.start = read_entry.start;
  assign read_undo.vids = read_entry.vids;
  assign read_undo.cce_delta = read_entry.cce_delta;

  cal_fifo #(
      .data_t(entry_t),
      .Depth (OutDepth)
  ) u_pend_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid && !read_replay),
      .in_ready (pend_in_ready),
      .in_data  (read_entry),
      .out_valid(pend_queue_valid),
      .out_ready(pend_queue_ready),
      .out_data (pend_queue_data),
      .empty    (pend_empty)
  );

  cal_fifo #(
      .data_t(undo_t),
      .Depth (OutDepth)
  ) u_undo_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid && read_replay),
      .in_ready (undo_in_ready),
      .in_data  (read_undo),
      .out_valid(undo_queue_valid),
      .out_ready(undo_queue_ready),
      .out_data (undo_queue_data),
      .empty    (undo_empty)
  );

  assign pend_queue_ready = !pend_valid || pend_ready;
  assign undo_queue_ready = !undo_valid || undo_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      undo_valid <= 1'b0;
    end else begin
      if (pend_queue_ready) begin
        pend_valid <= pend_queue_valid;
      end
      if (undo_queue_ready) begin
        undo_valid <= undo_queue_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pend_queue_valid && pend_queue_ready) begin
      pend <= pend_queue_data;
    end
    if (undo_queue_valid && undo_queue_ready) begin
      undo <= undo_queue_data;
    end
  end

  assign empty = write_ptr == read_ptr && pend_credit == '0 && replay_credit == '0 && !replaying;

`ifndef SYNTHESIS
  // Pointer order: read, admitted, write
  assert property (@(posedge clk) disable iff (!rst_n) used <= PtrW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n)
                   admit_ptr - read_ptr <= write_ptr - read_ptr);
  assert property (@(posedge clk) disable iff (!rst_n)
                   replaying |-> replay_ptr - admit_ptr <= write_ptr - admit_ptr);

  // The list never overflows, and the plan end only lands with space
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> used < PtrW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) end_write |-> used < PtrW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_valid && end_write));

  // Common entries never sit behind entries on trial
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_valid && entry.common |-> admit_ptr == write_ptr);

  // No new entries or admissions during a replay
  assert property (@(posedge clk) disable iff (!rst_n) replay_start |-> !replaying);
  assert property (@(posedge clk) disable iff (!rst_n)
                   replaying |-> !entry_valid && !admit && !end_write);

  // Credits keep the output queues from refusing a read
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_valid && !read_replay |-> pend_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && read_replay |-> undo_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   pend_credit == '0 |-> pend_empty && !pend_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_credit == '0 |-> undo_empty && !undo_valid);

  // Output handshakes
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid && !pend_ready |=> pend_valid);
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid && !pend_ready |=> $stable(pend));
  assert property (@(posedge clk) disable iff (!rst_n) undo_valid && !undo_ready |=> undo_valid);
  assert property (@(posedge clk) disable iff (!rst_n) undo_valid && !undo_ready |=> $stable(undo));

  // Test plan cover point: the list is within the tracker's margin of full, so room drops
  cov_pending_full: cover property (@(posedge clk) disable iff (!rst_n)
      used > PtrW'(Depth - RoomMargin));
`endif

endmodule
