// Row reads, Mmax and the two part buffers
//
// For each part we read the scheduling cell's set row, the CORESET row and set rows of scheduled
// cells into one of two buffers, while the emitter sends the descriptors of the part in the other.
// The first part of a set in the plan reads the set row of every cell the scheduling cell schedules
// with the set enabled and keeps the resulting Mmax. Later parts of the set read only their own
// carrier's row and take Mmax from what was kept.
module cal_budget_fetch #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                start,
    input  logic                  [   cal_pkg::CellW-1:0]                       plan_cell,
    input  logic                  [   cal_pkg::CellW-1:0]                       run_carrier,
    input  cal_pkg::cell_cfg_t    [cal_pkg::MaxCells-1:0]                       cell_cfg,
    input  cal_pkg::set_sum_t     [cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] set_sum,
    output logic                                                                fetch_idle,
    input  logic                                                                next_valid,
    output logic                                                                next_take,
    input  logic                  [    cal_pkg::SetW-1:0]                       next_set,
    input  logic                  [   cal_pkg::CellW-1:0]                       next_carrier,
    output logic                                                                row_req_valid,
    input  logic                                                                row_req_ready,
    output cal_pkg::row_req_t                                                   row_req,
    input  logic                                                                row_rsp_valid,
    input  cal_pkg::row_rsp_t                                                   row_rsp,
    output logic                                                                lookup,
    output cal_pkg::part_lookup_t                                               part_lookup,
    output logic                                                                head_ready,
    input  logic                                                                head_done,
    output cal_pkg::part_head_t                                                 part_head,
    output logic                                                                held,
    output logic                                                                busy
);

  import cal_pkg::*;
  import cal_bits_pkg::scan_t;
  import cal_bits_pkg::lowest_index;

  localparam int unsigned NumCells = Cfg.NumCells;
  localparam int unsigned NumBuffers = 2;

  typedef enum logic [1:0] {
    RowOwnSet,
    RowCoreset,
    RowCarrierSet
  } row_kind_e;

  typedef struct packed {
    row_kind_e        kind;
    logic [CellW-1:0] carrier;
    logic             buffer;
    logic             last;
  } row_info_t;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchOwnSet,
    FetchCoreset,
    FetchCarriers
  } fetch_state_e;

  typedef struct packed {
    logic [SetW-1:0]              set;
    logic                         common;
    logic [CoresetW-1:0]          coreset;
    logic [CellW-1:0]             carrier;
    logic                         kept;
    logic [SymbolMaskW-1:0]       symbols;
    logic                         scrambling_class;
    logic [NCceW-1:0]             n_cce;
    logic [15:0]                  scrambling_id;
    logic [NumLevels-1:0][MW-1:0] m_max;
  } set_buffer_t;

  // Fetch sequencer
  fetch_state_e fetch_state;
  logic [SetW-1:0] fetch_set;
  logic fill_buffer;
  logic [NumCells-1:0] fetch_readers;
  logic [NumBuffers-1:0] buffer_busy;
  logic [NumBuffers-1:0] buffer_ready;
  logic emit_buffer;
  logic req_free;
  logic req_load;
  row_info_t req_info;
  logic own_common;
  logic [CoresetW-1:0] own_coreset;
  logic [NumCells-1:0] readers;
  logic [NumCells-1:0] part_readers;
  logic fetch_kept;
  logic [CellW-1:0] lowest_reader;

  // Mmax of each set of the plan, with the sets whose first part has been fetched
  logic [NumSets-1:0] mmax_claimed;
  logic [NumSets-1:0][NumLevels-1:0][MW-1:0] mmax_kept;

  set_buffer_t [NumBuffers-1:0] buffer;

  assign fetch_idle = fetch_state == FetchIdle;
  assign next_take = fetch_idle && next_valid && !buffer_busy[fill_buffer];
  assign req_free = !row_req_valid || row_req_ready;
  assign req_load = req_free && !fetch_idle;
  assign lowest_reader = CellW'(lowest_index(scan_t'(fetch_readers)));

  // Every cell the plan cell schedules with the set enabled counts towards Mmax, joined or not.
  // Once the set's Mmax is kept, a part reads only its own carrier's row.
  always_comb begin
    own_common  = set_sum[plan_cell][fetch_set].common;
    own_coreset = set_sum[plan_cell][fetch_set].coreset;
    fetch_kept  = Cfg.CrossCarrier && mmax_claimed[fetch_set];
    for (int unsigned carrier = 0; carrier < NumCells; carrier++) begin
      readers[carrier] = Cfg.CrossCarrier && !own_common && CellW'(carrier) != plan_cell
          && cell_cfg[carrier].configured && cell_cfg[carrier].scheduled
          && cell_cfg[carrier].sched_cell == plan_cell && set_sum[carrier][fetch_set].enable;
      part_readers[carrier] = readers[carrier]
          && (!fetch_kept || CellW'(carrier) == buffer[fill_buffer].carrier);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state   <= FetchIdle;
      fill_buffer   <= 1'b0;
      row_req_valid <= 1'b0;
    end else begin
      if (start) begin
        fill_buffer <= 1'b0;
      end
      case (fetch_state)
        FetchIdle: begin
          if (next_take) begin
            fetch_state <= FetchOwnSet;
          end
        end
        FetchOwnSet: begin
          if (req_free) begin
            fetch_state <= FetchCoreset;
          end
        end
        FetchCoreset: begin
          if (req_free) begin
            if (fetch_readers == '0) begin
              fetch_state <= FetchIdle;
              fill_buffer <= !fill_buffer;
            end else begin
              fetch_state <= FetchCarriers;
            end
          end
        end
        FetchCarriers: begin
          if (req_free && (fetch_readers & (fetch_readers - 1'b1)) == '0) begin
            fetch_state <= FetchIdle;
            fill_buffer <= !fill_buffer;
          end
        end
        default: fetch_state <= FetchIdle;
      endcase
      if (req_load) begin
        row_req_valid <= 1'b1;
      end else if (row_req_ready) begin
        row_req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_take) begin
      fetch_set <= next_set;
    end
    if (req_load) begin
      row_req.cell_index <= plan_cell;
      row_req.row <= FirstSetRow + RowIdxW'(fetch_set);
      req_info.carrier <= plan_cell;
      req_info.buffer <= fill_buffer;
      req_info.last <= 1'b0;
      case (fetch_state)
        FetchOwnSet: begin
          req_info.kind <= RowOwnSet;
          fetch_readers <= part_readers;
        end
        FetchCoreset: begin
          row_req.row   <= RowIdxW'(own_coreset);
          req_info.kind <= RowCoreset;
          req_info.last <= fetch_readers == '0;
        end
        default: begin
          row_req.cell_index <= lowest_reader;
          req_info.kind <= RowCarrierSet;
          req_info.carrier <= lowest_reader;
          req_info.last <= (fetch_readers & (fetch_readers - 1'b1)) == '0;
          fetch_readers <= fetch_readers & (fetch_readers - 1'b1);
        end
      endcase
    end
  end

  // Row responses, taken exactly RowReadLatency cycles after the handshake
  logic [RowReadLatency-1:0] rsp_pending;
  row_info_t [RowReadLatency-1:0] rsp_info;
  logic capture_valid;
  // The carrier of a row is spent on the lookup flag before capture
  /* verilator lint_off UNUSEDSIGNAL */
  row_info_t capture_info;
  /* verilator lint_on UNUSEDSIGNAL */
  row_rsp_t capture_row;
  logic capture_lookup;
  row_kind_e rsp_kind;
  logic rsp_buffer;
  logic [CellW-1:0] rsp_carrier;
  logic rsp_lookup;
  // Only the class and sizes are looked at before capture
  /* verilator lint_off UNUSEDSIGNAL */
  set_row_t rsp_set;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_kind = rsp_info[RowReadLatency-1].kind;
  assign rsp_buffer = rsp_info[RowReadLatency-1].buffer;
  assign rsp_carrier = rsp_info[RowReadLatency-1].carrier;
  assign rsp_set = set_row_t'(row_rsp);
  assign rsp_lookup = rsp_kind != RowCoreset && rsp_carrier == buffer[rsp_buffer].carrier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pending   <= '0;
      capture_valid <= 1'b0;
    end else begin
      rsp_pending   <= {rsp_pending[RowReadLatency-2:0], row_req_valid && row_req_ready};
      capture_valid <= rsp_pending[RowReadLatency-1];
    end
  end

  // Variant lookup operands, loaded only for the set row of the part's carrier. The class of a
  // carrier row comes from the buffer, where the set's own row put it two rows earlier.
  always_ff @(posedge clk) begin
    if (row_req_valid && row_req_ready) begin
      rsp_info[0] <= req_info;
    end
    for (int unsigned stage = 1; stage < RowReadLatency; stage++) begin
      if (rsp_pending[stage-1]) begin
        rsp_info[stage] <= rsp_info[stage-1];
      end
    end
    if (rsp_pending[RowReadLatency-1]) begin
      capture_info <= rsp_info[RowReadLatency-1];
      capture_row <= row_rsp;
      capture_lookup <= rsp_lookup;
    end
    if (rsp_pending[RowReadLatency-1] && rsp_lookup) begin
      part_lookup.buffer <= rsp_buffer;
      part_lookup.size0 <= rsp_set.dci_size0;
      part_lookup.size1 <= rsp_set.dci_size1;
      part_lookup.same_sizes <= rsp_set.dci_size1 == rsp_set.dci_size0;
      part_lookup.has_size1 <= rsp_set.dci_size1 != '0;
      if (rsp_kind == RowOwnSet) begin
        part_lookup.scrambling_class <= rsp_set.scrambling_class;
      end else begin
        part_lookup.scrambling_class <= buffer[rsp_buffer].scrambling_class;
      end
    end
  end

  assign lookup = capture_valid && capture_lookup;

  // Rows carry fields that only the calendar and the store use
  /* verilator lint_off UNUSEDSIGNAL */
  set_row_t capture_set;
  coreset_row_t capture_coreset;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the set, the kept flag and Mmax are read from the capture's buffer
  /* verilator lint_off UNUSEDSIGNAL */
  set_buffer_t capture_buffer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic capture_kept;
  logic [NumLevels-1:0][MW-1:0] capture_m_max;

  assign capture_set = set_row_t'(capture_row);
  assign capture_coreset = coreset_row_t'(capture_row);
  assign capture_buffer = buffer[capture_info.buffer];
  assign capture_kept = Cfg.CrossCarrier && capture_buffer.kept;

  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      if (capture_set.m[level] > capture_buffer.m_max[level]) begin
        capture_m_max[level] = capture_set.m[level];
      end else begin
        capture_m_max[level] = capture_buffer.m_max[level];
      end
    end
  end

  // A buffer is ready two cycles after its last row, once its variant ids are picked
  logic [1:0] fill_done;
  logic [1:0] fill_done_buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_done <= '0;
    end else begin
      fill_done <= {fill_done[0], capture_valid && capture_info.last};
    end
  end

  always_ff @(posedge clk) begin
    fill_done_buffer <= {fill_done_buffer[0], capture_info.buffer};
  end

  // Buffer turns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_busy  <= '0;
      buffer_ready <= '0;
      emit_buffer  <= 1'b0;
      mmax_claimed <= '0;
    end else begin
      if (start) begin
        buffer_busy  <= '0;
        buffer_ready <= '0;
        emit_buffer  <= 1'b0;
        mmax_claimed <= '0;
      end
      if (next_take) begin
        buffer_busy[fill_buffer] <= 1'b1;
      end
      if (req_load && fetch_state == FetchOwnSet) begin
        mmax_claimed[fetch_set] <= 1'b1;
      end
      if (fill_done[1]) begin
        buffer_ready[fill_done_buffer[1]] <= 1'b1;
      end
      if (head_done) begin
        buffer_busy[emit_buffer] <= 1'b0;
        buffer_ready[emit_buffer] <= 1'b0;
        emit_buffer <= !emit_buffer;
      end
    end
  end

  // Buffer payloads, qualified by buffer_ready. Rows come back in request order, so the last row
  // of a set's first part is captured, and its Mmax kept, before any row of a later part of the
  // set. The kept values are cleared with every plan, and the store swaps a bank only while no plan
  // runs, so they always come from the bank of the part's own rows.
  logic [NumBuffers-1:0][NumLevels-1:0][MW-1:0] buffer_m;

  always_ff @(posedge clk) begin
    if (next_take) begin
      buffer[fill_buffer].carrier <= next_carrier;
    end
    if (req_load && fetch_state == FetchOwnSet) begin
      buffer[fill_buffer].set <= fetch_set;
      buffer[fill_buffer].common <= own_common;
      buffer[fill_buffer].coreset <= own_coreset;
      buffer[fill_buffer].kept <= fetch_kept;
    end
    if (capture_valid) begin
      case (capture_info.kind)
        RowOwnSet: begin
          buffer[capture_info.buffer].symbols <= capture_set.symbols;
          buffer[capture_info.buffer].scrambling_class <= capture_set.scrambling_class;
          buffer[capture_info.buffer].m_max <= capture_kept ? mmax_kept[capture_buffer.set]
              : capture_set.m;
        end
        RowCoreset: begin
          buffer[capture_info.buffer].n_cce <= capture_coreset.n_cce;
          buffer[capture_info.buffer].scrambling_id <= capture_coreset.scrambling_id;
        end
        default: begin
          buffer[capture_info.buffer].m_max <= capture_m_max;
        end
      endcase
    end
    if (capture_valid && capture_info.last && !capture_kept) begin
      if (capture_info.kind == RowCarrierSet) begin
        mmax_kept[capture_buffer.set] <= capture_m_max;
      end else begin
        mmax_kept[capture_buffer.set] <= capture_buffer.m_max;
      end
    end
    if (lookup) begin
      buffer_m[capture_info.buffer] <= capture_set.m;
    end
  end

  // Head of the two buffers, for the emitter
  // The class and the kept flag are spent before the part is emitted
  /* verilator lint_off UNUSEDSIGNAL */
  set_buffer_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head = buffer[emit_buffer];
  assign head_ready = buffer_ready[emit_buffer];

  always_comb begin
    part_head.buffer = emit_buffer;
    part_head.set = head.set;
    part_head.common = head.common;
    part_head.coreset = head.coreset;
    part_head.carrier = head.carrier;
    part_head.symbols = head.symbols;
    part_head.n_cce = head.n_cce;
    part_head.scrambling_id = head.scrambling_id;
    part_head.m = buffer_m[emit_buffer];
    part_head.m_max = head.m_max;
  end

  assign held = (buffer_busy[0] && buffer[0].carrier == run_carrier)
      || (buffer_busy[1] && buffer[1].carrier == run_carrier);
  assign busy = !fetch_idle || row_req_valid || rsp_pending != '0 || capture_valid
      || fill_done != '0 || buffer_busy != '0;

`ifndef SYNTHESIS
  logic row_req_held;

  assign row_req_held = row_req_valid && !row_req_ready;

  assert property (@(posedge clk) disable iff (!rst_n) row_req_held |=> row_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) row_req_held |=> $stable(row_req));

  // Responses arrive exactly when expected
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rsp_valid == rsp_pending[RowReadLatency-1]);

  // Each part looks up exactly once, before its buffer is ready
  logic [NumBuffers-1:0] capture_lookup_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_lookup_seen <= '0;
    end else begin
      if (next_take) begin
        capture_lookup_seen[fill_buffer] <= 1'b0;
      end
      if (lookup) begin
        capture_lookup_seen[capture_info.buffer] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup |-> !capture_lookup_seen[capture_info.buffer]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_valid && capture_info.last |-> lookup
                   || capture_lookup_seen[capture_info.buffer]);

  // A kept Mmax covers the carrier's own row, so the part's row never raises it
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_valid && capture_info.kind == RowCarrierSet && capture_kept
                   |-> capture_m_max == capture_buffer.m_max);

  // Buffers fill and drain in turn
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_valid |-> buffer_busy[capture_info.buffer]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_done |-> buffer_busy[emit_buffer] && buffer_ready[emit_buffer]);
`endif

endmodule
