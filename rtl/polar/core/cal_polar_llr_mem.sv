// Polar decoder path LLR memories with lazy copy
//
// Every stage has one physical memory per slot, in flops, and every path has a pointer per stage
// naming the memory it reads. A decision step copies the parent's pointers into the new slot, and
// a write always goes to the slot's own memory and points that stage back at it. All live paths
// write a stage together, so a shared memory is never overwritten while another path still
// reads it. Reads take the pointers of the new list in the cycle the new list arrives.
module cal_polar_llr_mem #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter int unsigned LogMaxN = cal_polar_pkg::MaxLogN,
    localparam int unsigned NumPaths = Cfg.ListSize,
    localparam int unsigned NumPe = Cfg.PePerPath,
    localparam int unsigned IntW = Cfg.IntBits,
    localparam int unsigned PathW = $clog2(NumPaths),
    localparam int unsigned StageW = cal_polar_core_pkg::stage_bits(LogMaxN),
    localparam int unsigned RowW = cal_polar_core_pkg::row_bits(Cfg.PePerPath, LogMaxN)
) (
    input logic clk,
    input logic rst_n,

    input logic start,

    // Writes of the executing row: child stage, row, one enable per slot
    input logic                                     wr_valid,
    input logic [  StageW-1:0]                      wr_stage,
    input logic [    RowW-1:0]                      wr_row,
    input logic [NumPaths-1:0]                      wr_path,
    input logic [NumPaths-1:0][NumPe-1:0][IntW-1:0] wr_data,

    // New list of a decision step: slot j takes the pointers of slot parent[j]
    input logic                           copy_valid,
    input logic [NumPaths-1:0][PathW-1:0] copy_parent,

    // Reads of the issuing row: node stage, the two rows, the slots that load
    input  logic [  StageW-1:0]                      rd_stage,
    input  logic [    RowW-1:0]                      rd_row_a,
    input  logic [    RowW-1:0]                      rd_row_b,
    input  logic [NumPaths-1:0]                      rd_path,
    output logic [NumPaths-1:0][NumPe-1:0][IntW-1:0] rd_a,
    output logic [NumPaths-1:0][NumPe-1:0][IntW-1:0] rd_b
);

  localparam int unsigned NumStages = LogMaxN;
  localparam int unsigned PeLog = cal_polar_core_pkg::pe_log(NumPe);

  typedef logic [NumPe-1:0][IntW-1:0] row_t;

  logic [NumPaths-1:0][NumStages-1:0][PathW-1:0] pointer;
  logic [NumPaths-1:0][NumStages-1:0][PathW-1:0] pointer_now;
  row_t [NumPaths-1:0][NumStages-1:0]            stage_a;
  row_t [NumPaths-1:0][NumStages-1:0]            stage_b;
  row_t [NumPaths-1:0]                           memory_a;
  row_t [NumPaths-1:0]                           memory_b;
  logic [NumPaths-1:0][    PathW-1:0]            read_pointer;
  row_t [NumPaths-1:0]                           slot_a;
  row_t [NumPaths-1:0]                           slot_b;

  // Stage memories, one per slot
  for (genvar s = 1; s < NumStages; s++) begin : g_stage
    localparam int unsigned Values = 1 << s;
    localparam int unsigned Rows = (Values > NumPe) ? Values / NumPe : 1;
    localparam int unsigned RowValues = (Values > NumPe) ? NumPe : Values;
    localparam int unsigned Half = RowValues / 2;
    localparam int unsigned SelW = (Rows > 1) ? $clog2(Rows) : 1;

    for (genvar m = 0; m < NumPaths; m++) begin : g_memory
      logic [RowValues-1:0][IntW-1:0] store[Rows];

      always_ff @(posedge clk) begin
        if (wr_valid && wr_stage == StageW'(s) && wr_path[m]) begin
          for (int e = 0; e < RowValues; e++) begin
            store[(Rows>1)?SelW'(wr_row) : 0][e] <= wr_data[m][e];
          end
        end
      end

      if (Rows > 1) begin : g_rows
        assign stage_a[m][s] = store[SelW'(rd_row_a)];
        assign stage_b[m][s] = store[SelW'(rd_row_b)];
      end else begin : g_row
        // One row: the node's two halves sit side by side
        always_comb begin
          stage_a[m][s] = '0;
          stage_b[m][s] = '0;
          for (int e = 0; e < Half; e++) begin
            stage_a[m][s][e] = store[0][e];
            stage_b[m][s][e] = store[0][e+Half];
          end
        end
      end
    end
  end

  // At the smallest sizes every stage memory is one row
  if (NumStages <= PeLog + 1) begin : g_one_row
    logic unused_rows;
    assign unused_rows = ^{rd_row_a, rd_row_b};
  end

  for (genvar m = 0; m < NumPaths; m++) begin : g_unused_stage
    assign stage_a[m][0] = '0;
    assign stage_b[m][0] = '0;
  end

  // Row of the read stage in every memory, and the pointer of every slot for that stage
  always_comb begin
    memory_a = '0;
    memory_b = '0;
    read_pointer = '0;
    for (int s = 1; s < NumStages; s++) begin
      if (rd_stage == StageW'(s)) begin
        for (int m = 0; m < NumPaths; m++) begin
          memory_a[m] = stage_a[m][s];
          memory_b[m] = stage_b[m][s];
          read_pointer[m] = pointer[m][s];
        end
      end
    end
  end

  // Rows of the old slots through their own pointers, then the new list's parents. The parents
  // arrive late in the cycle, so they select data rather than pointers.
  for (genvar p = 0; p < NumPaths; p++) begin : g_read_path
    assign pointer_now[p] = copy_valid ? pointer[copy_parent[p]] : pointer[p];
    assign slot_a[p] = memory_a[read_pointer[p]];
    assign slot_b[p] = memory_b[read_pointer[p]];
    assign rd_a[p] = copy_valid ? slot_a[copy_parent[p]] : slot_a[p];
    assign rd_b[p] = copy_valid ? slot_b[copy_parent[p]] : slot_b[p];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPaths; p++) begin
        for (int s = 0; s < NumStages; s++) begin
          pointer[p][s] <= PathW'(p);
        end
      end
    end else if (start) begin
      for (int p = 0; p < NumPaths; p++) begin
        for (int s = 0; s < NumStages; s++) begin
          pointer[p][s] <= PathW'(p);
        end
      end
    end else begin
      if (copy_valid) begin
        pointer <= pointer_now;
      end
      if (wr_valid) begin
        for (int p = 0; p < NumPaths; p++) begin
          if (wr_path[p]) begin
            pointer[p][wr_stage] <= PathW'(p);
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_valid && wr_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_stage >= StageW'(1) && wr_stage < StageW'(NumStages));
  assert property (@(posedge clk) disable iff (!rst_n)
      |rd_path |-> rd_stage >= StageW'(1) && rd_stage < StageW'(NumStages));

  // Lazy-copy check: every memory counts its writes per stage, and every path keeps the count it
  // saw when it last wrote or inherited the stage. A read through a pointer whose memory has been
  // written since then reads another path's LLRs.
  localparam int unsigned VersionW = 16;
  logic [NumPaths-1:0][NumStages-1:0][VersionW-1:0] version;
  logic [NumPaths-1:0][NumStages-1:0][VersionW-1:0] seen;
  logic [NumPaths-1:0][NumStages-1:0][VersionW-1:0] seen_now;

  for (genvar p = 0; p < NumPaths; p++) begin : g_seen_now
    assign seen_now[p] = copy_valid ? seen[copy_parent[p]] : seen[p];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      version <= '0;
      seen    <= '0;
    end else if (start) begin
      seen <= version;
    end else begin
      if (copy_valid) begin
        seen <= seen_now;
      end
      if (wr_valid) begin
        for (int p = 0; p < NumPaths; p++) begin
          if (wr_path[p]) begin
            version[p][wr_stage] <= version[p][wr_stage] + 1'b1;
            seen[p][wr_stage]    <= version[p][wr_stage] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NumPaths; p++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_path[p] |-> version[pointer_now[p][rd_stage]][rd_stage] == seen_now[p][rd_stage]);
  end
`endif

endmodule
