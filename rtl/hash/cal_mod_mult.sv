// Interleaved modular multiplier with Omura correction, one compare-subtract a cycle
//
// The product register is also the multiplicand: a start multiplies it by the given
// multiplier, scanned MSB first. Each bit doubles the partial product and, for a one, adds
// the multiplicand, and every such step computes the plain result and the result less D side
// by side. The borrow of the second picks between them at the input of the next step, so a
// multiply takes 18 cycles plus one per set multiplier bit.
module cal_mod_mult (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      preset,
    input  logic [cal_pkg::HashW-1:0] preset_value,
    input  logic                      start,
    input  logic [cal_pkg::HashW-1:0] multiplier,
    input  logic [cal_pkg::HashW-1:0] modulus,
    output logic                      busy,
    output logic [cal_pkg::HashW-1:0] product
);

  import cal_pkg::*;
  import cal_hash_pkg::*;

  localparam int unsigned CountW = $clog2(HashW);

  typedef enum logic [1:0] {
    MulIdle,
    MulFirst,
    MulDouble,
    MulAdd
  } mul_state_e;

  mul_state_e              state_q;
  mul_state_e              state_next;
  logic       [CountW-1:0] count_q;
  logic       [ HashW-1:0] multiplicand_q;
  logic       [  MulW-1:0] multiplicand_minus_d_q;
  logic       [ HashW-1:0] bits_q;
  logic       [  MulW-1:0] sum_q;
  logic       [  MulW-1:0] diff_q;
  logic                    below_q;
  logic                    first_q;
  logic                    double_q;
  logic                    add_q;

  logic       [  MulW-1:0] partial;
  logic       [  MulW-1:0] doubled;
  logic                    add_step;
  logic                    bit_done;
  logic       [  MulW-1:0] diff_a;
  logic       [  MulW-1:0] diff_b;
  logic       [  MulW-1:0] diff_next;
  logic       [  MulW-1:0] add_a;
  logic       [  MulW-1:0] add_b;
  logic       [  MulW-1:0] sum_next;

  assign partial = below_q ? sum_q : diff_q;
  assign doubled = {partial[MulW-2:0], 1'b0};
  assign product = partial[HashW-1:0];
  assign busy = (state_q != MulIdle);
  assign add_step = add_q;

  // Correction adder: X - D at the first step, 2P - D when doubling, P + X - D when adding.
  // The operand selects come from decoded state flops, because a decode of state_q fanned out
  // to both adders was the slowest path of the flagship build.
  always_comb begin
    if (first_q) begin
      diff_a = MulW'(multiplicand_q);
    end else if (double_q) begin
      diff_a = doubled;
    end else begin
      diff_a = partial;
    end
    diff_b = add_step ? multiplicand_minus_d_q : ~MulW'(modulus);
  end

  assign diff_next = diff_a + diff_b + MulW'(!add_step);

  // Plain adder, held at zero outside add steps
  assign add_a = add_step ? partial : '0;
  assign add_b = add_step ? MulW'(multiplicand_q) : '0;
  assign sum_next = add_a + add_b;

  // Bit sequencing
  assign bit_done = add_step || !bits_q[HashW-1];

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      MulIdle: begin
        if (start) begin
          state_next = MulFirst;
        end
      end
      MulFirst, MulDouble: begin
        if (bits_q[HashW-1]) begin
          state_next = MulAdd;
        end else begin
          state_next = (count_q == '0) ? MulIdle : MulDouble;
        end
      end
      MulAdd: begin
        state_next = (count_q == '0) ? MulIdle : MulDouble;
      end
      default: state_next = MulIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= MulIdle;
      first_q  <= 1'b0;
      double_q <= 1'b0;
      add_q    <= 1'b0;
      count_q  <= '0;
    end else begin
      state_q  <= state_next;
      first_q  <= state_next == MulFirst;
      double_q <= state_next == MulDouble;
      add_q    <= state_next == MulAdd;
      if (start) begin
        count_q <= CountW'(HashW - 1);
      end else if (busy && bit_done && count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Operands
  always_ff @(posedge clk) begin
    if (start) begin
      multiplicand_q <= product;
      bits_q         <= multiplier;
    end else if (busy && bit_done) begin
      bits_q <= {bits_q[HashW-2:0], 1'b0};
    end
    if (state_q == MulFirst) begin
      multiplicand_minus_d_q <= diff_next;
    end
  end

  // Partial product
  always_ff @(posedge clk) begin
    if (preset) begin
      sum_q   <= MulW'(preset_value);
      below_q <= 1'b1;
    end else begin
      unique case (state_q)
        MulFirst: begin
          sum_q   <= '0;
          below_q <= 1'b1;
        end
        MulDouble: begin
          sum_q   <= doubled;
          diff_q  <= diff_next;
          below_q <= diff_next[MulW-1];
        end
        MulAdd: begin
          sum_q   <= sum_next;
          diff_q  <= diff_next;
          below_q <= diff_next[MulW-1];
        end
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy && !preset);
  assert property (@(posedge clk) disable iff (!rst_n)
                   first_q == (state_q == MulFirst) && double_q == (state_q == MulDouble)
                   && add_q == (state_q == MulAdd));
  assert property (@(posedge clk) disable iff (!rst_n) preset |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> product < modulus);
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(modulus));
  assert property (@(posedge clk) disable iff (!rst_n)
                   busy && state_next == MulIdle |=> product < modulus);
`endif

endmodule
