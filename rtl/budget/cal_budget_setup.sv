// Part order, row reads, occasion and variant ids, and descriptors of the running plan
//
// A part is one set of the plan for one carrier. We fetch the parts carrier by carrier, the
// scheduling cell's own carrier first, read each part's rows into one of two buffers and send its
// descriptors from the other, so the reads of the next part hide behind the descriptors of this
// one. A part goes out only while its carrier is the one the budget engine runs, and the parts of
// a dropped carrier that were already fetched are discarded. Variant ids are given as the carrier's
// set row comes back and occasion ids as descriptors leave. Both maps live in the plan context.
module cal_budget_setup #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                start,
    input  cal_pkg::plan_req_t                                                  plan,
    input  logic               [      cal_pkg::CellW-1:0]                       plan_cell,
    input  logic               [       cal_pkg::TagW-1:0]                       plan_tag,
    input  logic                                                                run,
    input  logic               [      cal_pkg::CellW-1:0]                       run_carrier,
    input  logic                                                                stop,
    input  cal_pkg::cell_cfg_t [   cal_pkg::MaxCells-1:0]                       cell_cfg,
    input  cal_pkg::set_sum_t  [   cal_pkg::MaxCells-1:0][cal_pkg::NumSets-1:0] set_sum,
    output logic                                                                row_req_valid,
    input  logic                                                                row_req_ready,
    output cal_pkg::row_req_t                                                   row_req,
    input  logic                                                                row_rsp_valid,
    input  cal_pkg::row_rsp_t                                                   row_rsp,
    output logic                                                                desc_valid,
    input  logic                                                                desc_ready,
    output cal_pkg::desc_t                                                      desc,
    output logic                                                                set_started,
    output logic               [       cal_pkg::SetW-1:0]                       started_set,
    output logic               [   cal_pkg::MaxCells-1:0]                       plan_carriers,
    output logic               [       cal_pkg::SetW-1:0]                       part_count,
    output logic               [       cal_pkg::SetW-1:0]                       user_part_count,
    output logic                                                                held,
    output logic                                                                busy,
    output cal_pkg::ctx_t      [cal_pkg::NumContexts-1:0]                       ctx
);

  import cal_pkg::*;

  localparam int unsigned NumCells = Cfg.NumCells;
  localparam int unsigned SymbolBits = 14;
  localparam int unsigned VidCountW = $clog2(MaxVariants + 1);
  localparam int unsigned OccCountW = $clog2(MaxOccasions + 1);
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
    logic [SymbolBits-1:0]        symbols;
    logic                         scrambling_class;
    logic [NCceW-1:0]             n_cce;
    logic [15:0]                  scrambling_id;
    logic [NumLevels-1:0][MW-1:0] m_max;
  } set_buffer_t;

  function automatic logic [CellW-1:0] lowest_cell(logic [NumCells-1:0] mask);
    logic [CellW-1:0] index;
    index = '0;
    for (int carrier = NumCells - 1; carrier >= 0; carrier--) begin
      if (mask[carrier]) begin
        index = CellW'(carrier);
      end
    end
    return index;
  endfunction

  function automatic logic [SymW-1:0] lowest_symbol(logic [SymbolBits-1:0] mask);
    logic [SymW-1:0] index;
    index = '0;
    for (int symbol = SymbolBits - 1; symbol >= 0; symbol--) begin
      if (mask[symbol]) begin
        index = SymW'(symbol);
      end
    end
    return index;
  endfunction

  function automatic logic [SetW-1:0] set_index(logic [NumSets-1:0] onehot);
    logic [SetW-1:0] index;
    index = '0;
    for (int unsigned set = 0; set < NumSets; set++) begin
      if (onehot[set]) begin
        index = index | SetW'(set);
      end
    end
    return index;
  endfunction

  function automatic logic [OccW-1:0] occasion_index(logic [MaxOccasions-1:0] onehot);
    logic [OccW-1:0] index;
    index = '0;
    for (int unsigned occasion = 0; occasion < MaxOccasions; occasion++) begin
      if (onehot[occasion]) begin
        index = index | OccW'(occasion);
      end
    end
    return index;
  endfunction

  // Plan parts and their order
  logic [MaxCells-1:0][NumSets-1:0] carrier_mask;
  logic ordering;
  logic [NumSets-1:0] set_common;
  logic [NumSets-1:0][NumSets-1:0] ahead_next;
  logic [NumSets-1:0][NumSets-1:0] ahead;
  logic [MaxCells-1:0][NumSets-1:0] part_mask_next;
  logic [MaxCells-1:0][NumSets-1:0] part_mask;
  logic [MaxCells-1:0] carriers_next;
  logic [NumSets-1:0] remaining;
  logic [NumSets-1:0] first;

  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      set_common[set] = set_sum[plan_cell][set].common;
    end

    // ahead[set][other]: other is planned before set
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned other = 0; other < NumSets; other++) begin
        if (set_common[other]) begin
          ahead_next[set][other] = !set_common[set] || other < set;
        end else begin
          ahead_next[set][other] = !set_common[set]
              && set_sum[plan_cell][other].prio < set_sum[plan_cell][set].prio;
        end
      end
    end

    // A scheduled carrier joins only user-specific sets that its own cell has enabled
    for (int unsigned carrier = 0; carrier < MaxCells; carrier++) begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        if (carrier >= NumCells) begin
          part_mask_next[carrier][set] = 1'b0;
        end else if (CellW'(carrier) == plan_cell) begin
          part_mask_next[carrier][set] = carrier_mask[carrier][set];
        end else begin
          part_mask_next[carrier][set] = Cfg.CrossCarrier && carrier_mask[carrier][set]
              && !set_common[set] && cell_cfg[carrier].configured && cell_cfg[carrier].scheduled
              && cell_cfg[carrier].sched_cell == plan_cell && set_sum[carrier][set].enable;
        end
      end
      carriers_next[carrier] = part_mask_next[carrier] != '0;
    end

    for (int unsigned set = 0; set < NumSets; set++) begin
      first[set] = remaining[set] && !(|(remaining & ahead[set]));
    end

    part_count = SetW'($countones(part_mask[run_carrier]));
    user_part_count = SetW'($countones(part_mask[run_carrier] & ~set_common));
  end

  // Fetch sequencer, one carrier after the other
  fetch_state_e fetch_state;
  logic [CellW-1:0] fetch_carrier;
  logic [MaxCells-1:0] fetch_left;
  logic [SetW-1:0] fetch_set;
  logic fill_buffer;
  logic [NumCells-1:0] fetch_readers;
  logic [NumBuffers-1:0] buffer_busy;
  logic [NumBuffers-1:0] buffer_ready;
  logic fetch_dropped;
  logic carrier_advance;
  logic [CellW-1:0] next_carrier;
  logic fetch_begin;
  logic req_free;
  logic req_load;
  row_info_t req_info;
  logic own_common;
  logic [CoresetW-1:0] own_coreset;
  logic [NumCells-1:0] readers;

  assign fetch_dropped = stop && fetch_carrier == run_carrier;
  assign next_carrier = fetch_left[plan_cell] ? plan_cell : lowest_cell(NumCells'(fetch_left));
  assign carrier_advance = fetch_state == FetchIdle && remaining == '0 && fetch_left != '0;
  assign fetch_begin = fetch_state == FetchIdle && remaining != '0 && !fetch_dropped
      && !buffer_busy[fill_buffer];
  assign req_free = !row_req_valid || row_req_ready;
  assign req_load = req_free && fetch_state != FetchIdle;

  // Every cell the plan cell schedules with the set enabled counts towards Mmax, joined or not
  always_comb begin
    own_common  = set_sum[plan_cell][fetch_set].common;
    own_coreset = set_sum[plan_cell][fetch_set].coreset;
    for (int unsigned carrier = 0; carrier < NumCells; carrier++) begin
      readers[carrier] = Cfg.CrossCarrier && !own_common && CellW'(carrier) != plan_cell
          && cell_cfg[carrier].configured && cell_cfg[carrier].scheduled
          && cell_cfg[carrier].sched_cell == plan_cell && set_sum[carrier][fetch_set].enable;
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
          if (fetch_begin) begin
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
    if (carrier_advance) begin
      fetch_carrier <= next_carrier;
    end
    if (fetch_begin) begin
      fetch_set <= set_index(first);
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
          fetch_readers <= readers;
        end
        FetchCoreset: begin
          row_req.row   <= RowIdxW'(own_coreset);
          req_info.kind <= RowCoreset;
          req_info.last <= fetch_readers == '0;
        end
        default: begin
          row_req.cell_index <= lowest_cell(fetch_readers);
          req_info.kind <= RowCarrierSet;
          req_info.carrier <= lowest_cell(fetch_readers);
          req_info.last <= (fetch_readers & (fetch_readers - 1'b1)) == '0;
          fetch_readers <= fetch_readers & (fetch_readers - 1'b1);
        end
      endcase
    end
  end

  // Part buffers
  set_buffer_t [NumBuffers-1:0] buffer;
  logic [NumBuffers-1:0][NumLevels-1:0][MW-1:0] buffer_m;
  logic [NumBuffers-1:0][MaxVariants-1:0] buffer_vids;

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

  // Variant lookup operands, loaded only for the set row of the part's carrier. The class of a
  // carrier row comes from the buffer, where the set's own row put it two rows earlier.
  logic lookup_class;
  logic [DciW-1:0] size0;
  logic [DciW-1:0] size1;
  logic same_sizes;
  logic has_size1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pending   <= '0;
      capture_valid <= 1'b0;
    end else begin
      rsp_pending   <= {rsp_pending[RowReadLatency-2:0], row_req_valid && row_req_ready};
      capture_valid <= rsp_pending[RowReadLatency-1];
    end
  end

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
      size0 <= rsp_set.dci_size0;
      size1 <= rsp_set.dci_size1;
      same_sizes <= rsp_set.dci_size1 == rsp_set.dci_size0;
      has_size1 <= rsp_set.dci_size1 != '0;
      if (rsp_kind == RowOwnSet) begin
        lookup_class <= rsp_set.scrambling_class;
      end else begin
        lookup_class <= buffer[rsp_buffer].scrambling_class;
      end
    end
  end

  // Rows carry fields that only the calendar and the store use
  /* verilator lint_off UNUSEDSIGNAL */
  set_row_t capture_set;
  coreset_row_t capture_coreset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumLevels-1:0][MW-1:0] capture_m_max;

  assign capture_set = set_row_t'(capture_row);
  assign capture_coreset = coreset_row_t'(capture_row);

  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      if (capture_set.m[level] > buffer[capture_info.buffer].m_max[level]) begin
        capture_m_max[level] = capture_set.m[level];
      end else begin
        capture_m_max[level] = buffer[capture_info.buffer].m_max[level];
      end
    end
  end

  // Variant ids, two lookups per part. The hits are compared in the capture cycle and registered,
  // and the ids are picked a cycle later. The next lookup is always at least two rows behind, so it
  // sees the map after the pick. New ids are always the next one or two free ids, so we work in
  // one-hot form and never encode a hit on the way to the context write.
  logic [MaxVariants-1:0] vid_valid;
  logic [VidCountW-1:0] vid_count;
  logic lookup;
  logic [MaxVariants-1:0] size0_hit_next;
  logic [MaxVariants-1:0] size1_hit_next;
  logic pick;
  logic pick_buffer;
  logic [MaxVariants-1:0] size0_hit;
  logic [MaxVariants-1:0] size1_hit;
  logic [MaxVariants-1:0] vid_free;
  logic [MaxVariants-1:0] vid_free_next;
  logic new0;
  logic new1;
  logic [MaxVariants-1:0] size0_vid;
  logic [MaxVariants-1:0] size1_vid;
  logic [MaxVariants-1:0] alloc_first;
  logic [MaxVariants-1:0] alloc_second;
  logic [DciW-1:0] first_size;
  logic [MaxVariants-1:0] lookup_vids;
  // Working copies of the running plan's maps, so the lookups need no context select
  logic [MaxVariants-1:0] plan_vid_class;
  logic [MaxVariants-1:0][DciW-1:0] plan_vid_size;
  logic [MaxOccasions-1:0][CoresetW-1:0] plan_occ_coreset;
  logic [MaxOccasions-1:0][SymW-1:0] plan_occ_symbol;

  assign lookup = capture_valid && capture_lookup;

  always_comb begin
    for (int unsigned variant = 0; variant < MaxVariants; variant++) begin
      size0_hit_next[variant] = vid_valid[variant] && plan_vid_class[variant] == lookup_class
          && plan_vid_size[variant] == size0;
      size1_hit_next[variant] = vid_valid[variant] && plan_vid_class[variant] == lookup_class
          && plan_vid_size[variant] == size1;
    end
    vid_free = MaxVariants'(1) << vid_count;
    vid_free_next = vid_free << 1;

    new0 = size0_hit == '0;
    new1 = has_size1 && !same_sizes && size1_hit == '0;
    size0_vid = new0 ? vid_free : size0_hit;
    if (!has_size1) begin
      size1_vid = '0;
    end else if (same_sizes) begin
      size1_vid = size0_vid;
    end else if (!new1) begin
      size1_vid = size1_hit;
    end else if (new0) begin
      size1_vid = vid_free_next;
    end else begin
      size1_vid = vid_free;
    end
    lookup_vids  = size0_vid | size1_vid;

    alloc_first  = (new0 || new1) ? vid_free : '0;
    alloc_second = (new0 && new1) ? vid_free_next : '0;
    first_size   = new0 ? size0 : size1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick <= 1'b0;
    end else begin
      pick <= lookup;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup) begin
      size0_hit <= size0_hit_next;
      size1_hit <= size1_hit_next;
      pick_buffer <= capture_info.buffer;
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

  // Descriptor emission
  logic emit_buffer;
  logic emit_active;
  logic [SymW-1:0] cur_symbol;
  logic [SymbolBits-1:0] rest_symbols;
  logic emit_ready;
  logic emit_begin;
  logic emit_skip;
  logic emit_load;
  logic last_desc;
  // The class is spent on the variant ids before the part is emitted
  /* verilator lint_off UNUSEDSIGNAL */
  set_buffer_t emit_set;
  /* verilator lint_on UNUSEDSIGNAL */

  assign emit_set   = buffer[emit_buffer];
  assign emit_ready = !emit_active && buffer_ready[emit_buffer] && emit_set.carrier == run_carrier;
  assign emit_begin = emit_ready && run && !stop;
  assign emit_skip  = emit_ready && stop;
  assign emit_load  = emit_active && (!desc_valid || desc_ready);
  assign last_desc  = rest_symbols == '0;

  // Occasion ids
  logic [MaxOccasions-1:0] occ_valid;
  logic [OccCountW-1:0] occ_count;
  logic [MaxOccasions-1:0] occ_hit;
  logic occ_new;
  logic [OccW-1:0] occ_id;
  logic [MaxOccasions-1:0] occ_free;
  logic [CoresetW-1:0] emit_coreset;

  always_comb begin
    for (int unsigned occasion = 0; occasion < MaxOccasions; occasion++) begin
      occ_hit[occasion] = occ_valid[occasion] && plan_occ_coreset[occasion] == emit_coreset
          && plan_occ_symbol[occasion] == cur_symbol;
    end
    occ_new  = occ_hit == '0;
    occ_id   = occ_new ? OccW'(occ_count) : occasion_index(occ_hit);
    occ_free = MaxOccasions'(1) << occ_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_mask <= '0;
      ordering <= 1'b0;
      ahead <= '0;
      part_mask <= '0;
      plan_carriers <= '0;
      fetch_left <= '0;
      remaining <= '0;
      buffer_busy <= '0;
      buffer_ready <= '0;
      emit_buffer <= 1'b0;
      emit_active <= 1'b0;
      desc_valid <= 1'b0;
      vid_valid <= '0;
      vid_count <= '0;
      occ_valid <= '0;
      occ_count <= '0;
    end else begin
      ordering <= start;
      if (start) begin
        carrier_mask <= plan.carrier_mask;
        fetch_left <= '0;
        remaining <= '0;
        buffer_busy <= '0;
        buffer_ready <= '0;
        emit_buffer <= 1'b0;
        vid_valid <= '0;
        vid_count <= '0;
        occ_valid <= '0;
        occ_count <= '0;
      end
      if (ordering) begin
        ahead <= ahead_next;
        part_mask <= part_mask_next;
        plan_carriers <= carriers_next;
        fetch_left <= carriers_next;
      end

      if (carrier_advance) begin
        remaining <= part_mask[next_carrier];
        fetch_left[next_carrier] <= 1'b0;
      end else if (fetch_dropped) begin
        remaining <= '0;
      end else if (fetch_begin) begin
        remaining <= remaining & ~first;
      end
      if (fetch_begin) begin
        buffer_busy[fill_buffer] <= 1'b1;
      end
      if (fill_done[1]) begin
        buffer_ready[fill_done_buffer[1]] <= 1'b1;
      end

      if (pick) begin
        vid_count <= vid_count + VidCountW'(new0) + VidCountW'(new1);
        vid_valid <= vid_valid | alloc_first | alloc_second;
      end

      if (emit_begin) begin
        emit_active <= 1'b1;
      end
      if (emit_load) begin
        if (occ_new) begin
          occ_valid <= occ_valid | occ_free;
          occ_count <= occ_count + 1'b1;
        end
        if (last_desc) begin
          emit_active <= 1'b0;
        end
      end
      if ((emit_load && last_desc) || emit_skip) begin
        buffer_busy[emit_buffer] <= 1'b0;
        buffer_ready[emit_buffer] <= 1'b0;
        emit_buffer <= !emit_buffer;
      end

      if (emit_load) begin
        desc_valid <= 1'b1;
      end else if (desc_ready) begin
        desc_valid <= 1'b0;
      end
    end
  end

  // Buffer payloads, qualified by buffer_ready
  always_ff @(posedge clk) begin
    if (fetch_begin) begin
      buffer[fill_buffer].carrier <= fetch_carrier;
    end
    if (req_load && fetch_state == FetchOwnSet) begin
      buffer[fill_buffer].set <= fetch_set;
      buffer[fill_buffer].common <= own_common;
      buffer[fill_buffer].coreset <= own_coreset;
    end
    if (capture_valid) begin
      case (capture_info.kind)
        RowOwnSet: begin
          buffer[capture_info.buffer].symbols <= capture_set.symbols;
          buffer[capture_info.buffer].scrambling_class <= capture_set.scrambling_class;
          buffer[capture_info.buffer].m_max <= capture_set.m;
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
    if (lookup) begin
      buffer_m[capture_info.buffer] <= capture_set.m;
    end
    if (pick) begin
      buffer_vids[pick_buffer] <= lookup_vids;
    end
  end

  // Emission walk, first symbols ascending
  always_ff @(posedge clk) begin
    if (emit_begin) begin
      emit_coreset <= emit_set.coreset;
      cur_symbol <= lowest_symbol(emit_set.symbols);
      rest_symbols <= emit_set.symbols & (emit_set.symbols - 1'b1);
    end else if (emit_load && rest_symbols != '0) begin
      cur_symbol <= lowest_symbol(rest_symbols);
      rest_symbols <= rest_symbols & (rest_symbols - 1'b1);
    end
    if (emit_load) begin
      desc.tag <= plan_tag;
      desc.cell_index <= plan_cell;
      desc.carrier <= emit_set.carrier;
      desc.set <= emit_set.set;
      desc.common <= emit_set.common;
      desc.coreset <= emit_coreset;
      desc.occasion <= occ_id;
      desc.n_cce <= emit_set.n_cce;
      desc.n_ci <= emit_set.common ? '0 : cell_cfg[emit_set.carrier].n_ci;
      desc.m <= buffer_m[emit_buffer];
      desc.m_max <= emit_set.m_max;
      desc.vids <= buffer_vids[emit_buffer];
      desc.set_last <= last_desc;
    end
  end

  // Working maps, updated at once for the next lookup
  always_ff @(posedge clk) begin
    for (int unsigned occasion = 0; occasion < MaxOccasions; occasion++) begin
      if (emit_load && occ_new && occ_free[occasion]) begin
        plan_occ_coreset[occasion] <= emit_coreset;
        plan_occ_symbol[occasion]  <= cur_symbol;
      end
    end
    for (int unsigned variant = 0; variant < MaxVariants; variant++) begin
      if (pick && alloc_first[variant]) begin
        plan_vid_class[variant] <= lookup_class;
        plan_vid_size[variant]  <= first_size;
      end
      if (pick && alloc_second[variant]) begin
        plan_vid_class[variant] <= lookup_class;
        plan_vid_size[variant]  <= size1;
      end
    end
  end

  // Context writes trail the working maps by a cycle to keep the tag select off the lookup path.
  // The emitter reads an id only after entries of its set have passed the tracker.
  logic [MaxOccasions-1:0] occ_write;
  logic [CoresetW-1:0] occ_write_coreset;
  logic [SymW-1:0] occ_write_symbol;
  logic [15:0] occ_write_scrambling_id;
  logic [MaxVariants-1:0] vid_write_first;
  logic [MaxVariants-1:0] vid_write_second;
  logic vid_write_class;
  logic [DciW-1:0] vid_write_first_size;
  logic [DciW-1:0] vid_write_second_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_write <= '0;
      vid_write_first <= '0;
      vid_write_second <= '0;
    end else begin
      occ_write <= (emit_load && occ_new) ? occ_free : '0;
      vid_write_first <= pick ? alloc_first : '0;
      vid_write_second <= pick ? alloc_second : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_load && occ_new) begin
      occ_write_coreset <= emit_coreset;
      occ_write_symbol <= cur_symbol;
      occ_write_scrambling_id <= emit_set.scrambling_id;
    end
    if (pick) begin
      vid_write_class <= lookup_class;
      vid_write_first_size <= first_size;
      vid_write_second_size <= size1;
    end
  end

  // Plan contexts
  always_ff @(posedge clk) begin
    if (start) begin
      ctx[plan.tag].cell_index <= plan.cell_index;
      ctx[plan.tag].frame <= plan.frame;
      ctx[plan.tag].slot <= plan.slot;
      ctx[plan.tag].arrival <= plan.arrival;
      ctx[plan.tag].cell_id <= cell_cfg[plan.cell_index].cell_id;
      ctx[plan.tag].c_rnti <= cell_cfg[plan.cell_index].c_rnti;
    end
    for (int unsigned occasion = 0; occasion < MaxOccasions; occasion++) begin
      if (occ_write[occasion]) begin
        ctx[plan_tag].occ_coreset[occasion] <= occ_write_coreset;
        ctx[plan_tag].occ_symbol[occasion] <= occ_write_symbol;
        ctx[plan_tag].occ_scrambling_id[occasion] <= occ_write_scrambling_id;
      end
    end
    for (int unsigned variant = 0; variant < MaxVariants; variant++) begin
      if (vid_write_first[variant]) begin
        ctx[plan_tag].vid_class[variant] <= vid_write_class;
        ctx[plan_tag].vid_size[variant]  <= vid_write_first_size;
      end
      if (vid_write_second[variant]) begin
        ctx[plan_tag].vid_class[variant] <= vid_write_class;
        ctx[plan_tag].vid_size[variant]  <= vid_write_second_size;
      end
    end
  end

  assign set_started = emit_begin;
  assign started_set = emit_set.set;
  assign held = (buffer_busy[0] && buffer[0].carrier == run_carrier)
      || (buffer_busy[1] && buffer[1].carrier == run_carrier);
  assign busy = ordering || fetch_state != FetchIdle || fetch_left != '0 || remaining != '0
      || row_req_valid || rsp_pending != '0 || capture_valid || pick || fill_done != '0
      || buffer_busy != '0 || emit_active || desc_valid || occ_write != '0
      || vid_write_first != '0;

`ifndef SYNTHESIS
  // Output handshakes
  logic row_req_held;
  logic desc_held;

  assign row_req_held = row_req_valid && !row_req_ready;
  assign desc_held = desc_valid && !desc_ready;

  assert property (@(posedge clk) disable iff (!rst_n) row_req_held |=> row_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) row_req_held |=> $stable(row_req));
  assert property (@(posedge clk) disable iff (!rst_n) desc_held |=> desc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) desc_held |=> $stable(desc));

  // Responses arrive exactly when expected
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rsp_valid == rsp_pending[RowReadLatency-1]);

  // A new plan finds the setup drained
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // Every part sends at least one descriptor, and only parts of the running carrier go out
  assert property (@(posedge clk) disable iff (!rst_n)
                   emit_begin |-> emit_set.symbols != '0 && part_mask[run_carrier][emit_set.set]);

  // The id maps never run out, and a lookup never meets the pick of the one before
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick |-> 32'(vid_count) + 32'(new0) + 32'(new1) <= MaxVariants);
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> $onehot0(size0_hit));
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> $onehot0(size1_hit));
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup && pick));

  // Each part looks up exactly once, before its buffer is ready
  logic [NumBuffers-1:0] capture_lookup_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_lookup_seen <= '0;
    end else begin
      if (fetch_begin) begin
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
  assert property (@(posedge clk) disable iff (!rst_n)
                   emit_load && occ_new |-> 32'(occ_count) < MaxOccasions);

  // Buffers fill and drain in turn
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_valid |-> buffer_busy[capture_info.buffer]);
  assert property (@(posedge clk) disable iff (!rst_n)
                   emit_active |-> buffer_busy[emit_buffer] && buffer_ready[emit_buffer]);
`endif

endmodule
