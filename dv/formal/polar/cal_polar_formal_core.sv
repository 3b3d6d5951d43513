// List decoder core at a small size with the checks of the lazy copy, the list and progress
//
// The descriptor, the code tables, the channel LLRs and out_ready come in free. The table set
// named by the running decode is held from its acceptance to the taken outcome, as the search
// does, and the other set may change. The checks follow the core's stage memory ports, the path
// state updates and its outcome handshake.
`include "cal_polar_typedef.svh"

module cal_polar_formal_core #(
    parameter int unsigned LogMaxN = 3,
    parameter int unsigned ListSize = 4,
    parameter int unsigned PePerPath = 4,
    parameter int unsigned Rntis = 2,
    parameter int unsigned ChanBits = 5,
    parameter int unsigned IntBits = 6,
    parameter int unsigned MetricBits = 8,
    parameter int unsigned LimitBits = 7,
    // Cycles from an accepted descriptor to out_valid, see README.rst
    parameter int unsigned DecodeBound = 64,
    // The proof of property 1 writes a distinct tag into every memory element, see README.rst
    parameter bit TagWrites = 1'b0,
    localparam int unsigned ChanRowW = LogMaxN - $clog2(
        PePerPath
    ) > 0 ? LogMaxN - $clog2(
        PePerPath
    ) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                                                 dec_valid,
    input logic                 [cal_polar_pkg::NumTableSets-1:0]               table_load,
    input logic                 [                  PePerPath-1:0][ChanBits-1:0] chan_llr_a,
    input logic                 [                  PePerPath-1:0][ChanBits-1:0] chan_llr_b,
    input logic                                                                 out_ready,
    // Descriptor and table fields, see the assumptions below
    input logic                                                                 req_table_set,
    input logic                                                                 req_chan_buffer,
    input logic                 [          cal_polar_pkg::AW-1:0]               req_a,
    input logic                 [        cal_polar_pkg::CrcW-1:0]               req_crc_start,
    input logic                 [                      Rntis-1:0][        15:0] req_rnti,
    input logic                 [                      Rntis-1:0]               req_rnti_mask,
    input logic                 [                  LimitBits-1:0]               req_metric_limit,
    input logic                 [               (1<<LogMaxN)-1:0]               leaf_frozen,
    input cal_polar_pkg::role_t [               (1<<LogMaxN)-1:0]               leaf_role
);

  import cal_polar_pkg::role_t;

  localparam cal_polar_pkg::cal_polar_cfg_t Cfg = '{
      ListSize: ListSize,
      PePerPath: PePerPath,
      Sizes: cal_polar_pkg::PolarCfg.Sizes,
      Rntis: Rntis,
      LlrBits: cal_polar_pkg::PolarCfg.LlrBits,
      ChanBits: ChanBits,
      IntBits: IntBits,
      MetricBits: MetricBits,
      LimitBits: LimitBits
  };

  `CAL_POLAR_TYPEDEF_INTERNAL(Cfg, LogMaxN)

  localparam int unsigned N = 1 << LogMaxN;
  localparam int unsigned Roles = cal_polar_core_pkg::role_count(LogMaxN);
  localparam int unsigned NumPaths = ListSize;
  localparam int unsigned PathW = $clog2(NumPaths);
  localparam int unsigned NumStages = LogMaxN;
  localparam int unsigned MaxRows = (N / 2 > PePerPath) ? N / 2 / PePerPath : 1;

  typedef logic [PePerPath-1:0][IntBits-1:0] row_t;

  // Tables: the free leaves give the zero map as a heap, held while the core reads that set
  code_table_t [cal_polar_pkg::NumTableSets-1:0] tables;
  code_table_t                                   table_next;
  decode_req_t                                   dec_req;
  logic                                          dec_ready;
  logic                                          chan_buffer;
  logic        [                   ChanRowW-1:0] chan_row_a;
  logic        [                   ChanRowW-1:0] chan_row_b;
  logic                                          out_valid;
  decode_rsp_t                                   out_rsp;
  logic                                          idle;

  always_comb begin
    table_next = '0;
    table_next.zero[2*N-1:N] = leaf_frozen;
    for (int node = N - 1; node >= 1; node--) begin
      table_next.zero[node] = table_next.zero[2*node] && table_next.zero[2*node+1];
    end
    for (int index = 0; index < Roles; index++) begin
      table_next.role[index] = leaf_role[index];
    end
  end

  // Decode in progress: from the accepting cycle until the outcome is taken
  logic accept;
  logic holding;
  logic held_set;
  logic decoding;

  assign accept = dec_valid && dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding  <= 1'b0;
      held_set <= 1'b0;
    end else if (accept) begin
      holding  <= 1'b1;
      held_set <= dec_req.table_set;
    end else if (out_valid && out_ready) begin
      holding <= 1'b0;
    end
  end

  for (genvar set = 0; set < cal_polar_pkg::NumTableSets; set++) begin : g_table
    always_ff @(posedge clk) begin
      if (table_load[set] && !(holding && held_set == 1'(set))
          && !(accept && dec_req.table_set == 1'(set))) begin
        tables[set] <= table_next;
      end
    end
  end

  // Information bits of a table
  function automatic int unsigned info_count(code_table_t table_set);
    int unsigned count;
    count = 0;
    for (int leaf = 0; leaf < N; leaf++) begin
      count += table_set.zero[N+leaf] ? 0 : 1;
    end
    return count;
  endfunction

  // Roles of the information bits index a CRC bit or a payload bit below A
  function automatic logic roles_legal(code_table_t table_set, logic [cal_polar_pkg::AW-1:0] a);
    logic legal;
    legal = 1'b1;
    for (int index = 0; index < Roles; index++) begin
      if (index < info_count(table_set)) begin
        if (table_set.role[index].crc) begin
          legal &= table_set.role[index].index < cal_polar_pkg::RoleIdxW'(cal_polar_pkg::CrcW);
        end else begin
          legal &= table_set.role[index].index < cal_polar_pkg::RoleIdxW'(a);
        end
      end
    end
    return legal;
  endfunction

  always_comb begin
    dec_req = '0;
    dec_req.table_set = req_table_set;
    dec_req.chan_buffer = req_chan_buffer;
    dec_req.log_n = cal_polar_pkg::LogNW'(LogMaxN);
    dec_req.a = req_a;
    dec_req.k = cal_polar_pkg::KW'(info_count(tables[req_table_set]));
    dec_req.crc_start = req_crc_start;
    dec_req.rnti = req_rnti;
    dec_req.rnti_mask = req_rnti_mask;
    dec_req.metric_limit = req_metric_limit;
  end

  logic request_legal;

  assign request_legal = req_a >= cal_polar_pkg::AW'(cal_polar_pkg::MinA)
      && req_a <= cal_polar_pkg::AW'(cal_polar_pkg::MaxA) && req_rnti_mask != '0
      && dec_req.k != '0 && roles_legal(
      tables[req_table_set], req_a
  );

  cal_polar_core #(
      .Cfg         (Cfg),
      .LogMaxN     (LogMaxN),
      .decode_req_t(decode_req_t),
      .decode_rsp_t(decode_rsp_t),
      .code_table_t(code_table_t)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .dec_valid  (dec_valid),
      .dec_ready  (dec_ready),
      .dec_req    (dec_req),
      .tables     (tables),
      .chan_buffer(chan_buffer),
      .chan_row_a (chan_row_a),
      .chan_row_b (chan_row_b),
      .chan_llr_a (chan_llr_a),
      .chan_llr_b (chan_llr_b),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_rsp    (out_rsp),
      .idle       (idle)
  );

  logic unused;

  assign unused = ^{chan_buffer, chan_row_a, chan_row_b, idle};

  // Property 1: every read of a stage memory returns what the path's own lineage last wrote
  // there. A path's lineage is the path, its parent up to the decision step that created it, and
  // so on. We keep an eager copy of every path's memories, copied at each decision step.
  logic                                                                   wr_valid;
  logic [                                        NumPaths-1:0]            wr_path;
  logic [         cal_polar_core_pkg::stage_bits(LogMaxN)-1:0]            wr_stage;
  logic [cal_polar_core_pkg::row_bits(PePerPath, LogMaxN)-1:0]            wr_row;
  logic                                                                   copy_valid;
  logic [                                        NumPaths-1:0][PathW-1:0] copy_parent;
  logic [                                        NumPaths-1:0]            rd_path;
  logic [         cal_polar_core_pkg::stage_bits(LogMaxN)-1:0]            rd_stage;
  logic [cal_polar_core_pkg::row_bits(PePerPath, LogMaxN)-1:0]            rd_row_a;
  logic [cal_polar_core_pkg::row_bits(PePerPath, LogMaxN)-1:0]            rd_row_b;

  assign wr_valid    = u_core.u_llr_mem.wr_valid;
  assign wr_path     = u_core.u_llr_mem.wr_path;
  assign wr_stage    = u_core.u_llr_mem.wr_stage;
  assign wr_row      = u_core.u_llr_mem.wr_row;
  assign copy_valid  = u_core.u_llr_mem.copy_valid;
  assign copy_parent = u_core.u_llr_mem.copy_parent;
  assign rd_path     = u_core.u_llr_mem.rd_path;
  assign rd_stage    = u_core.u_llr_mem.rd_stage;
  assign rd_row_a    = u_core.u_llr_mem.rd_row_a;
  assign rd_row_b    = u_core.u_llr_mem.rd_row_b;

  row_t [NumPaths-1:0][NumStages-1:0][MaxRows-1:0]            copy_data;
  logic [NumPaths-1:0][NumStages-1:0][MaxRows-1:0]            copy_written;
  logic [NumPaths-1:0][NumStages-1:0][MaxRows-1:0][PathW-1:0] copy_writer;
  logic [NumPaths-1:0]                                        read_good;
  logic [NumPaths-1:0]                                        read_shared;

  // Rows of a stage memory
  function automatic int unsigned stage_rows(int unsigned stage);
    return ((1 << stage) > PePerPath) ? (1 << stage) / PePerPath : 1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_written <= '0;
      copy_writer  <= '0;
    end else if (accept) begin
      copy_written <= '0;
    end else begin
      if (copy_valid) begin
        for (int path = 0; path < NumPaths; path++) begin
          copy_written[path] <= copy_written[copy_parent[path]];
          copy_writer[path]  <= copy_writer[copy_parent[path]];
        end
      end
      if (wr_valid) begin
        for (int path = 0; path < NumPaths; path++) begin
          if (wr_path[path]) begin
            copy_written[path][wr_stage][stage_rows(wr_stage)>1?wr_row : 0] <= 1'b1;
            copy_writer[path][wr_stage][stage_rows(wr_stage)>1?wr_row : 0]  <= PathW'(path);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid) begin
      for (int path = 0; path < NumPaths; path++) begin
        copy_data[path] <= copy_data[copy_parent[path]];
      end
    end
    if (wr_valid) begin
      for (int path = 0; path < NumPaths; path++) begin
        if (wr_path[path]) begin
          copy_data[path][wr_stage][stage_rows(wr_stage)>1?wr_row : 0] <=
              u_core.u_llr_mem.wr_data[path];
        end
      end
    end
  end

  // A row that the executing row writes in the same cycle reaches the core by forwarding, so
  // its read is not checked
  always_comb begin
    for (int path = 0; path < NumPaths; path++) begin
      int unsigned source;
      int unsigned rows;
      int unsigned row_a;
      int unsigned row_b;
      int unsigned half;
      logic        skip_a;
      logic        skip_b;
      row_t        expect_a;
      row_t        expect_b;
      logic        known_a;
      logic        known_b;

      source = copy_valid ? copy_parent[path] : path;
      rows = stage_rows(rd_stage);
      row_a = rows > 1 ? rd_row_a : 0;
      row_b = rows > 1 ? rd_row_b : 0;
      skip_a = wr_valid && wr_stage == rd_stage && (rows == 1 || wr_row == rd_row_a);
      skip_b = wr_valid && wr_stage == rd_stage && (rows == 1 || wr_row == rd_row_b);
      known_a = copy_written[source][rd_stage][row_a];
      known_b = copy_written[source][rd_stage][row_b];
      expect_a = copy_data[source][rd_stage][row_a];
      expect_b = copy_data[source][rd_stage][row_b];

      // One row: the node's two halves sit side by side
      if (rows == 1) begin
        half = (1 << rd_stage) / 2;
        expect_a = '0;
        expect_b = '0;
        for (int element = 0; element < PePerPath / 2; element++) begin
          if (element < half) begin
            expect_a[element] = copy_data[source][rd_stage][0][element];
            expect_b[element] = copy_data[source][rd_stage][0][element+half];
          end
        end
      end

      read_good[path] = !rd_path[path] || (rd_stage >= 1 && 32'(rd_stage) < NumStages
          && (skip_a || (known_a && u_core.u_llr_mem.rd_a[path] == expect_a))
          && (skip_b || (known_b && u_core.u_llr_mem.rd_b[path] == expect_b)));
      read_shared[path] = rd_path[path] && !skip_a && known_a
          && copy_writer[source][rd_stage][row_a] != PathW'(path);
    end
  end

  // Property 2: list size, pass flags and RNTI masks along each lineage
  logic [NumPaths-1:0]            live;
  logic                           paths_init;
  logic                           update;
  logic [NumPaths-1:0]            upd_live;
  logic [NumPaths-1:0][PathW-1:0] upd_parent;
  logic [NumPaths-1:0]            pass;
  logic [NumPaths-1:0][Rntis-1:0] mask;

  assign live       = u_core.live;
  assign paths_init = u_core.u_paths.init;
  assign update     = u_core.u_paths.update;
  assign upd_live   = u_core.u_paths.upd_live;
  assign upd_parent = u_core.u_paths.upd_parent;
  assign pass       = u_core.u_paths.pass;
  assign mask       = u_core.u_paths.mask;

  logic [NumPaths-1:0]            lineage_failed;
  logic [NumPaths-1:0][Rntis-1:0] lineage_mask;
  logic [   Rntis-1:0]            start_mask;
  logic [     PathW:0]            list_limit;
  logic                           steps_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lineage_failed <= '0;
      lineage_mask   <= '0;
      start_mask     <= '0;
      list_limit     <= '0;
    end else if (accept) begin
      lineage_failed  <= '0;
      lineage_mask    <= '0;
      lineage_mask[0] <= dec_req.rnti_mask;
      start_mask      <= dec_req.rnti_mask;
      list_limit      <= (PathW + 1)'(1);
    end else if (update) begin
      for (int path = 0; path < NumPaths; path++) begin
        lineage_failed[path] <= lineage_failed[upd_parent[path]] || !pass[upd_parent[path]];
        lineage_mask[path]   <= mask[upd_parent[path]];
      end
      if (list_limit < (PathW + 1)'(NumPaths)) begin
        list_limit <= list_limit << 1;
      end
    end
  end

  logic list_good;
  logic parents_live;
  logic lineage_good;

  always_comb begin
    int unsigned count;
    count = 0;
    for (int path = 0; path < NumPaths; path++) begin
      count += live[path] ? 1 : 0;
    end
    list_good = !decoding || (live[0] && (live & (live + 1'b1)) == '0 && count <= list_limit);
    parents_live = 1'b1;
    lineage_good = 1'b1;
    for (int path = 0; path < NumPaths; path++) begin
      if (update && upd_live[path]) begin
        parents_live &= live[upd_parent[path]];
      end
      if (decoding && live[path] && !paths_init) begin
        lineage_good &= !(lineage_failed[path] && pass[path]);
        lineage_good &= (mask[path] & ~lineage_mask[path]) == '0;
        lineage_good &= (mask[path] & ~start_mask) == '0;
      end
    end
  end

  // Property 5: out_valid comes at most DecodeBound cycles after the accepting cycle
  logic [$clog2(DecodeBound+2)-1:0] cycles;

  assign decoding = holding && !out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (accept) begin
      cycles <= 1;
    end else if (decoding && cycles <= DecodeBound) begin
      cycles <= cycles + 1'b1;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
    if (dec_valid) begin
      assume (request_legal);
    end
  end

  // Writes of a decode counted, for the tags
  localparam int unsigned CountW = 4;
  localparam int unsigned ElementW = $clog2(PePerPath);

  logic [CountW-1:0] write_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
    end else if (accept) begin
      write_count <= '0;
    end else if (wr_valid) begin
      write_count <= write_count + 1'b1;
    end
  end

  if (TagWrites) begin : g_tags
    always_comb begin
      for (int path = 0; path < NumPaths; path++) begin
        for (int element = 0; element < PePerPath; element++) begin
          if (wr_valid && wr_path[path]) begin
            assume (u_core.u_llr_mem.wr_data[path][element]
                    == IntBits'({write_count, PathW'(path), ElementW'(element)}));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p1_lineage_read : assert (read_good == '1);
      p2_list : assert (list_good);
      p2_parents_live : assert (parents_live);
      p2_lineage : assert (lineage_good);
      p5_progress : assert (!decoding || cycles < DecodeBound);
    end
  end

  // Events past the depth that the cover tasks reach. The reach tasks expect each of these to
  // fail within their bound.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      r_crc_stop : assert (!(out_valid && out_rsp.end_kind == cal_polar_pkg::EndCrcStop));
      r_longest : assert (!(out_valid && cycles == DecodeBound));
    end
  end
`else
  a_request_legal :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> request_legal);
  p1_lineage_read :
  assert property (@(posedge clk) disable iff (!rst_n) |rd_path |-> read_good == '1);
  p2_list :
  assert property (@(posedge clk) disable iff (!rst_n) decoding |-> list_good);
  p2_parents_live :
  assert property (@(posedge clk) disable iff (!rst_n) update |-> parents_live);
  p2_lineage :
  assert property (@(posedge clk) disable iff (!rst_n) decoding |-> lineage_good);
  p5_progress :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##[1:DecodeBound] out_valid);
`endif

  // Events the proofs must reach
  logic [NumPaths-1:0] failed_now;
  logic                mask_lost;

  always_comb begin
    failed_now = '0;
    mask_lost  = 1'b0;
    for (int path = 0; path < NumPaths; path++) begin
      failed_now[path] = live[path] && !pass[path];
      mask_lost |= live[path] && mask[path] != start_mask && mask[path] != '0;
    end
  end

  c_shared_read :
  cover property (@(posedge clk) rst_n && |read_shared);
  c_full_list :
  cover property (@(posedge clk) rst_n && decoding && live[NumPaths-1]);
  c_pass_cleared :
  cover property (@(posedge clk) rst_n && decoding && |failed_now && !failed_now[0]);
  c_mask_lost :
  cover property (@(posedge clk) rst_n && decoding && mask_lost);
  c_found :
  cover property (@(posedge clk) rst_n && out_valid && out_rsp.end_kind == cal_polar_pkg::EndFound);
  c_crc_stop :
  cover property (@(posedge clk) rst_n && out_valid && out_rsp.end_kind == cal_polar_pkg::EndCrcStop);
  c_metric_stop :
  cover property (@(posedge clk) rst_n && out_valid
      && out_rsp.end_kind == cal_polar_pkg::EndMetricStop);
  c_longest :
  cover property (@(posedge clk) rst_n && out_valid && cycles == DecodeBound);

endmodule
