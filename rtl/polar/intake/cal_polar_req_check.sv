// Request checks of the polar decoder, at the widths of one configuration
module cal_polar_req_check #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg
) (
    input logic [cal_polar_pkg::LogAlW-1:0] al_log2,
    input logic [cal_polar_pkg::NumSizesW-1:0] num_sizes,
    input logic [Cfg.Sizes-1:0][cal_polar_pkg::AW-1:0] size_a,
    input logic [Cfg.Sizes-1:0][Cfg.Rntis-1:0] rnti_mask,
    output cal_polar_pkg::req_rules_t rules,
    output logic error
);

  import cal_polar_pkg::*;

  always_comb begin
    rules = '0;
    rules.al = al_log2 > LogAlW'(MaxLogAl);
    rules.sizes = num_sizes == '0 || num_sizes > NumSizesW'(Cfg.Sizes);
    for (int size = 0; size < Cfg.Sizes; size++) begin
      if (NumSizesW'(size) < num_sizes) begin
        rules.a = rules.a || size_a[size] < AW'(MinA) || size_a[size] > AW'(MaxA);
        rules.mask = rules.mask || rnti_mask[size] == '0;
      end
    end
  end

  assign error = |rules;

endmodule
