// APB4 manager of the polar decoder testbench
`timescale 1ns / 1ps

module cal_polar_tb_apb (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               test_mode,
    output logic [cal_polar_pkg::ApbAddrW-1:0] paddr,
    output logic                               psel,
    output logic                               penable,
    output logic                               pwrite,
    output logic [                       31:0] pwdata,
    output logic [                        3:0] pstrb,
    output logic [                        2:0] pprot,
    input  logic [                       31:0] prdata,
    input  logic                               pready,
    input  logic                               pslverr
);

  bit busy;
  bit hold_through_reset;
  int unsigned accesses;
  int unsigned wait_states;
  int unsigned aborted;
  int unsigned handovers;
  int unsigned timing_errors;
  longint unsigned access_time;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Cycles since the reset pin rose, counted at each rising edge. The synchronized reset rises
  // at the second edge, so the first cycle after reset ends at the third. Test mode takes the
  // reset from the pin.
  int unsigned first_cycle;
  int unsigned cycles_out_of_reset;
  bit reset_seen;
  bit completed;

  // The caller starts right after a rising edge, so the setup phase fills the current cycle, and
  // a call made as the last one returns starts the next setup phase at once. pstrb and pprot are
  // random, since the decoder ignores both. A reset drops the transfer unless hold_through_reset
  // is set, which keeps it until pready.
  task automatic access (input bit write, input bit [cal_polar_pkg::ApbAddrW-1:0] addr,
                         input bit [31:0] wdata, output bit [31:0] rdata, output bit error,
                         output bit done);
    int unsigned waited = 0;
    while (busy) @(posedge clk);
    busy  = 1'b1;
    rdata = '0;
    error = 1'b0;
    done  = 1'b0;

    // Setup phase
    paddr <= addr;
    pwrite <= write;
    pwdata <= write ? wdata : $urandom;
    pstrb <= 4'($urandom);
    pprot <= 3'($urandom);
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);

    // Access phase
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n && !hold_through_reset) begin
        aborted++;
        break;
      end
      if (pready && rst_n) begin
        rdata = prdata;
        error = pslverr;
        done = 1'b1;
        access_time = $time;
        break;
      end
      if (rst_n && waited++ > 64) break;
    end
    accesses++;
    busy = 1'b0;
  endtask

  // The bus goes idle after a transfer that no caller follows in the time step of its last edge.
  // The release is made just after that edge, in a time step of its own, because Verilator keeps
  // the first of two nonblocking writes of psel in one time step of a suspended process, which
  // would drop the setup phase of a back-to-back transfer.
  always @(posedge clk) begin
    #0.05;
    if (!busy) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end
  end

  // Register timing of the specification, in every cycle after the first reset. pready is high
  // in each access cycle outside reset, except that an access phase reaching the first cycle
  // after reset waits there for one cycle. prdata and pslverr are 0 outside the completing cycle,
  // and prdata is 0 on a write and on an error.
  always @(posedge clk) begin
    bit expect_ready;
    bit completing;
    cycles_out_of_reset = !rst_n ? 0 : cycles_out_of_reset < 8 ? cycles_out_of_reset + 1 : 8;
    first_cycle = test_mode ? 1 : 3;
    expect_ready = psel && penable && cycles_out_of_reset > first_cycle;
    completing = psel && penable && pready;
    if (reset_seen &&
        (pready !== expect_ready || ((!completing || pwrite || pslverr) && prdata !== '0) ||
         (!completing && pslverr !== 1'b0))) begin
      if (timing_errors++ < 4)
        $display(
            "[%0t] APB: psel %b penable %b pwrite %b, %0d cycles after reset: pready %b prdata %h pslverr %b",
            $time,
            psel,
            penable,
            pwrite,
            cycles_out_of_reset,
            pready,
            prdata,
            pslverr
        );
    end
    if (psel && penable && !pready && cycles_out_of_reset >= first_cycle) wait_states++;
    if (completed && psel && !penable) handovers++;
    completed = completing;
    if (!rst_n) reset_seen = 1'b1;
  end

endmodule
