// Polar decoder processing elements of one path: min-sum f and g on registered operands
module cal_polar_pe #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned NumPe = Cfg.PePerPath,
    localparam int unsigned IntW = Cfg.IntBits
) (
    input logic clk,

    // Operands, each element loads only when its bit of load is set
    input logic [NumPe-1:0]           load,
    input logic                       right_in,
    input logic [NumPe-1:0][IntW-1:0] a_in,
    input logic [NumPe-1:0][IntW-1:0] b_in,
    input logic [NumPe-1:0]           u_in,

    output logic [NumPe-1:0][IntW-1:0] result
);

  localparam int unsigned MagW = IntW - 1;
  localparam int unsigned SumW = IntW + 1;
  localparam logic signed [SumW-1:0] SumMax = SumW'((1 << MagW) - 1);
  localparam logic signed [SumW-1:0] SumMin = -SumMax;

  logic                       right;
  logic [NumPe-1:0][IntW-1:0] a;
  logic [NumPe-1:0][IntW-1:0] b;
  logic [NumPe-1:0]           u;

  always_ff @(posedge clk) begin
    if (|load) begin
      right <= right_in;
    end
    for (int e = 0; e < NumPe; e++) begin
      if (load[e]) begin
        a[e] <= a_in[e];
        b[e] <= b_in[e];
        u[e] <= u_in[e];
      end
    end
  end

  for (genvar e = 0; e < NumPe; e++) begin : g_element
    logic        [MagW-1:0] mag_a;
    logic        [MagW-1:0] mag_b;
    logic        [MagW-1:0] mag_min;
    logic        [IntW-1:0] f_value;
    logic signed [SumW-1:0] sum;
    logic        [IntW-1:0] g_value;

    // f: the smaller magnitude, negative when the signs differ
    assign mag_a = a[e][IntW-1] ? MagW'(-a[e]) : a[e][MagW-1:0];
    assign mag_b = b[e][IntW-1] ? MagW'(-b[e]) : b[e][MagW-1:0];
    assign mag_min = (mag_a < mag_b) ? mag_a : mag_b;
    assign f_value = (a[e][IntW-1] ^ b[e][IntW-1]) ? -{1'b0, mag_min} : {1'b0, mag_min};

    // g: b plus or minus a, saturated
    assign sum = u[e] ? $signed(
        {b[e][IntW-1], b[e]}
    ) - $signed(
        {a[e][IntW-1], a[e]}
    ) : $signed(
        {b[e][IntW-1], b[e]}
    ) + $signed(
        {a[e][IntW-1], a[e]}
    );
    assign g_value = (sum > SumMax) ? SumMax[IntW-1:0] : (sum < SumMin) ? SumMin[IntW-1:0] : sum[IntW-1:0];

    assign result[e] = right ? g_value : f_value;
  end

endmodule
