// Flop-based synchronous FIFO
module cal_fifo #(
    parameter type         data_t = logic,
    parameter int unsigned Depth  = 2
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,
    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data,
    output logic  empty
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  data_t storage[Depth];
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] count;
  logic push;
  logic pop;

  assign in_ready = (count != CountW'(Depth));
  assign out_valid = (count != '0);
  assign empty = (count == '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_data = storage[read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PtrW'(Depth - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == PtrW'(Depth - 1)) ? '0 : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Payload storage, no reset
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> $stable(out_data));
`endif

endmodule
