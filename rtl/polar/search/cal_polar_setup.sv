// Polar decoder code set-up: information set, node map and role map of one size
//
// We read the reliability sequence from its most reliable end, eight entries a cycle, and keep
// the first K indices below N that are not pre-frozen. Each kept index sets its leaf in the
// chosen table set, and the all-frozen heap above the leaves is an AND tree of those flops. In
// parallel the interleaver pattern streams four entries a cycle, and every entry that survives
// for this K becomes the role of the next information bit.
module cal_polar_setup #(
    parameter type code_table_t = cal_polar_pkg::code_table_t,
    localparam int unsigned LimitN = cal_polar_pkg::MaxLogN + 1,
    localparam int unsigned EW = LimitN + 1,
    localparam int unsigned FrozenW = cal_polar_pkg::MaxLogN
) (
    input logic clk,
    input logic rst_n,

    // One size to set up; a start or a cancel drops any set-up in progress
    input  logic                                                 start,
    input  logic                                                 cancel,
    input  logic                                                 start_set,
    input  logic                      [cal_polar_pkg::LogNW-1:0] log_n,
    input  cal_polar_pkg::rate_mode_e                            mode,
    input  logic                      [   cal_polar_pkg::KW-1:0] k,
    input  logic                      [   cal_polar_pkg::AW-1:0] a,
    input  logic                      [                  EW-1:0] e,
    input  logic                      [              LimitN-1:0] puncture_limit,
    input  logic                      [             FrozenW-1:0] frozen_below,
    output logic                                                 busy,
    output logic                                                 done,
    output logic                                                 writing_set,

    output code_table_t [cal_polar_pkg::NumTableSets-1:0] tables
);

  import cal_polar_pkg::*;
  import cal_polar_tables_pkg::Reliability;
  import cal_polar_tables_pkg::SubBlockPattern;
  import cal_polar_tables_pkg::InterleaverPattern;

  localparam int unsigned ScanLanes = 8;
  localparam int unsigned ScanReads = ReliabilityLen / ScanLanes;
  localparam int unsigned ScanPtrW = $clog2(ScanReads);
  localparam int unsigned LeafW = MaxLogN;
  localparam int unsigned RoleLanes = 4;
  localparam int unsigned RoleReads = (MaxK + RoleLanes - 1) / RoleLanes;
  localparam int unsigned RolePtrW = $clog2(RoleReads);
  localparam int unsigned PatternW = 8;
  localparam int unsigned SubBlockW = $clog2(SubBlocks);
  localparam int unsigned SubBlockShift = $clog2(SubBlocks);
  localparam int unsigned CountW = $clog2(ScanLanes + 1);
  localparam int unsigned RoleCountW = $clog2(RoleLanes + 1);
  localparam int unsigned TargetW = $clog2(MaxK + RoleLanes + 1);

  // Inverse of the sub-block pattern, so a code index gives its circular-buffer position
  function automatic logic [SubBlocks-1:0][SubBlockW-1:0] invert_pattern();
    logic [SubBlocks-1:0][SubBlockW-1:0] inverse;
    for (int block = 0; block < SubBlocks; block++) begin
      inverse[SubBlockPattern[block]] = SubBlockW'(block);
    end
    return inverse;
  endfunction

  localparam logic [SubBlocks-1:0][SubBlockW-1:0] SubBlockInverse = invert_pattern();

  // Interleaver pattern in rows of four, padded to a power of two so every pointer value reads a
  // defined row
  localparam int unsigned RoleRows = 1 << RolePtrW;

  function automatic logic [RoleRows-1:0][RoleLanes-1:0][PatternW-1:0] pattern_rows();
    logic [RoleRows-1:0][RoleLanes-1:0][PatternW-1:0] rows;
    rows = '0;
    for (int entry = 0; entry < MaxK; entry++) begin
      rows[entry/RoleLanes][entry%RoleLanes] = InterleaverPattern[entry];
    end
    return rows;
  endfunction

  localparam logic [RoleRows-1:0][RoleLanes-1:0][PatternW-1:0] PatternRows = pattern_rows();

  // Size held for the whole set-up
  logic                                  target_set;
  logic       [    LogNW-1:0]            size_log_n;
  rate_mode_e                            size_mode;
  logic       [       EW-1:0]            size_e;
  logic       [   LimitN-1:0]            size_puncture_limit;
  logic       [  FrozenW-1:0]            size_frozen_below;
  logic       [ PatternW-1:0]            payload_floor;
  logic       [       KW-1:0]            remaining;

  // Reliability scan, most reliable first
  logic                                  scan_reading;
  logic       [ ScanPtrW-1:0]            scan_ptr;
  logic                                  fetch_valid;
  logic       [ScanLanes-1:0][LeafW-1:0] fetch_index;
  logic                                  locate_valid;
  logic       [ScanLanes-1:0][   EW-1:0] locate_position;
  logic       [ScanLanes-1:0]            locate_in_code;
  logic       [ScanLanes-1:0][LeafW-1:0] locate_index;
  logic                                  check_valid;
  logic       [ScanLanes-1:0]            check_free;
  logic       [ScanLanes-1:0][LeafW-1:0] check_index;
  logic                                  keep_valid;
  logic       [ScanLanes-1:0]            keep;
  logic       [ScanLanes-1:0][LeafW-1:0] keep_index;

  logic                                  scan_stop;
  logic       [ScanLanes-1:0]            lane_free;
  logic       [ScanLanes-1:0]            lane_keep;
  logic       [   CountW-1:0]            kept;

  assign scan_stop = scan_ptr == ScanPtrW'(ScanReads - 1) || remaining == '0;

  // Circular-buffer position of each index, a stage ahead of the pre-frozen compare
  logic [ScanLanes-1:0][EW-1:0] lane_position;
  logic [ScanLanes-1:0]         lane_in_code;

  always_comb begin
    for (int lane = 0; lane < ScanLanes; lane++) begin
      logic [    LogNW-1:0] shift;
      logic [    LeafW-1:0] index;
      logic [SubBlockW-1:0] block;
      logic [    LeafW-1:0] offset;
      index = fetch_index[lane];
      shift = size_log_n - LogNW'(SubBlockShift);
      block = SubBlockW'(index >> shift);
      offset = index & ((LeafW'(1) << shift) - 1'b1);
      lane_position[lane] = (EW'(SubBlockInverse[block]) << shift) | EW'(offset);
      lane_in_code[lane] = ({1'b0, index} >> size_log_n) == '0;
    end
  end

  // Free means below N and outside the pre-frozen set
  always_comb begin
    for (int lane = 0; lane < ScanLanes; lane++) begin
      logic frozen;
      unique case (size_mode)
        ModePuncturing: begin
          frozen = locate_position[lane] < EW'(size_puncture_limit)
              || locate_index[lane] < LeafW'(size_frozen_below);
        end
        ModeShortening: frozen = locate_position[lane] >= size_e;
        default: frozen = 1'b0;
      endcase
      lane_free[lane] = locate_in_code[lane] && !frozen;
    end
  end

  // Keep free lanes in scan order until K are kept
  always_comb begin
    logic [CountW-1:0] earlier;
    earlier = '0;
    kept = '0;
    for (int lane = 0; lane < ScanLanes; lane++) begin
      lane_keep[lane] = check_free[lane] && KW'(earlier) < remaining;
      earlier = earlier + CountW'(check_free[lane]);
      kept = kept + CountW'(lane_keep[lane]);
    end
    if (!check_valid) begin
      lane_keep = '0;
      kept = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_reading <= 1'b0;
      scan_ptr     <= '0;
      fetch_valid  <= 1'b0;
      locate_valid <= 1'b0;
      check_valid  <= 1'b0;
      keep_valid   <= 1'b0;
      remaining    <= '0;
    end else if (start || cancel) begin
      scan_reading <= start && !cancel;
      scan_ptr     <= '0;
      fetch_valid  <= 1'b0;
      locate_valid <= 1'b0;
      check_valid  <= 1'b0;
      keep_valid   <= 1'b0;
      remaining    <= k;
    end else begin
      fetch_valid <= scan_reading;
      locate_valid <= fetch_valid;
      check_valid <= locate_valid;
      keep_valid <= check_valid;
      remaining <= remaining - KW'(kept);
      if (scan_reading) begin
        scan_ptr <= scan_ptr + 1'b1;
        if (scan_stop) begin
          scan_reading <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_reading) begin
      for (int lane = 0; lane < ScanLanes; lane++) begin
        fetch_index[lane] <= Reliability[ReliabilityLen-1-ScanLanes*scan_ptr-lane];
      end
    end
    if (fetch_valid) begin
      locate_position <= lane_position;
      locate_in_code  <= lane_in_code;
      locate_index    <= fetch_index;
    end
    if (locate_valid) begin
      check_free  <= lane_free;
      check_index <= locate_index;
    end
    if (check_valid) begin
      keep       <= lane_keep;
      keep_index <= check_index;
    end
  end

  // Interleaver stream, table order
  logic                                 role_reading;
  logic  [  RolePtrW-1:0]               role_ptr;
  logic                                 pattern_valid;
  logic  [ RoleLanes-1:0][PatternW-1:0] pattern;
  logic                                 role_valid;
  logic  [ RoleLanes-1:0]               role_take;
  role_t [ RoleLanes-1:0]               role_value;
  logic                                 place_valid;
  logic  [ RoleLanes-1:0]               place_take;
  logic  [ RoleLanes-1:0][ TargetW-1:0] place_target;
  role_t [ RoleLanes-1:0]               place_value;
  logic  [   TargetW-1:0]               role_base;

  logic  [ RoleLanes-1:0]               lane_take;
  role_t [ RoleLanes-1:0]               lane_role;
  logic  [ RoleLanes-1:0][ TargetW-1:0] lane_target;
  logic  [RoleCountW-1:0]               taken;

  // Entries at or above 164 - K survive. Of those, 140 and up are CRC bits (140 = 164 - 24), and
  // payload bit j sits at 164 - K + j, that is 140 - A + j.
  always_comb begin
    for (int lane = 0; lane < RoleLanes; lane++) begin
      lane_take[lane] = pattern[lane] >= payload_floor;
      lane_role[lane].crc = pattern[lane] >= PatternW'(MaxA);
      if (lane_role[lane].crc) begin
        lane_role[lane].index = RoleIdxW'(pattern[lane] - PatternW'(MaxA));
      end else begin
        lane_role[lane].index = RoleIdxW'(pattern[lane] - payload_floor);
      end
    end
  end

  always_comb begin
    logic [RoleCountW-1:0] earlier;
    earlier = '0;
    for (int lane = 0; lane < RoleLanes; lane++) begin
      lane_target[lane] = role_base + TargetW'(earlier);
      earlier = earlier + RoleCountW'(role_take[lane]);
    end
    taken = earlier;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_reading  <= 1'b0;
      role_ptr      <= '0;
      pattern_valid <= 1'b0;
      role_valid    <= 1'b0;
      place_valid   <= 1'b0;
      role_base     <= '0;
    end else if (start || cancel) begin
      role_reading  <= start && !cancel;
      role_ptr      <= '0;
      pattern_valid <= 1'b0;
      role_valid    <= 1'b0;
      place_valid   <= 1'b0;
      role_base     <= '0;
    end else begin
      pattern_valid <= role_reading;
      role_valid    <= pattern_valid;
      place_valid   <= role_valid;
      if (role_valid) begin
        role_base <= role_base + TargetW'(taken);
      end
      if (role_reading) begin
        role_ptr <= role_ptr + 1'b1;
        if (role_ptr == RolePtrW'(RoleReads - 1)) begin
          role_reading <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (role_reading) begin
      pattern <= PatternRows[role_ptr];
    end
    if (pattern_valid) begin
      role_take  <= lane_take;
      role_value <= lane_role;
    end
    if (role_valid) begin
      place_take   <= role_take;
      place_target <= lane_target;
      place_value  <= role_value;
    end
  end

  // Size registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_set          <= 1'b0;
      size_log_n          <= LogNW'(MaxLogN);
      size_mode           <= ModeRepetition;
      size_e              <= '0;
      size_puncture_limit <= '0;
      size_frozen_below   <= '0;
      payload_floor       <= '0;
    end else if (start) begin
      target_set          <= start_set;
      size_log_n          <= log_n;
      size_mode           <= mode;
      size_e              <= e;
      size_puncture_limit <= puncture_limit;
      size_frozen_below   <= frozen_below;
      payload_floor       <= PatternW'(MaxA) - PatternW'(a);
    end
  end

  // Progress
  logic active;

  assign busy = scan_reading || fetch_valid || locate_valid || check_valid || keep_valid || role_reading
      || pattern_valid || role_valid || place_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      done   <= 1'b0;
    end else begin
      done <= active && !start && !cancel && !busy;
      if (start && !cancel) begin
        active <= 1'b1;
      end else if (cancel || !busy) begin
        active <= 1'b0;
      end
    end
  end

  assign writing_set = target_set;

  // Table sets: information leaves and roles in flops, the heap above the leaves combinational
  for (genvar set = 0; set < NumTableSets; set++) begin : g_set
    logic [MaxN-1:0] information;
    role_t [MaxK-1:0] roles;
    logic clear;
    logic scan_write;
    logic role_write;

    assign clear = start && start_set == 1'(set);
    assign scan_write = keep_valid && target_set == 1'(set);
    assign role_write = place_valid && target_set == 1'(set);

    always_ff @(posedge clk) begin
      if (clear) begin
        information <= '0;
      end else if (scan_write) begin
        for (int lane = 0; lane < ScanLanes; lane++) begin
          if (keep[lane]) begin
            information[keep_index[lane]] <= 1'b1;
          end
        end
      end
    end

    for (genvar entry = 0; entry < MaxK; entry++) begin : g_role
      logic [RoleLanes-1:0] hit;

      for (genvar lane = 0; lane < RoleLanes; lane++) begin : g_lane
        assign hit[lane] = role_write && place_take[lane] && place_target[lane] == TargetW'(entry);
      end

      always_ff @(posedge clk) begin
        for (int lane = 0; lane < RoleLanes; lane++) begin
          if (hit[lane]) begin
            roles[entry] <= place_value[lane];
          end
        end
      end
    end

    logic [NodeMapW-1:0] zero;

    assign zero[0] = 1'b0;
    assign zero[NodeMapW-1:MaxN] = ~information;
    for (genvar node = 1; node < MaxN; node++) begin : g_node
      assign zero[node] = zero[2*node] && zero[2*node+1];
    end

    assign tables[set].zero = zero;
    assign tables[set].role = roles;
  end

`ifndef SYNTHESIS
  // A set-up never outruns the sequence, and the roles fit the table
  assert property (@(posedge clk) disable iff (!rst_n)
                   active && !busy && !start && !cancel |-> remaining == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   place_valid |-> place_target[RoleLanes-1] < TargetW'(MaxK + RoleLanes));
  assert property (@(posedge clk) disable iff (!rst_n)
                   start |-> k >= KW'(MinA + CrcW) && k <= KW'(MaxK) && log_n <= LogNW'(MaxLogN)
                   && log_n >= LogNW'(SubBlockShift));
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {busy, done, scan_reading, role_reading}
  ));

  // A code set up in each rate-matching mode
  cov_mode_repetition :
  cover property (@(posedge clk) disable iff (!rst_n) done && size_mode == ModeRepetition);
  cov_mode_puncturing :
  cover property (@(posedge clk) disable iff (!rst_n) done && size_mode == ModePuncturing);
  cov_mode_shortening :
  cover property (@(posedge clk) disable iff (!rst_n) done && size_mode == ModeShortening);
`endif

endmodule
