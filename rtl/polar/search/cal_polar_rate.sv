// Polar decoder rate recovery and the two channel buffers
//
// One request fills one channel buffer from one job buffer, reading a word of eight soft bits a
// cycle. Under repetition we read the copies of each eight code positions back to back, so the
// sum is complete in the accumulator and every channel LLR is written once, clamped after the
// whole sum. Under puncturing and shortening the buffer is first filled with 0 or ChanMax, then
// each word lands on two aligned groups of four code bits through the sub-block deinterleaver.
module cal_polar_rate #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned LlrBits = Cfg.LlrBits,
    localparam int unsigned ChanBits = Cfg.ChanBits,
    localparam int unsigned BufferWidth = cal_polar_pkg::LlrsPerBeat * Cfg.LlrBits,
    localparam int unsigned RowLlrs = Cfg.PePerPath,
    localparam int unsigned RowW = cal_polar_pkg::MaxLogN - $clog2(Cfg.PePerPath)
) (
    input logic clk,
    input logic rst_n,

    // Requests from the search
    input  logic                     rate_valid,
    output logic                     rate_ready,
    input  cal_polar_pkg::rate_req_t rate_req,
    output logic                     rate_done,

    // Job buffer reads, data in the next cycle
    output logic                            jb_read,
    output logic                            jb_buffer,
    output logic [cal_polar_pkg::BeatW-1:0] jb_addr,
    input  logic [         BufferWidth-1:0] jb_rdata,

    // Channel reads of the core, two rows of one LLR per element, combinational
    input  logic                             chan_buffer,
    input  logic [   RowW-1:0]               chan_row_a,
    input  logic [   RowW-1:0]               chan_row_b,
    output logic [RowLlrs-1:0][ChanBits-1:0] chan_llr_a,
    output logic [RowLlrs-1:0][ChanBits-1:0] chan_llr_b,

    output logic idle
);

  import cal_polar_pkg::*;
  import cal_polar_tables_pkg::SubBlockPattern;

  localparam int unsigned GroupLlrs = 4;
  localparam int unsigned GroupW = $clog2(MaxN / GroupLlrs);
  localparam int unsigned UnitW = $clog2(MaxN / LlrsPerBeat);
  localparam int unsigned EW = $clog2(LlrsPerE << MaxLogAl) + 1;
  localparam int unsigned NW = MaxLogN + 1;
  localparam int unsigned SubBlockW = $clog2(SubBlocks);
  localparam int unsigned GroupShiftMin = $clog2(SubBlocks);
  // Up to four copies of an 8-bit soft bit under repetition
  localparam int unsigned SumW = LlrBits + 2;
  localparam int signed ChanMax = (1 << (ChanBits - 1)) - 1;
  localparam int unsigned BeatShift = $clog2(LlrsPerBeat);
  localparam int unsigned GroupShift = $clog2(GroupLlrs);
  localparam int unsigned AlIndexW = $clog2(MaxLogAl + 1);

  typedef enum logic [1:0] {
    StateIdle,
    StatePrepare,
    StateRun
  } state_e;

  // Aligned group of four code bits that group g of four circular-buffer positions maps to
  function automatic logic [GroupW-1:0] code_group(logic [GroupW-1:0] group,
                                                   logic [LogNW-1:0] log_n);
    logic [LogNW-1:0] shift;
    logic [SubBlockW-1:0] block;
    logic [GroupW-1:0] offset;
    shift  = log_n - LogNW'(GroupShiftMin + GroupShift);
    block  = SubBlockW'(group >> shift);
    offset = group & ((GroupW'(1) << shift) - 1'b1);
    return (GroupW'(SubBlockPattern[block]) << shift) | offset;
  endfunction

  state_e                 state;
  rate_req_t              request;
  logic      [ BeatW-1:0] beats;
  logic      [GroupW-1:0] group_offset;
  logic                   half_last;
  logic      [ BeatW-1:0] stride;
  logic      [ BeatW-1:0] beat;
  logic      [ UnitW-1:0] unit;
  logic      [ UnitW-1:0] last_unit;

  logic                   repetition;
  logic                   last_copy;
  logic                   last_issue;
  logic      [   BeatW:0] next_copy;
  logic                   issue;
  logic                   accept;
  logic      [GroupW-1:0] issue_group;
  logic                   issue_upper;

  assign accept = rate_valid && rate_ready;
  assign repetition = request.mode == ModeRepetition;
  assign issue = state == StateRun;
  assign next_copy = {1'b0, beat} + {1'b0, stride};

  always_comb begin
    if (repetition) begin
      last_copy   = next_copy >= {1'b0, beats};
      last_issue  = last_copy && unit == last_unit;
      issue_group = GroupW'({unit, 1'b0});
    end else begin
      last_copy   = 1'b1;
      last_issue  = beat == beats - 1'b1;
      issue_group = GroupW'({beat, 1'b0}) + group_offset;
    end
  end

  assign issue_upper = !(half_last && beat == beats - 1'b1);

  // Request and its sizes in beats and groups
  logic [EW-1:0] llrs;
  logic [NW-1:0] code_length;

  assign llrs = EW'(LlrsPerE) << request.al_log2[AlIndexW-1:0];
  assign code_length = NW'(1) << request.log_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= StateIdle;
      request      <= '0;
      beats        <= '0;
      group_offset <= '0;
      half_last    <= 1'b0;
      stride       <= '0;
      last_unit    <= '0;
      beat         <= '0;
      unit         <= '0;
    end else begin
      unique case (state)
        StateIdle: begin
          if (accept) begin
            request <= rate_req;
            state   <= StatePrepare;
          end
        end
        StatePrepare: begin
          beats     <= BeatW'((llrs + EW'(LlrsPerBeat - 1)) >> BeatShift);
          half_last <= llrs[GroupShift];
          stride    <= BeatW'(code_length >> BeatShift);
          last_unit <= UnitW'((code_length >> BeatShift) - 1'b1);
          if (request.mode == ModePuncturing) begin
            group_offset <= GroupW'((code_length - NW'(llrs)) >> GroupShift);
          end else begin
            group_offset <= '0;
          end
          beat  <= '0;
          unit  <= '0;
          state <= StateRun;
        end
        StateRun: begin
          if (last_issue) begin
            state <= StateIdle;
          end else if (!last_copy) begin
            beat <= BeatW'(next_copy);
          end else if (repetition) begin
            unit <= unit + 1'b1;
            beat <= BeatW'(unit) + 1'b1;
          end else begin
            beat <= beat + 1'b1;
          end
        end
        default: state <= StateIdle;
      endcase
    end
  end

  assign jb_read   = issue;
  assign jb_buffer = request.job_buffer;
  assign jb_addr   = beat;

  // Accumulate stage, data of the word read in the cycle before
  logic                             sum_valid;
  logic                             sum_first;
  logic                             sum_last;
  logic                             sum_final;
  logic                             sum_upper;
  logic [     GroupW-1:0]           sum_group;
  logic [LlrsPerBeat-1:0][SumW-1:0] sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      sum_first <= 1'b0;
      sum_last  <= 1'b0;
      sum_final <= 1'b0;
      sum_upper <= 1'b0;
      sum_group <= '0;
    end else begin
      sum_valid <= issue;
      if (issue) begin
        sum_first <= beat < stride || !repetition;
        sum_last  <= last_copy;
        sum_final <= last_issue;
        sum_upper <= issue_upper;
        sum_group <= issue_group;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int lane = 0; lane < LlrsPerBeat; lane++) begin
        sum[lane] <= (sum_first ? '0 : sum[lane]) + SumW'($signed(jb_rdata[lane*LlrBits+:LlrBits]));
      end
    end
  end

  // Write stage, clamped sums into two groups of four
  logic                   write_valid;
  logic                   write_final;
  logic                   write_upper;
  logic [1:0][GroupW-1:0] write_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_final <= 1'b0;
      write_upper <= 1'b0;
      write_group <= '0;
      rate_done   <= 1'b0;
    end else begin
      write_valid <= sum_valid && sum_last;
      rate_done   <= write_valid && write_final;
      if (sum_valid && sum_last) begin
        write_final    <= sum_final;
        write_upper    <= sum_upper;
        write_group[0] <= code_group(sum_group, request.log_n);
        write_group[1] <= code_group(sum_group + 1'b1, request.log_n);
      end
    end
  end

  logic [1:0][GroupLlrs-1:0][ChanBits-1:0] write_llr;

  always_comb begin
    for (int lane = 0; lane < LlrsPerBeat; lane++) begin
      if ($signed(sum[lane]) > SumW'(ChanMax)) begin
        write_llr[lane/GroupLlrs][lane%GroupLlrs] = ChanBits'(ChanMax);
      end else if ($signed(sum[lane]) < -$signed(SumW'(ChanMax))) begin
        write_llr[lane/GroupLlrs][lane%GroupLlrs] = ChanBits'(-ChanMax);
      end else begin
        write_llr[lane/GroupLlrs][lane%GroupLlrs] = sum[lane][ChanBits-1:0];
      end
    end
  end

  // Channel buffers
  logic                                                 clear;
  logic [      ChanBits-1:0]                            clear_value;
  logic [NumChanBuffers-1:0][RowLlrs-1:0][ChanBits-1:0] buffer_llr_a;
  logic [NumChanBuffers-1:0][RowLlrs-1:0][ChanBits-1:0] buffer_llr_b;

  assign clear = state == StatePrepare && !repetition;
  assign clear_value = request.mode == ModeShortening ? ChanBits'(ChanMax) : '0;

  for (genvar index = 0; index < NumChanBuffers; index++) begin : g_buffer
    logic       selected;
    logic [1:0] write;

    assign selected = request.chan_buffer == 1'(index);
    assign write = {write_valid && write_upper, write_valid} & {2{selected}};

    cal_polar_chan_buffer #(
        .Cfg(Cfg)
    ) u_buffer (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear && selected),
        .clear_value(clear_value),
        .write      (write),
        .write_group(write_group),
        .write_llr  (write_llr),
        .row_a      (chan_row_a),
        .row_b      (chan_row_b),
        .llr_a      (buffer_llr_a[index]),
        .llr_b      (buffer_llr_b[index])
    );
  end

  assign chan_llr_a = buffer_llr_a[chan_buffer];
  assign chan_llr_b = buffer_llr_b[chan_buffer];

  assign rate_ready = state == StateIdle && !sum_valid && !write_valid;
  assign idle = state == StateIdle && !sum_valid && !write_valid && !rate_done;

`ifndef SYNTHESIS
  // Request handshake and shape
  assert property (@(posedge clk) disable iff (!rst_n) rate_valid && !rate_ready |=> rate_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rate_valid && !rate_ready |=> $stable(
      rate_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept |-> rate_req.log_n >= LogNW'(GroupShiftMin + GroupShift)
                   && rate_req.log_n <= LogNW'(MaxLogN) && rate_req.mode != 2'd3
                   && rate_req.al_log2 <= LogAlW'(MaxLogAl));

  // Soft bits come in groups of four, and punctured lengths keep that alignment
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == StatePrepare |-> llrs[GroupShift-1:0] == '0
                   && (request.mode != ModePuncturing
                   || code_length[GroupShift-1:0] == llrs[GroupShift-1:0]));

  // Reads stay inside the packet, and every word is written or summed
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> beat < beats);
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue && !repetition
                   |-> {1'b0, issue_group} < (GroupW + 1)'(code_length >> GroupShift));
  assert property (@(posedge clk) disable iff (!rst_n) rate_done |-> state == StateIdle);
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid |-> write_group[0] != write_group[1]);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rate_ready, rate_done, jb_read, idle}
  ));
`endif

endmodule
