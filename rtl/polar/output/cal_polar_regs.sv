// Polar decoder APB4 registers, counters and interrupt
//
// The register is sampled at the end of the setup phase and the read data, the error flag and
// pready all leave from flops, so an access takes two cycles with no wait state. Writes act at the
// end of the access phase. A counter write and an event in the same cycle leave the counter at 0,
// while an IRQ_STATUS clear and a set of the same bit leave it set.
`include "cal_polar_typedef.svh"

module cal_polar_regs #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    parameter type events_t = cal_polar_pkg::events_t
) (
    input logic clk,
    input logic rst_n,

    input  logic [cal_polar_pkg::ApbAddrW-1:0] paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [                       31:0] pwdata,
    input  logic [                        3:0] pstrb,
    input  logic [                        2:0] pprot,
    output logic [                       31:0] prdata,
    output logic                               pready,
    output logic                               pslverr,

    input  events_t events,
    input  logic    status_idle,
    input  logic    status_core_busy,
    input  logic    status_rsp_pending,
    output logic    irq
);

  import cal_polar_pkg::*;

  localparam int unsigned CounterIdxW = $clog2(NumCounters);
  localparam int unsigned IncrementW = `CAL_POLAR_INDEX_W(Cfg.Sizes) + 1;

  // Counters in address order from RegCntJobs
  localparam int unsigned CountJobs = 0;
  localparam int unsigned CountDecodes = 1;
  localparam int unsigned CountFound = 2;
  localparam int unsigned CountCrcStops = 3;
  localparam int unsigned CountMetricStops = 4;
  localparam int unsigned CountSizesSkipped = 5;
  localparam int unsigned CountReqErrors = 6;
  localparam int unsigned CountLlrErrors = 7;
  localparam int unsigned CountIdDiscards = 8;

  localparam logic [31:0] BuildValue = {
    4'(Cfg.IntBits),
    4'(Cfg.ChanBits),
    4'(Cfg.Rntis),
    4'(Cfg.Sizes),
    8'(Cfg.PePerPath),
    8'(Cfg.ListSize)
  };

  // Address decode
  logic                                 access;
  logic                                 sample;
  logic                                 held;
  logic                                 write_access;
  logic                                 listed;
  logic                                 read_only;
  logic                                 counter_hit;
  logic [CounterIdxW-1:0]               counter_index;
  logic [           31:0]               read_value;

  logic [    NumIrqs-1:0]               irq_status;
  logic [    NumIrqs-1:0]               irq_enable;
  logic [NumCounters-1:0][CounterW-1:0] counter;

  // An access phase that was not sampled (its setup phase fell in reset) samples and waits a cycle
  assign access = psel && penable;
  assign sample = psel && (!penable || !held);
  assign write_access = access && held && pwrite;

  always_comb begin
    listed = 1'b1;
    read_only = 1'b0;
    counter_hit = 1'b0;
    counter_index = '0;
    read_value = '0;
    case (paddr)
      RegId: begin
        read_only  = 1'b1;
        read_value = IdValue;
      end
      RegBuild: begin
        read_only  = 1'b1;
        read_value = BuildValue;
      end
      RegStatus: begin
        read_only  = 1'b1;
        read_value = {29'd0, status_rsp_pending, status_core_busy, status_idle};
      end
      RegIrqStatus: read_value = 32'(irq_status);
      RegIrqEnable: read_value = 32'(irq_enable);
      RegCntJobs, RegCntDecodes, RegCntFound, RegCntCrcStops, RegCntMetricStops,
          RegCntSizesSkipped, RegCntReqErrors, RegCntLlrErrors, RegCntIdDiscards: begin
        counter_hit   = 1'b1;
        counter_index = CounterIdxW'((paddr - RegCntJobs) >> 2);
        for (int index = 0; index < NumCounters; index++) begin
          if (counter_index == CounterIdxW'(index)) begin
            read_value = counter[index];
          end
        end
      end
      default: listed = 1'b0;
    endcase
  end

  // Read data and error flag of the sampled access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held    <= 1'b0;
      prdata  <= '0;
      pslverr <= 1'b0;
    end else begin
      held    <= sample;
      prdata  <= sample && !pwrite && listed ? read_value : '0;
      pslverr <= sample && (!listed || (pwrite && read_only));
    end
  end

  assign pready = held;

  // Interrupt status and enable
  logic [NumIrqs-1:0] irq_set;
  logic [NumIrqs-1:0] irq_clear;

  assign irq_set[IrqReqError] = events.req_error;
  assign irq_set[IrqLlrError] = events.llr_error;
  assign irq_clear = write_access && paddr == RegIrqStatus ? pwdata[NumIrqs-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (write_access && paddr == RegIrqEnable) begin
        irq_enable <= pwdata[NumIrqs-1:0];
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Saturating counters, cleared by any write
  logic [NumCounters-1:0][IncrementW-1:0] increment;

  always_comb begin
    increment = '0;
    increment[CountJobs] = IncrementW'(events.job);
    increment[CountDecodes] = IncrementW'(events.decode);
    increment[CountFound] = IncrementW'(events.found);
    increment[CountCrcStops] = IncrementW'(events.crc_stop);
    increment[CountMetricStops] = IncrementW'(events.metric_stop);
    increment[CountSizesSkipped] = events.sizes_skipped;
    increment[CountReqErrors] = IncrementW'(events.req_error);
    increment[CountLlrErrors] = IncrementW'(events.llr_error);
    increment[CountIdDiscards] = IncrementW'(events.id_discard);
  end

  // The events arrive late in the cycle, so only the low bits add them. The upper part and its
  // increment come from the counter flops alone, and the carry of the low part picks one.
  for (genvar index = 0; index < NumCounters; index++) begin : g_counter
    logic                         clear;
    logic [         IncrementW:0] low_sum;
    logic [CounterW-1:IncrementW] upper;
    logic [CounterW-1:IncrementW] upper_next;
    logic                         upper_full;
    logic [         CounterW-1:0] count_next;

    assign clear = write_access && counter_hit && counter_index == CounterIdxW'(index);
    assign upper = counter[index][CounterW-1:IncrementW];
    assign upper_next = upper + 1'b1;
    assign upper_full = &upper;
    assign low_sum = {1'b0, counter[index][IncrementW-1:0]} + {1'b0, increment[index]};

    always_comb begin
      if (!low_sum[IncrementW]) begin
        count_next = {upper, low_sum[IncrementW-1:0]};
      end else if (upper_full) begin
        count_next = '1;
      end else begin
        count_next = {upper_next, low_sum[IncrementW-1:0]};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter[index] <= '0;
      end else if (clear) begin
        counter[index] <= '0;
      end else if (increment[index] != '0) begin
        counter[index] <= count_next;
      end
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{pstrb, pprot, pwdata[31:NumIrqs]};

`ifndef SYNTHESIS
  // Two-cycle transfers, and read data only in the completing cycle of a good read. The sampled
  // rst_n in the antecedents leaves out the cycle in which the reset is released, because disable
  // iff sees the new value while the flops still take the reset at that edge.
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && psel && !penable |=> pready);
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && access && !held |=> pready);
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> !pslverr && prdata == '0);
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      {paddr, pwrite, pwdata}
  ));

  // Interrupt status: a set is never lost to a clear
  assert property (@(posedge clk) disable iff (!rst_n) |irq_set |=> (irq_status & $past(
      irq_set
  )) == $past(
      irq_set
  ));
  assert property (@(posedge clk) disable iff (!rst_n) int'(events.sizes_skipped) <= Cfg.Sizes);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}));
`endif

endmodule
