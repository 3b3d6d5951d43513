// Polar code parameters of one DCI size (TS 38.212 sections 5.3.1 and 5.4.1), one size a cycle
//
// A five-stage pipeline turns A and the aggregation level into K, n, the rate-matching mode and
// the two bounds of the pre-frozen set. Every step is a shift, an add or a compare of registered
// values, and N never comes from a table of aggregation levels.
`include "cal_polar_typedef.svh"

module cal_polar_code_params #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned TagW = `CAL_POLAR_INDEX_W(Cfg.Sizes),
    localparam int unsigned EW = cal_polar_pkg::MaxLogN + 2,
    localparam int unsigned LimitN = cal_polar_pkg::MaxLogN + 1,
    localparam int unsigned FrozenW = cal_polar_pkg::MaxLogN
) (
    input logic clk,
    input logic rst_n,

    input logic                             in_valid,
    input logic [                 TagW-1:0] in_tag,
    input logic [    cal_polar_pkg::AW-1:0] in_a,
    input logic [cal_polar_pkg::LogAlW-1:0] in_al_log2,

    output logic                                                 out_valid,
    output logic                      [                TagW-1:0] out_tag,
    output logic                                                 out_decodable,
    output logic                      [   cal_polar_pkg::KW-1:0] out_k,
    output logic                      [                  EW-1:0] out_e,
    output logic                      [cal_polar_pkg::LogNW-1:0] out_log_n,
    output cal_polar_pkg::rate_mode_e                            out_mode,
    output logic                      [              LimitN-1:0] out_puncture_limit,
    output logic                      [             FrozenW-1:0] out_frozen_below
);

  import cal_polar_pkg::*;

  localparam int unsigned CalcW = 16;
  localparam int unsigned MinLogN = 5;
  localparam int unsigned AlIndexW = $clog2(MaxLogAl + 1);

  // Bit length of a nonzero value, so ceil(log2(x)) is bit_length(x - 1)
  function automatic logic [LogNW-1:0] bit_length(logic [CalcW-1:0] value);
    logic [LogNW-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < CalcW; bit_index++) begin
      if (value[bit_index]) begin
        length = LogNW'(bit_index + 1);
      end
    end
    return length;
  endfunction

  // Input stage
  logic              valid_0;
  logic [  TagW-1:0] tag_0;
  logic [    AW-1:0] a_0;
  logic [LogAlW-1:0] al_0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
      tag_0   <= '0;
      a_0     <= '0;
      al_0    <= '0;
    end else begin
      valid_0 <= in_valid;
      if (in_valid) begin
        tag_0 <= in_tag;
        a_0   <= in_a;
        al_0  <= in_al_log2;
      end
    end
  end

  // K and E
  logic             valid_1;
  logic [ TagW-1:0] tag_1;
  logic [CalcW-1:0] k_1;
  logic [CalcW-1:0] e_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      tag_1   <= '0;
      k_1     <= '0;
      e_1     <= '0;
    end else begin
      valid_1 <= valid_0;
      if (valid_0) begin
        tag_1 <= tag_0;
        k_1   <= CalcW'(a_0) + CalcW'(CrcW);
        e_1   <= CalcW'(LlrsPerE) << al_0[AlIndexW-1:0];
      end
    end
  end

  // Logarithms and scaled sizes
  logic             valid_2;
  logic [ TagW-1:0] tag_2;
  logic [CalcW-1:0] k_2;
  logic [CalcW-1:0] e_2;
  logic [LogNW-1:0] log_e_2;
  logic [LogNW-1:0] log_8k_2;
  logic [CalcW-1:0] e_times_7_2;
  logic [CalcW-1:0] e_times_9_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_2     <= 1'b0;
      tag_2       <= '0;
      k_2         <= '0;
      e_2         <= '0;
      log_e_2     <= '0;
      log_8k_2    <= '0;
      e_times_7_2 <= '0;
      e_times_9_2 <= '0;
    end else begin
      valid_2 <= valid_1;
      if (valid_1) begin
        tag_2       <= tag_1;
        k_2         <= k_1;
        e_2         <= e_1;
        log_e_2     <= bit_length(e_1 - 1'b1);
        log_8k_2    <= bit_length(k_1 - 1'b1) + LogNW'(3);
        e_times_7_2 <= (e_1 << 3) - e_1;
        e_times_9_2 <= (e_1 << 3) + e_1;
      end
    end
  end

  // n and the mode
  logic       [LogNW-1:0] log_n1;
  logic       [LogNW-1:0] log_n_min;
  logic       [LogNW-1:0] log_n;
  logic       [CalcW-1:0] length_2;
  rate_mode_e             mode;

  always_comb begin
    if ((e_2 << 3) <= (CalcW'(9) << (log_e_2 - 1'b1)) && (k_2 << 4) < e_times_9_2) begin
      log_n1 = log_e_2 - 1'b1;
    end else begin
      log_n1 = log_e_2;
    end
    log_n_min = log_n1 < log_8k_2 ? log_n1 : log_8k_2;
    if (log_n_min > LogNW'(MaxLogN)) begin
      log_n_min = LogNW'(MaxLogN);
    end
    log_n = log_n_min < LogNW'(MinLogN) ? LogNW'(MinLogN) : log_n_min;
    length_2 = CalcW'(1) << log_n;
    if (e_2 >= length_2) begin
      mode = ModeRepetition;
    end else if ((k_2 << 4) <= e_times_7_2) begin
      mode = ModePuncturing;
    end else begin
      mode = ModeShortening;
    end
  end

  logic                   valid_3;
  logic       [ TagW-1:0] tag_3;
  logic                   decodable_3;
  logic       [   KW-1:0] k_3;
  logic       [CalcW-1:0] e_3;
  logic       [LogNW-1:0] log_n_3;
  rate_mode_e             mode_3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_3     <= 1'b0;
      tag_3       <= '0;
      decodable_3 <= 1'b0;
      k_3         <= '0;
      e_3         <= '0;
      log_n_3     <= '0;
      mode_3      <= ModeRepetition;
    end else begin
      valid_3 <= valid_2;
      if (valid_2) begin
        tag_3       <= tag_2;
        decodable_3 <= k_2 <= e_2;
        k_3         <= KW'(k_2);
        e_3         <= e_2;
        log_n_3     <= log_n;
        mode_3      <= mode;
      end
    end
  end

  // Pre-frozen bounds: N - E punctured positions, and T = ceil(3N/4 - E/2) or ceil(9N/16 - E/4)
  logic [  CalcW-1:0] length_3;
  logic [FrozenW-1:0] frozen_near;
  logic [FrozenW-1:0] frozen_far;

  assign length_3 = CalcW'(1) << log_n_3;
  assign frozen_near = FrozenW'(((length_3 << 1) + length_3 - (e_3 << 1) + CalcW'(3)) >> 2);
  assign frozen_far = FrozenW'(((length_3 << 3) + length_3 - (e_3 << 2) + CalcW'(15)) >> 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid          <= 1'b0;
      out_tag            <= '0;
      out_decodable      <= 1'b0;
      out_k              <= '0;
      out_e              <= '0;
      out_log_n          <= '0;
      out_mode           <= ModeRepetition;
      out_puncture_limit <= '0;
      out_frozen_below   <= '0;
    end else begin
      out_valid <= valid_3;
      if (valid_3) begin
        out_tag       <= tag_3;
        out_decodable <= decodable_3;
        out_k         <= k_3;
        out_e         <= EW'(e_3);
        out_log_n     <= log_n_3;
        out_mode      <= mode_3;
        if (mode_3 == ModePuncturing) begin
          out_puncture_limit <= LimitN'(length_3 - e_3);
          out_frozen_below   <= (e_3 << 2) >= (length_3 << 1) + length_3 ? frozen_near : frozen_far;
        end else begin
          out_puncture_limit <= '0;
          out_frozen_below   <= '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid |-> in_a <= AW'(MaxA) && in_al_log2 <= LogAlW'(MaxLogAl));
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> out_log_n >= LogNW'(MinLogN) && out_log_n <= LogNW'(MaxLogN));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {out_valid, valid_0, valid_1, valid_2, valid_3}
  ));
`endif

endmodule
