// Y unit: one datapath per CORESET index and the remainder table of each plan tag
module cal_y_unit #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  cal_pkg::cell_cfg_t         [cal_pkg::MaxCells-1:0] cell_cfg,
    input  cal_pkg::n_cce_t            [cal_pkg::MaxCells-1:0] coreset_n_cce,
    input  logic                                               y_valid,
    output logic                                               y_ready,
    input  cal_pkg::y_req_t                                    y_req,
    output cal_hash_pkg::y_mod_table_t                         y_mod,
    output cal_hash_pkg::y_flags_t                             y_value_valid,
    output cal_hash_pkg::y_n_cce_t                             y_n_cce,
    output logic                                               y_idle
);

  import cal_pkg::*;
  import cal_hash_pkg::*;

  logic   [NumCoresets-1:0]            path_valid;
  logic   [NumCoresets-1:0]            path_ready;
  logic   [NumCoresets-1:0]            accept;
  logic   [NumCoresets-1:0]            write_valid;
  logic   [NumCoresets-1:0][ TagW-1:0] write_tag;
  y_mod_t [NumCoresets-1:0]            write_mod;
  logic   [NumCoresets-1:0][NCceW-1:0] write_n_cce;
  logic   [NumCoresets-1:0]            write_set_valid;
  logic   [NumCoresets-1:0]            path_idle;

  // Requests go to the datapath of their CORESET, which may finish out of order with the others
  always_comb begin
    y_ready = 1'b0;
    for (int coreset = 0; coreset < NumCoresets; coreset++) begin
      path_valid[coreset] = y_valid && (y_req.coreset == CoresetW'(coreset));
      accept[coreset] = path_valid[coreset] && path_ready[coreset];
      if (y_req.coreset == CoresetW'(coreset)) begin
        y_ready = path_ready[coreset];
      end
    end
  end

  for (genvar coreset = 0; coreset < NumCoresets; coreset++) begin : g_path
    cal_y_datapath #(
        .NumCells(Cfg.NumCells),
        .Coreset (coreset)
    ) u_path (
        .clk            (clk),
        .rst_n          (rst_n),
        .cell_cfg       (cell_cfg),
        .coreset_n_cce  (coreset_n_cce),
        .req_valid      (path_valid[coreset]),
        .req_ready      (path_ready[coreset]),
        .req            (y_req),
        .write_valid    (write_valid[coreset]),
        .write_tag      (write_tag[coreset]),
        .write_mod      (write_mod[coreset]),
        .write_n_cce    (write_n_cce[coreset]),
        .write_set_valid(write_set_valid[coreset]),
        .idle           (path_idle[coreset])
    );
  end

  // Remainder table. A request clears its entry at the handshake, ahead of any result landing
  // there.
  for (genvar tag = 0; tag < NumContexts; tag++) begin : g_tag
    for (genvar coreset = 0; coreset < NumCoresets; coreset++) begin : g_coreset
      logic hit;

      assign hit = write_valid[coreset] && (write_tag[coreset] == TagW'(tag));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          y_value_valid[tag][coreset] <= 1'b0;
        end else if (accept[coreset] && y_req.tag == TagW'(tag)) begin
          y_value_valid[tag][coreset] <= 1'b0;
        end else if (hit && write_set_valid[coreset]) begin
          y_value_valid[tag][coreset] <= 1'b1;
        end
      end

      for (genvar level = 0; level < NumLevels; level++) begin : g_level
        localparam int unsigned RemW = NCceW - 1 - level;

        logic [RemW-1:0] mod_q;

        always_ff @(posedge clk) begin
          if (hit) begin
            mod_q <= write_mod[coreset][level][RemW-1:0];
          end
        end

        assign y_mod[tag][coreset][level] = ModW'(mod_q);
      end

`ifndef SYNTHESIS
      always_ff @(posedge clk) begin
        if (hit) begin
          y_n_cce[tag][coreset] <= write_n_cce[coreset];
        end
      end
`else
      assign y_n_cce[tag][coreset] = '0;
`endif
    end
  end

  assign y_idle = &path_idle;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   y_valid |-> y_req.coreset < CoresetW'(NumCoresets));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept));
`endif

endmodule
