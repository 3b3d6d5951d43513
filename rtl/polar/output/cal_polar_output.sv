// Polar decoder response entries, sent in request order
//
// The search allocates the two entries in turn, one per job in request order, and fills each
// one when the job's outcome is known. Entries leave in allocation order, each once filled, so a
// job that is filled early waits behind an older one still decoding.
module cal_polar_output #(
    parameter type rsp_t = cal_polar_pkg::rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Allocation in request order, entry index valid with alloc_ready
    input  logic alloc_valid,
    output logic alloc_ready,
    output logic alloc_entry,

    // Fill of an allocated entry
    input logic fill_valid,
    input logic fill_entry,
    input rsp_t fill_rsp,

    // Responses
    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp,

    output logic idle
);

  import cal_polar_pkg::*;

  logic [NumEntries-1:0] used;
  logic [NumEntries-1:0] filled;
  rsp_t [NumEntries-1:0] entry_rsp;
  logic                  alloc_pointer;
  logic                  send_pointer;
  logic                  allocate;
  logic                  send;

  assign alloc_ready = !used[alloc_pointer];
  assign alloc_entry = alloc_pointer;
  assign allocate = alloc_valid && alloc_ready;

  assign rsp_valid = used[send_pointer] && filled[send_pointer];
  assign rsp = entry_rsp[send_pointer];
  assign send = rsp_valid && rsp_ready;

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used          <= '0;
      filled        <= '0;
      alloc_pointer <= 1'b0;
      send_pointer  <= 1'b0;
    end else begin
      if (send) begin
        used[send_pointer]   <= 1'b0;
        filled[send_pointer] <= 1'b0;
        send_pointer         <= !send_pointer;
      end
      if (allocate) begin
        used[alloc_pointer] <= 1'b1;
        alloc_pointer       <= !alloc_pointer;
      end
      if (fill_valid) begin
        filled[fill_entry] <= 1'b1;
      end
    end
  end

  // Response storage
  always_ff @(posedge clk) begin
    if (fill_valid) begin
      entry_rsp[fill_entry] <= fill_rsp;
    end
  end

  assign idle = !(|used);

`ifndef SYNTHESIS
  // Response handshake
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> $stable(rsp));

  // Allocation handshake held until taken
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && !alloc_ready |=> alloc_valid);

  // A fill lands in an entry allocated before or in the same cycle, and only once
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_valid |-> used[fill_entry] || (allocate && alloc_entry == fill_entry));
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> !filled[fill_entry]);

  // Entries are used in a ring: the used ones are those from the send pointer on
  assert property (@(posedge clk) disable iff (!rst_n) filled == (filled & used));
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_pointer == send_pointer |-> used == '0 || used == '1);
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_pointer != send_pointer |-> used[send_pointer] && !used[alloc_pointer]);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({alloc_ready, rsp_valid, idle}));

  // Both entries filled while the response is held
  cov_entries_full :
  cover property (@(posedge clk) disable iff (!rst_n) &filled && rsp_valid && !rsp_ready);
`endif

endmodule
