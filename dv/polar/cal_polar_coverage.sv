// Port-level covergroups of the polar decoder's test plan
module cal_polar_coverage (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_valid,
    input logic                  req_ready,
    input cal_polar_pkg::req_t   req,
    input logic                  llr_tvalid,
    input logic                  llr_tready,
    input logic                  llr_tlast,
    input logic           [15:0] llr_tuser,
    input logic                  rsp_valid,
    input logic                  rsp_ready,
    input cal_polar_pkg::rsp_t   rsp
);

  import cal_polar_pkg::*;

  // Without the std package imported where the groups are declared, Verilator stops with an
  // internal error on a covergroup in this testbench
  import std::*;

  // Every AL of an accepted request, and the codes above AL 16 that are request errors
  covergroup cg_requests;
    cp_al: coverpoint req.al_log2 {
      bins al[] = {[0 : 4]};
      bins invalid = {[5 : 7]};
    }
  endgroup

  // Every status of a response
  covergroup cg_responses;
    cp_status: coverpoint rsp.status {
      bins not_found = {StatusNotFound};
      bins found = {StatusFound};
      bins request_error = {StatusReqError};
      bins llr_error = {StatusLlrError};
    }
  endgroup

  // Index of the size found, and of every size skipped with K > E
  covergroup cg_found;
    cp_size_index: coverpoint rsp.size_index {bins index[] = {[0 : MaxSizes - 1]};}
  endgroup

  int unsigned skipped_index;

  covergroup cg_skipped;
    cp_size_index: coverpoint skipped_index {bins index[] = {[0 : MaxSizes - 1]};}
  endgroup

  // A response held while the inputs are blocked behind it
  covergroup cg_rsp_stalls;
    cp_req_blocked: coverpoint req_valid && !req_ready {bins blocked = {1'b1};}
    cp_llr_blocked: coverpoint llr_tvalid && !llr_tready {bins blocked = {1'b1};}
  endgroup

  // What a reset cuts. A packet is open after a beat without tlast, and a job waits in decode
  // once its packet has ended without its response.
  logic packet_open;
  logic decode_waiting;

  covergroup cg_resets;
    cp_packet: coverpoint packet_open {
      bins idle = {1'b0};
      bins cut = {1'b1};
    }
    cp_decode: coverpoint decode_waiting {
      bins idle = {1'b0};
      bins cut = {1'b1};
    }
  endgroup

  // Requests in order, each with its packet ended or not. The oldest request without a packet
  // takes the next packet whose first beat carries its id.
  typedef struct {
    logic [JobIdW-1:0] job_id;
    bit                has_packet;
  } pending_t;

  pending_t pending[$];
  logic [15:0] packet_id;

  function automatic bit any_packet_ended();
    foreach (pending[i]) if (pending[i].has_packet) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void packet_ended(logic [15:0] id);
    foreach (pending[i])
    if (!pending[i].has_packet) begin
      if (pending[i].job_id == id) pending[i].has_packet = 1'b1;
      return;
    end
  endfunction

  // Each group is built at its first sample, because Verilator writes garbage counts for a group
  // that was built but never sampled
  cg_requests requests;
  cg_responses responses;
  cg_found found;
  cg_skipped skipped;
  cg_rsp_stalls rsp_stalls;
  cg_resets resets;

  initial begin
    packet_open = 1'b0;
    decode_waiting = 1'b0;
  end

  always @(negedge rst_n) begin
    decode_waiting = any_packet_ended();
    if (resets == null) resets = new;
    resets.sample();
    pending.delete();
    packet_open = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        if (requests == null) requests = new;
        requests.sample();
        pending.push_back('{job_id: req.job_id, has_packet: 1'b0});
      end

      if (llr_tvalid && llr_tready) begin
        if (!packet_open) packet_id = llr_tuser;
        packet_open = !llr_tlast;
        if (llr_tlast) packet_ended(packet_id);
      end

      if (rsp_valid && !rsp_ready) begin
        if (rsp_stalls == null) rsp_stalls = new;
        rsp_stalls.sample();
      end

      if (rsp_valid && rsp_ready) begin
        if (responses == null) responses = new;
        responses.sample();
        if (rsp.status == StatusFound) begin
          if (found == null) found = new;
          found.sample();
        end
        for (int index = 0; index < MaxSizes; index++) begin
          if (rsp.sizes_skipped[index]) begin
            if (skipped == null) skipped = new;
            skipped_index = index;
            skipped.sample();
          end
        end
        if (pending.size() != 0) void'(pending.pop_front());
      end
    end
  end

endmodule
