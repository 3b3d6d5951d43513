// Occupancy tracker: CCE bitmaps and node table of the running plan and of its current carrier
//
// Each candidate reads its node word and its 16-bit chunk of the occasion bitmap, in the plan's
// global view and in the carrier's local view, and works out which variants and CCEs are new to
// each. The local counts are judged against the carrier's limits, and at the decision stage the
// candidate either commits to both views and emits an entry with what is new to the plan or, for a
// user-specific candidate that would break a limit, squashes. Once in, an operation never stalls,
// so we forward every write still in flight to the younger operations. Rollback undos take the
// same path and clear bits in the global view only.
module cal_tracker #(
    parameter cal_pkg::cal_cfg_t Cfg = cal_pkg::CfgFlagship
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          cand_valid,
    output logic                                          cand_ready,
    input  cal_pkg::cand_t                                cand,
    input  logic                                          plan_start,
    input  logic                                          carrier_start,
    input  cal_pkg::carrier_start_t                       carrier_info,
    input  cal_pkg::cell_cfg_t      [cal_pkg::MaxCells-1:0] cell_cfg,
    input  logic                                          undo_valid,
    output logic                                          undo_ready,
    input  cal_pkg::undo_t                                undo,
    input  logic                                          room,
    output logic                                          entry_valid,
    output cal_pkg::entry_t                               entry,
    output logic                                          set_end_valid,
    output cal_pkg::set_end_t                             set_end,
    output logic                                          idle
);

  import cal_pkg::*;

  // Sizes derived from the CCEs per occasion
  localparam int unsigned Cces = Cfg.CcesPerOccasion;
  localparam int unsigned StartW = $clog2(Cces);
  localparam int unsigned ChunkBits = 16;
  localparam int unsigned ChunkLowW = 4;
  localparam int unsigned Chunks = Cces / ChunkBits;
  localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned NodesPerOccasion = Cces + Cces / 2 + Cces / 4 + Cces / 8 + Cces / 16;
  localparam int unsigned NodeIdxW = $clog2(NodesPerOccasion);
  localparam int unsigned NodesPerWord = 4;
  localparam int unsigned LaneW = 2;
  localparam int unsigned WordW = NodesPerWord * MaxVariants;
  localparam int unsigned WordsPerOccasion = (NodesPerOccasion + NodesPerWord - 1) / NodesPerWord;
  localparam int unsigned NodeWords = MaxOccasions * WordsPerOccasion;
  localparam int unsigned NodeAddrW = $clog2(NodeWords);
  localparam int unsigned CountW = $clog2(MaxVariants + 1);
  localparam int unsigned CandRoomW = CandCntW + 1;
  localparam int unsigned CceRoomW = CceCntW + 1;

  if (Cces < ChunkBits || (1 << StartW) != Cces) begin : g_bad_size
    $error("CcesPerOccasion must be a power of two of at least 16");
  end

  // First node of each level within an occasion
  function automatic logic [NodeIdxW-1:0] level_offset(logic [LevelW-1:0] level);
    logic [NodeIdxW-1:0] offset;
    offset = '0;
    for (int unsigned lower = 0; lower < NumLevels - 1; lower++) begin
      if (lower < 32'(level)) begin
        offset = offset + NodeIdxW'(Cces >> lower);
      end
    end
    return offset;
  endfunction

  function automatic logic [NodeAddrW-1:0] occasion_base(logic [OccW-1:0] occasion);
    return NodeAddrW'(32'(occasion) * WordsPerOccasion);
  endfunction

  function automatic logic [ChunkBits-1:0] level_mask(logic [LevelW-1:0] level);
    case (level)
      3'd0: return 16'h0001;
      3'd1: return 16'h0003;
      3'd2: return 16'h000f;
      3'd3: return 16'h00ff;
      default: return 16'hffff;
    endcase
  endfunction

  function automatic logic [CountW-1:0] popcount16(logic [ChunkBits-1:0] bits);
    logic [CountW-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < ChunkBits; i++) begin
      count = count + CountW'(bits[i]);
    end
    return count;
  endfunction

  // Stage B forwarding, the same for both views. The node word comes from the youngest write in
  // flight to its address, else from the table, and the bitmap chunk takes the bits of the
  // candidates in stages C and D on top of the flops.
  function automatic logic [WordW-1:0] forward_word(
      logic from_c, logic [WordW-1:0] c_word, logic from_d, logic [WordW-1:0] d_word, logic from_e,
      logic [WordW-1:0] e_word, logic table_valid, logic [WordW-1:0] table_word);
    logic [WordW-1:0] word;
    if (from_c) begin
      word = c_word;
    end else if (from_d) begin
      word = d_word;
    end else if (from_e) begin
      word = e_word;
    end else if (table_valid) begin
      word = table_word;
    end else begin
      word = '0;
    end
    return word;
  endfunction

  function automatic logic [ChunkBits-1:0] forward_chunk(logic [ChunkBits-1:0] flops, logic from_c,
                                                         logic [ChunkBits-1:0] c_bits, logic from_d,
                                                         logic [ChunkBits-1:0] d_bits);
    logic [ChunkBits-1:0] chunk;
    chunk = flops;
    if (from_c) begin
      chunk = chunk | c_bits;
    end
    if (from_d) begin
      chunk = chunk | d_bits;
    end
    return chunk;
  endfunction

  typedef enum logic [1:0] {
    OpCand,
    OpSetEnd,
    OpUndo
  } op_kind_e;

  // One operation in flight. chunk_bits is the CCE range mask of a candidate until its new CCEs
  // are known, and the bits to set or clear in the global bitmap chunk after that. local_vids and
  // local_bits are the same for the carrier's local view.
  typedef struct packed {
    op_kind_e               kind;
    logic [TagW-1:0]        tag;
    logic [CellW-1:0]       carrier;
    logic [SetW-1:0]        set;
    logic                   common;
    logic [OccW-1:0]        occasion;
    logic [LevelW-1:0]      level;
    logic [CceW-1:0]        start;
    logic [MaxVariants-1:0] vids;
    logic [MaxVariants-1:0] local_vids;
    logic [NodeAddrW-1:0]   addr;
    logic [LaneW-1:0]       lane;
    logic [ChunkW-1:0]      chunk;
    logic [ChunkBits-1:0]   chunk_bits;
    logic [ChunkBits-1:0]   local_bits;
  } op_t;

  // Global view, and the carrier's totals, limits and squash
  logic [MaxOccasions-1:0][Chunks-1:0][ChunkBits-1:0] bitmap;
  logic [NodeWords-1:0] node_valid;
  logic [CandCntW-1:0] cand_total;
  logic [CceCntW-1:0] cce_total;
  logic [CandRoomW-1:0] cand_room;
  logic [CceRoomW-1:0] cce_room;
  logic [CandLimitW-1:0] cand_limit;
  logic [CceCntW-1:0] cce_limit;
  logic squash;

  // Pipeline
  logic a_valid;
  op_t a_op;
  logic b_valid;
  op_t b_op;
  logic b_word_valid;
  logic b_node_from_c;
  logic b_node_from_d;
  logic b_node_from_e;
  logic b_map_from_c;
  logic b_map_from_d;
  logic c_valid;
  op_t c_op;
  logic [WordW-1:0] c_word;
  logic d_valid;
  // The node lane is spent by stage D
  /* verilator lint_off UNUSEDSIGNAL */
  op_t d_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WordW-1:0] d_word;
  logic [CountW-1:0] d_new_cands;
  logic [CountW-1:0] d_new_cces;
  logic [ChunkBits-1:0] d_cce_delta;
  logic d_new_vids;
  logic d_fits_alone;
  logic d_fits_after;
  logic e_accept;
  logic e_wrote;
  logic [WordW-1:0] e_word;

  // Input select
  logic take_cand;
  logic take_undo;
  op_t cand_op;
  op_t undo_op;
  op_t in_op;

  assign undo_ready = 1'b1;
  assign cand_ready = room && !undo_valid;
  assign take_undo  = undo_valid;
  assign take_cand  = cand_valid && cand_ready;

  // Both operations get their own address logic, so the select comes last
  function automatic op_t locate(op_t op, logic [ChunkBits-1:0] delta, logic clearing);
    logic [  StartW-1:0] start;
    logic [NodeIdxW-1:0] node;
    start = StartW'(op.start);
    node = level_offset(op.level) + NodeIdxW'(start >> op.level);
    op.addr = occasion_base(op.occasion) + NodeAddrW'(node >> LaneW);
    op.lane = node[LaneW-1:0];
    op.chunk = ChunkW'(start >> ChunkLowW);
    if (clearing) begin
      op.chunk_bits = delta << start[ChunkLowW-1:0];
    end else begin
      op.chunk_bits = level_mask(op.level) << start[ChunkLowW-1:0];
    end
    op.local_vids = op.vids;
    op.local_bits = op.chunk_bits;
    return op;
  endfunction

  always_comb begin
    cand_op = '0;
    cand_op.kind = cand.set_end ? OpSetEnd : OpCand;
    cand_op.tag = cand.tag;
    cand_op.carrier = cand.carrier;
    cand_op.set = cand.set;
    cand_op.common = cand.common;
    cand_op.occasion = cand.occasion;
    cand_op.level = cand.level;
    cand_op.start = cand.start;
    cand_op.vids = cand.vids;
    cand_op = locate(cand_op, '0, 1'b0);

    undo_op = '0;
    undo_op.kind = OpUndo;
    undo_op.occasion = undo.occasion;
    undo_op.level = undo.level;
    undo_op.start = undo.start;
    undo_op.vids = undo.vids;
    undo_op = locate(undo_op, undo.cce_delta, 1'b1);

    in_op = take_undo ? undo_op : cand_op;
  end

  // Stage A: node table reads and hazard compares
  logic a_node_op;
  logic a_cand_op;
  logic b_node_op;
  logic c_node_op;
  logic d_node_op;
  logic a_hits_b_node;
  logic a_hits_c_node;
  logic a_hits_d_node;
  logic a_hits_b_map;
  logic a_hits_c_map;
  logic [WordW-1:0] node_rdata;

  assign a_node_op = a_valid && a_op.kind != OpSetEnd;
  assign a_cand_op = a_valid && a_op.kind == OpCand;
  assign b_node_op = b_valid && b_op.kind != OpSetEnd;
  assign c_node_op = c_valid && c_op.kind != OpSetEnd;
  assign d_node_op = d_valid && d_op.kind != OpSetEnd;

  assign a_hits_b_node = a_node_op && b_node_op && a_op.addr == b_op.addr;
  assign a_hits_c_node = a_node_op && c_node_op && a_op.addr == c_op.addr;
  assign a_hits_d_node = a_node_op && d_node_op && a_op.addr == d_op.addr;

  // Bitmap bits only need forwarding between candidates, because an undo is given its delta
  assign a_hits_b_map = a_cand_op && b_valid && b_op.kind == OpCand
      && a_op.occasion == b_op.occasion && a_op.chunk == b_op.chunk;
  assign a_hits_c_map = a_cand_op && c_valid && c_op.kind == OpCand
      && a_op.occasion == c_op.occasion && a_op.chunk == c_op.chunk;

  // Stage B: merge the node word and the bitmap chunk with the writes still in flight
  logic [WordW-1:0] b_word_seen;
  logic [MaxVariants-1:0] b_node_bits;
  logic [WordW-1:0] b_lane_vids;
  logic [ChunkBits-1:0] b_chunk_seen;
  logic [MaxVariants-1:0] b_local_node_bits;
  logic [ChunkBits-1:0] b_local_chunk_seen;
  op_t b_next_op;
  logic [WordW-1:0] b_next_word;

  always_comb begin
    b_word_seen = forward_word(
      b_node_from_c,
      c_word,
      b_node_from_d,
      d_word,
      b_node_from_e && e_wrote,
      e_word,
      b_word_valid,
      node_rdata
    );
    b_node_bits = b_word_seen[b_op.lane*MaxVariants+:MaxVariants];
    b_lane_vids = WordW'(b_op.vids) << (b_op.lane * MaxVariants);
    b_chunk_seen = forward_chunk(
      bitmap[b_op.occasion][b_op.chunk],
      b_map_from_c,
      c_op.chunk_bits,
      b_map_from_d,
      d_op.chunk_bits
    );

    b_next_op = b_op;
    if (b_op.kind == OpUndo) begin
      b_next_word = b_word_seen & ~b_lane_vids;
    end else begin
      b_next_word = b_word_seen | b_lane_vids;
      b_next_op.vids = b_op.vids & ~b_node_bits;
      b_next_op.chunk_bits = b_op.chunk_bits & ~b_chunk_seen;
      b_next_op.local_vids = b_op.vids & ~b_local_node_bits;
      b_next_op.local_bits = b_op.local_bits & ~b_local_chunk_seen;
    end
  end

  // Stage C: new counts for the carrier, compared with the rooms as they are and as they will be
  // after the candidate in stage D
  logic [CountW-1:0] c_new_cands;
  logic [CountW-1:0] c_new_cces;
  logic [CountW:0] c_cands_after;
  logic [CountW:0] c_cces_after;
  logic c_fits_alone;
  logic c_fits_after;

  assign c_new_cands = popcount16(c_op.local_vids);
  assign c_new_cces = popcount16(c_op.local_bits);
  assign c_cands_after = (CountW + 1)'(c_new_cands) + (CountW + 1)'(d_new_cands);
  assign c_cces_after = (CountW + 1)'(c_new_cces) + (CountW + 1)'(d_new_cces);
  assign c_fits_alone = !cand_room[CandRoomW-1]
      && cand_room[CandRoomW-2:0] >= (CandRoomW - 1)'(c_new_cands)
      && !cce_room[CceRoomW-1] && cce_room[CceRoomW-2:0] >= (CceRoomW - 1)'(c_new_cces);
  assign c_fits_after = !cand_room[CandRoomW-1]
      && cand_room[CandRoomW-2:0] >= (CandRoomW - 1)'(c_cands_after)
      && !cce_room[CceRoomW-1] && cce_room[CceRoomW-2:0] >= (CceRoomW - 1)'(c_cces_after);

  // Stage D: decision, picked with the registered accept of the candidate ahead
  logic d_cand;
  logic d_undo;
  logic d_fits;
  logic d_accept;
  logic d_squash;
  logic node_write;
  logic map_set;
  logic map_clear;
  logic over_limit;

  assign d_fits = e_accept ? d_fits_after : d_fits_alone;
  assign d_accept = d_cand && (d_op.common || (!squash && d_fits));
  assign d_squash = d_cand && !d_op.common && !d_accept;
  assign node_write = (d_accept && d_new_vids) || d_undo;
  assign map_set = d_accept;
  assign map_clear = d_undo;
  assign over_limit = cand_room[CandRoomW-1] || cce_room[CceRoomW-1];

  cal_ram_1r1w #(
      .Depth(NodeWords),
      .Width(WordW)
  ) u_nodes (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (a_node_op),
      .read_addr   (a_op.addr),
      .rdata       (node_rdata),
      .write_enable(node_write),
      .write_addr  (d_op.addr),
      .wdata       (d_word)
  );

  // Carrier-local view. Without cross-carrier scheduling every plan has one carrier and the global
  // view is cleared at each carrier start, so the local view is the global one.
  if (Cfg.CrossCarrier) begin : g_local
    logic [MaxOccasions-1:0][Chunks-1:0][ChunkBits-1:0] local_bitmap;
    logic [NodeWords-1:0] local_valid;
    logic [WordW-1:0] local_rdata;
    logic b_local_valid;
    logic [WordW-1:0] b_local_seen;
    logic [WordW-1:0] b_local_next_word;
    logic [WordW-1:0] c_local_word;
    logic [WordW-1:0] d_local_word;
    logic d_local_new_vids;
    logic local_node_write;
    logic [WordW-1:0] e_local_word;
    logic e_local_wrote;

    assign local_node_write = d_accept && d_local_new_vids;

    cal_ram_1r1w #(
        .Depth(NodeWords),
        .Width(WordW)
    ) u_local_nodes (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_enable (a_cand_op),
        .read_addr   (a_op.addr),
        .rdata       (local_rdata),
        .write_enable(local_node_write),
        .write_addr  (d_op.addr),
        .wdata       (d_local_word)
    );

    always_comb begin
      b_local_seen = forward_word(
        b_node_from_c,
        c_local_word,
        b_node_from_d,
        d_local_word,
        b_node_from_e && e_local_wrote,
        e_local_word,
        b_local_valid,
        local_rdata
      );
      b_local_node_bits = b_local_seen[b_op.lane*MaxVariants+:MaxVariants];
      b_local_next_word = b_local_seen | b_lane_vids;
      b_local_chunk_seen = forward_chunk(
        local_bitmap[b_op.occasion][b_op.chunk],
        b_map_from_c,
        c_op.local_bits,
        b_map_from_d,
        d_op.local_bits
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        b_local_valid <= 1'b0;
        e_local_wrote <= 1'b0;
      end else begin
        b_local_valid <= a_cand_op && local_valid[a_op.addr];
        e_local_wrote <= local_node_write;
      end
    end

    always_ff @(posedge clk) begin
      if (b_valid) begin
        c_local_word <= b_local_next_word;
      end
      if (c_valid) begin
        d_local_word <= c_local_word;
        d_local_new_vids <= c_op.local_vids != '0;
      end
      if (local_node_write) begin
        e_local_word <= d_local_word;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        local_bitmap <= '0;
        local_valid <= '0;
      end else if (carrier_start) begin
        local_bitmap <= '0;
        local_valid <= '0;
      end else begin
        for (int unsigned occasion = 0; occasion < MaxOccasions; occasion++) begin
          for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
            if (map_set && 32'(d_op.occasion) == occasion && 32'(d_op.chunk) == chunk) begin
              local_bitmap[occasion][chunk] <= local_bitmap[occasion][chunk] | d_op.local_bits;
            end
          end
        end
        if (local_node_write) begin
          local_valid[d_op.addr] <= 1'b1;
        end
      end
    end
  end else begin : g_global_only
    assign b_local_node_bits = b_node_bits;
    assign b_local_chunk_seen = b_chunk_seen;
  end

  // Stage valids and hazard flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
      d_cand <= 1'b0;
      d_undo <= 1'b0;
      b_word_valid <= 1'b0;
      b_node_from_c <= 1'b0;
      b_node_from_d <= 1'b0;
      b_node_from_e <= 1'b0;
      b_map_from_c <= 1'b0;
      b_map_from_d <= 1'b0;
      e_accept <= 1'b0;
      e_wrote <= 1'b0;
    end else begin
      a_valid <= take_cand || take_undo;
      b_valid <= a_valid;
      c_valid <= b_valid;
      d_valid <= c_valid;
      d_cand <= c_valid && c_op.kind == OpCand;
      d_undo <= c_valid && c_op.kind == OpUndo;
      b_word_valid <= a_node_op && node_valid[a_op.addr];
      b_node_from_c <= a_hits_b_node;
      b_node_from_d <= a_hits_c_node;
      b_node_from_e <= a_hits_d_node;
      b_map_from_c <= a_hits_b_map;
      b_map_from_d <= a_hits_c_map;
      e_accept <= d_accept;
      e_wrote <= node_write;
    end
  end

  // Stage payloads, qualified by the valids
  always_ff @(posedge clk) begin
    if (take_cand || take_undo) begin
      a_op <= in_op;
    end
    if (a_valid) begin
      b_op <= a_op;
    end
    if (b_valid) begin
      c_op   <= b_next_op;
      c_word <= b_next_word;
    end
    if (c_valid) begin
      d_op <= c_op;
      d_word <= c_word;
      d_new_cands <= c_new_cands;
      d_new_cces <= c_new_cces;
      d_fits_alone <= c_fits_alone;
      d_fits_after <= c_fits_after;
      d_cce_delta <= c_op.chunk_bits >> c_op.start[ChunkLowW-1:0];
      d_new_vids <= c_op.vids != '0;
    end
    if (node_write) begin
      e_word <= d_word;
    end
  end

  // Totals, limits and squash of the carrier. A rollback leaves them alone, because it always ends
  // the carrier.
  // Only the limits are loaded, and the scheduling fields are checked below
  /* verilator lint_off UNUSEDSIGNAL */
  cell_cfg_t start_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_cfg = cell_cfg[carrier_info.carrier];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_total <= '0;
      cce_total <= '0;
      cand_room <= '0;
      cce_room <= '0;
      cand_limit <= '0;
      cce_limit <= '0;
      squash <= 1'b0;
    end else if (carrier_start) begin
      cand_total <= '0;
      cce_total <= '0;
      cand_room <= CandRoomW'(start_cfg.cand_limit);
      cce_room <= CceRoomW'(start_cfg.cce_limit);
      cand_limit <= start_cfg.cand_limit;
      cce_limit <= start_cfg.cce_limit;
      squash <= 1'b0;
    end else begin
      if (d_accept) begin
        cand_total <= cand_total + CandCntW'(d_new_cands);
        cce_total  <= cce_total + CceCntW'(d_new_cces);
        cand_room  <= cand_room - CandRoomW'(d_new_cands);
        cce_room   <= cce_room - CceRoomW'(d_new_cces);
      end
      if (d_squash) begin
        squash <= 1'b1;
      end
    end
  end

  // Global bitmaps and word valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bitmap <= '0;
      node_valid <= '0;
    end else if (plan_start) begin
      bitmap <= '0;
      node_valid <= '0;
    end else begin
      for (int unsigned occasion = 0; occasion < MaxOccasions; occasion++) begin
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          if (32'(d_op.occasion) == occasion && 32'(d_op.chunk) == chunk) begin
            if (map_set) begin
              bitmap[occasion][chunk] <= bitmap[occasion][chunk] | d_op.chunk_bits;
            end else if (map_clear) begin
              bitmap[occasion][chunk] <= bitmap[occasion][chunk] & ~d_op.chunk_bits;
            end
          end
        end
      end
      if (node_write) begin
        node_valid[d_op.addr] <= 1'b1;
      end
    end
  end

  // Outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid   <= 1'b0;
      set_end_valid <= 1'b0;
    end else begin
      entry_valid   <= d_accept && d_new_vids;
      set_end_valid <= d_valid && d_op.kind == OpSetEnd;
    end
  end

  always_ff @(posedge clk) begin
    if (d_accept && d_new_vids) begin
      entry.plan_end <= 1'b0;
      entry.tag <= d_op.tag;
      entry.carrier <= d_op.carrier;
      entry.set <= d_op.set;
      entry.common <= d_op.common;
      entry.occasion <= d_op.occasion;
      entry.level <= d_op.level;
      entry.start <= d_op.start;
      entry.vids <= d_op.vids;
      entry.cce_delta <= d_cce_delta;
    end
    if (d_valid && d_op.kind == OpSetEnd) begin
      set_end.tag <= d_op.tag;
      set_end.set <= d_op.set;
      set_end.common <= d_op.common;
      set_end.overflow <= squash || over_limit;
      set_end.cand_total <= cand_total;
      set_end.cce_total <= cce_total;
    end
  end

  assign idle = !(a_valid || b_valid || c_valid || d_valid || entry_valid || set_end_valid);

`ifndef SYNTHESIS
  // Input handshakes
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && !cand_ready |=> cand_valid);
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && !cand_ready |=> $stable(cand));
  assert property (@(posedge clk) disable iff (!rst_n)
                   cand_valid && !cand.set_end |-> cand.vids != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   cand_valid && !cand.set_end |-> 32'(cand.start) < Cces
                   && (cand.start & ((CceW'(1) << cand.level) - 1'b1)) == '0);

  // Plan and carrier starts and undos only on a drained pipeline
  logic cands_in_flight;
  logic [ChunkBits-1:0] undo_excess;

  assign cands_in_flight = (a_valid && a_op.kind != OpUndo) || (b_valid && b_op.kind != OpUndo)
      || (c_valid && c_op.kind != OpUndo) || (d_valid && d_op.kind != OpUndo);
  assign undo_excess = undo.cce_delta & ~level_mask(undo.level);

  assert property (@(posedge clk) disable iff (!rst_n) plan_start |-> idle && !cand_valid);
  assert property (@(posedge clk) disable iff (!rst_n) carrier_start |-> idle && !cand_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(cand_valid && undo_valid));
  assert property (@(posedge clk) disable iff (!rst_n) undo_valid |-> !cands_in_flight);
  assert property (@(posedge clk) disable iff (!rst_n) undo_valid |-> undo_excess == '0);

  // A scheduled carrier belongs to the plan's scheduling cell
  assert property (@(posedge clk) disable iff (!rst_n)
                   carrier_start && carrier_info.carrier != carrier_info.cell_index |->
                   start_cfg.scheduled && start_cfg.sched_cell == carrier_info.cell_index);

  // An undo clears only bits that are set
  logic [ChunkBits-1:0] d_chunk_now;

  assign d_chunk_now = bitmap[d_op.occasion][d_op.chunk];

  assert property (@(posedge clk) disable iff (!rst_n)
                   b_valid && b_op.kind == OpUndo |-> (b_node_bits & b_op.vids) == b_op.vids);
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_undo |-> (d_chunk_now & d_op.chunk_bits) == d_op.chunk_bits);

  // What is new for the plan is new for the carrier
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_cand |-> (d_op.vids & ~d_op.local_vids) == '0
                   && (d_op.chunk_bits & ~d_op.local_bits) == '0);

  // The picked answer is the one a direct compare gives
  logic direct_fits;

  assign direct_fits = !cand_room[CandRoomW-1]
      && cand_room[CandRoomW-2:0] >= (CandRoomW - 1)'(d_new_cands)
      && !cce_room[CceRoomW-1] && cce_room[CceRoomW-2:0] >= (CceRoomW - 1)'(d_new_cces);

  assert property (@(posedge clk) disable iff (!rst_n) d_cand && !squash |-> d_fits == direct_fits);

  // A user-specific write keeps both totals within the limits
  assert property (@(posedge clk) disable iff (!rst_n)
                   d_accept && !d_op.common |=> cand_total <= CandCntW'(cand_limit)
                   && cce_total <= cce_limit);
  assert property (@(posedge clk) disable iff (!rst_n)
                   CandRoomW'(cand_limit) - CandRoomW'(cand_total) == cand_room
                   && CceRoomW'(cce_limit) - CceRoomW'(cce_total) == cce_room);
  assert property (@(posedge clk) disable iff (!rst_n)
                   squash && d_cand && !d_op.common |-> !d_accept);

  // Entries carry new variants, and outputs leave one at a time
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> entry.vids != '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_valid && set_end_valid));

  // Test plan cover points
  logic part_squashed;
  logic carrier_parts_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_squashed <= 1'b0;
      carrier_parts_seen <= 1'b0;
    end else if (carrier_start) begin
      part_squashed <= 1'b0;
      carrier_parts_seen <= 1'b0;
    end else if (d_valid && d_op.kind == OpSetEnd) begin
      part_squashed <= squash;
      carrier_parts_seen <= 1'b1;
    end
  end

  cov_exact_limit: cover property (@(posedge clk) disable iff (!rst_n)
      set_end_valid && !set_end.common && !set_end.overflow
      && (set_end.cand_total == CandCntW'(cand_limit) || set_end.cce_total == cce_limit));
  cov_squash_behind_overflow: cover property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_op.kind == OpSetEnd && !d_op.common && part_squashed);
  cov_identical_sets: cover property (@(posedge clk) disable iff (!rst_n)
      d_accept && carrier_parts_seen && d_op.local_vids == '0 && d_op.local_bits == '0);
`endif

endmodule
