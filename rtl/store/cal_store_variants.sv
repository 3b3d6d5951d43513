// Distinct (scrambling class, DCI size) list for the variant rules
//
// A set row offers up to two variants. The first goes to the insert register and the second
// waits behind it, and we insert one per cycle into a list of MaxVariants entries searched by
// parallel compare. A new variant that finds the
// list full sets the sticky overflow. Rows must come at least two cycles apart.
module cal_store_variants (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     row_valid,
    input  logic                     row_class,
    input  logic [cal_pkg::DciW-1:0] row_size0,
    input  logic [cal_pkg::DciW-1:0] row_size1,
    output logic                     overflow,
    output logic                     busy
);

  import cal_pkg::*;

  localparam int unsigned VariantW = DciW + 1;

  logic                                 insert;
  logic [   VariantW-1:0]               insert_value;
  logic                                 second_valid;
  logic [   VariantW-1:0]               second_value;
  logic [MaxVariants-1:0]               entry_valid;
  logic [MaxVariants-1:0][VariantW-1:0] entry_value;

  logic [MaxVariants-1:0]               entry_hit;
  logic [MaxVariants-1:0]               entry_free;
  logic                                 is_new;
  logic                                 full;

  // Compare against every entry
  for (genvar i = 0; i < MaxVariants; i++) begin : g_entry
    assign entry_hit[i] = entry_valid[i] && (entry_value[i] == insert_value);
    if (i == 0) begin : g_first
      assign entry_free[i] = !entry_valid[i];
    end else begin : g_rest
      assign entry_free[i] = !entry_valid[i] && entry_valid[i-1];
    end
  end

  assign is_new = insert && !(|entry_hit);
  assign full   = entry_valid[MaxVariants-1];
  assign busy   = insert;

  // Items
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert       <= 1'b0;
      second_valid <= 1'b0;
    end else if (clear) begin
      insert       <= 1'b0;
      second_valid <= 1'b0;
    end else if (row_valid) begin
      insert       <= 1'b1;
      second_valid <= row_size1 != '0;
    end else begin
      insert       <= second_valid;
      second_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      insert_value <= {row_class, row_size0};
      second_value <= {row_class, row_size1};
    end else if (second_valid) begin
      insert_value <= second_value;
    end
  end

  // List and overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      overflow    <= 1'b0;
    end else if (clear) begin
      entry_valid <= '0;
      overflow    <= 1'b0;
    end else if (is_new) begin
      if (full) begin
        overflow <= 1'b1;
      end else begin
        entry_valid <= entry_valid | entry_free;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < MaxVariants; i++) begin
      if (is_new && entry_free[i]) begin
        entry_value[i] <= insert_value;
      end
    end
  end

`ifndef SYNTHESIS
  // Valid entries fill from index 0 upwards
  for (genvar i = 1; i < MaxVariants; i++) begin : g_fill
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[i] |-> entry_valid[i-1]);
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_free));
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !clear |-> !second_valid);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_hit));
`endif

endmodule
