// APB4 manager for firmware accesses
module cal_apb_manager (
    input  logic        clk,
    input  logic        rst_n,
    output logic [15:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [3:0]  pstrb,
    output logic [2:0]  pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  typedef struct {
    bit        write;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0]  strb;
  } request_t;

  typedef struct {
    bit [31:0] rdata;
    bit        error;
    bit        done;
  } response_t;

  int unsigned max_wait_cycles = 20000;
  int unsigned stuck_accesses;
  int unsigned aborted_accesses;
  int unsigned idle_percent = 0;

  // Transfers whose setup phase directly follows the access phase of another transfer, in all
  // and where the two came from different sources
  int unsigned back_to_back;
  int unsigned handovers;
  int unsigned last_source;
  bit bus_idle = 1'b1;

  // One process runs the bus. Callers queue a request and wait for their ticket, which keeps
  // every call site small where the simulator inlines tasks. Requests are served in the order
  // they were queued, whichever process queued them.
  bit [52:0] requests[$];
  int unsigned request_sources[$];
  bit [31:0] response_rdata[int unsigned];
  bit [1:0] response_flags[int unsigned];
  int unsigned tickets_issued;
  int unsigned tickets_done;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  initial begin
    forever begin
      bit [52:0] request;
      int unsigned source;
      bit [31:0] rdata;
      bit error;
      bit done;
      int unsigned waited;

      // psel drops here, never in the step that starts the next transfer. Verilator commits a
      // process's non-blocking writes to one signal in the order of the statements, not the
      // order they ran, so a drop and a rise in one step left psel low on back-to-back accesses.
      if (requests.size() == 0) begin
        psel <= 1'b0;
        bus_idle = 1'b1;
        while (requests.size() == 0) @(posedge clk);
      end
      request = requests.pop_front();
      source = request_sources.pop_front();
      if (idle_percent != 0 && ($urandom % 100) < idle_percent) begin
        psel <= 1'b0;
        bus_idle = 1'b1;
        do @(posedge clk); while (idle_percent != 0 && ($urandom % 100) < idle_percent);
      end
      if (!bus_idle) begin
        back_to_back++;
        if (source != last_source) handovers++;
      end
      bus_idle = 1'b0;
      last_source = source;
      rdata = '0;
      error = 1'b0;
      done = 1'b0;

      // Setup phase
      pwrite <= request[52];
      paddr <= request[51:36];
      pwdata <= request[52] ? request[35:4] : $urandom;
      pstrb <= request[52] ? request[3:0] : 4'd0;
      pprot <= 3'($urandom);
      psel <= 1'b1;
      penable <= 1'b0;
      @(posedge clk);

      // Access phase, cut short by reset
      penable <= 1'b1;
      waited = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          aborted_accesses++;
          bus_idle = 1'b1;
          break;
        end
        if (pready) begin
          rdata = prdata;
          error = pslverr;
          done = 1'b1;
          break;
        end
        waited++;
        if (waited > max_wait_cycles) begin
          stuck_accesses++;
          $display("ERROR: APB access to 0x%04h held for more than %0d cycles", request[51:36],
                   max_wait_cycles);
          break;
        end
      end
      penable <= 1'b0;
      response_rdata[tickets_done] = rdata;
      response_flags[tickets_done] = {done, error};
      tickets_done++;
    end
  end

  // Returns done = 0 when reset cut the access short or pready never came.
  task automatic access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                        input bit [3:0] strb, output bit [31:0] rdata, output bit error,
                        output bit done, input int unsigned source = 0);
    int unsigned ticket = tickets_issued++;
    requests.push_back({write, addr, wdata, strb});
    request_sources.push_back(source);
    wait (tickets_done > ticket);
    rdata = response_rdata[ticket];
    {done, error} = response_flags[ticket];
    response_rdata.delete(ticket);
    response_flags.delete(ticket);
  endtask

endmodule
