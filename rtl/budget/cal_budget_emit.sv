// Variant and occasion ids, descriptors and plan contexts
//
// Variant ids are given as the set row of a part's carrier comes back, and occasion ids as the
// descriptors of a part leave, one per first symbol. A part goes out only while its carrier is the
// one the budget engine runs, and a part of a dropped carrier is discarded. Both id maps live in
// the plan context, which the emitter reads once entries of the set have passed the tracker.
module cal_budget_emit (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             start,
    /* verilator lint_off UNUSEDSIGNAL */
    // The carrier masks go to the part order
    input  cal_pkg::plan_req_t                               plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [      cal_pkg::CellW-1:0] plan_cell,
    input  logic                  [       cal_pkg::TagW-1:0] plan_tag,
    input  logic                                             run,
    input  logic                  [      cal_pkg::CellW-1:0] run_carrier,
    input  logic                                             stop,
    input  cal_pkg::cell_cfg_t    [   cal_pkg::MaxCells-1:0] cell_cfg,
    input  logic                                             lookup,
    input  cal_pkg::part_lookup_t                            part_lookup,
    input  logic                                             head_ready,
    output logic                                             head_done,
    input  cal_pkg::part_head_t                              part_head,
    output logic                                             desc_valid,
    input  logic                                             desc_ready,
    output cal_pkg::desc_t                                   desc,
    output logic                                             set_started,
    output logic                  [       cal_pkg::SetW-1:0] started_set,
    output logic                                             busy,
    output cal_pkg::ctx_t         [cal_pkg::NumContexts-1:0] ctx
);

  import cal_pkg::*;
  import cal_bits_pkg::scan_t;
  import cal_bits_pkg::lowest_index;
  import cal_bits_pkg::onehot_index;

  localparam int unsigned VidCountW = $clog2(MaxVariants + 1);
  localparam int unsigned OccCountW = $clog2(MaxOccasions + 1);
  localparam int unsigned NumBuffers = 2;

  // Variant ids, two lookups per part. The hits are compared in the capture cycle and registered,
  // and the ids are picked a cycle later. The next lookup is always at least two rows behind, so it
  // sees the map after the pick. New ids are always the next one or two free ids, so we work in
  // one-hot form and never encode a hit on the way to the context write.
  logic [MaxVariants-1:0] vid_valid;
  logic [VidCountW-1:0] vid_count;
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

  always_comb begin
    for (int unsigned variant = 0; variant < MaxVariants; variant++) begin
      size0_hit_next[variant] = vid_valid[variant]
          && plan_vid_class[variant] == part_lookup.scrambling_class
          && plan_vid_size[variant] == part_lookup.size0;
      size1_hit_next[variant] = vid_valid[variant]
          && plan_vid_class[variant] == part_lookup.scrambling_class
          && plan_vid_size[variant] == part_lookup.size1;
    end
    vid_free = MaxVariants'(1) << vid_count;
    vid_free_next = vid_free << 1;

    new0 = size0_hit == '0;
    new1 = part_lookup.has_size1 && !part_lookup.same_sizes && size1_hit == '0;
    size0_vid = new0 ? vid_free : size0_hit;
    if (!part_lookup.has_size1) begin
      size1_vid = '0;
    end else if (part_lookup.same_sizes) begin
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
    first_size   = new0 ? part_lookup.size0 : part_lookup.size1;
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
      size0_hit   <= size0_hit_next;
      size1_hit   <= size1_hit_next;
      pick_buffer <= part_lookup.buffer;
    end
  end

  // Descriptor emission
  logic emit_active;
  logic [SymW-1:0] cur_symbol;
  logic [SymbolMaskW-1:0] rest_symbols;
  logic emit_ready;
  logic emit_begin;
  logic emit_skip;
  logic emit_load;
  logic last_desc;
  logic [NumBuffers-1:0][MaxVariants-1:0] buffer_vids;

  assign emit_ready = !emit_active && head_ready && part_head.carrier == run_carrier;
  assign emit_begin = emit_ready && run && !stop;
  assign emit_skip  = emit_ready && stop;
  assign emit_load  = emit_active && (!desc_valid || desc_ready);
  assign last_desc  = rest_symbols == '0;
  assign head_done  = (emit_load && last_desc) || emit_skip;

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
    occ_id   = occ_new ? OccW'(occ_count) : OccW'(onehot_index(scan_t'(occ_hit)));
    occ_free = MaxOccasions'(1) << occ_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_active <= 1'b0;
      desc_valid  <= 1'b0;
      vid_valid   <= '0;
      vid_count   <= '0;
      occ_valid   <= '0;
      occ_count   <= '0;
    end else begin
      if (start) begin
        vid_valid <= '0;
        vid_count <= '0;
        occ_valid <= '0;
        occ_count <= '0;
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

      if (emit_load) begin
        desc_valid <= 1'b1;
      end else if (desc_ready) begin
        desc_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      buffer_vids[pick_buffer] <= lookup_vids;
    end
  end

  // Emission walk, first symbols ascending
  always_ff @(posedge clk) begin
    if (emit_begin) begin
      emit_coreset <= part_head.coreset;
      cur_symbol   <= SymW'(lowest_index(scan_t'(part_head.symbols)));
      rest_symbols <= part_head.symbols & (part_head.symbols - 1'b1);
    end else if (emit_load && rest_symbols != '0) begin
      cur_symbol   <= SymW'(lowest_index(scan_t'(rest_symbols)));
      rest_symbols <= rest_symbols & (rest_symbols - 1'b1);
    end
    if (emit_load) begin
      desc.tag <= plan_tag;
      desc.cell_index <= plan_cell;
      desc.carrier <= part_head.carrier;
      desc.set <= part_head.set;
      desc.common <= part_head.common;
      desc.coreset <= emit_coreset;
      desc.occasion <= occ_id;
      desc.n_cce <= part_head.n_cce;
      desc.n_ci <= part_head.common ? '0 : cell_cfg[part_head.carrier].n_ci;
      desc.m <= part_head.m;
      desc.m_max <= part_head.m_max;
      desc.vids <= buffer_vids[part_head.buffer];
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
        plan_vid_class[variant] <= part_lookup.scrambling_class;
        plan_vid_size[variant]  <= first_size;
      end
      if (pick && alloc_second[variant]) begin
        plan_vid_class[variant] <= part_lookup.scrambling_class;
        plan_vid_size[variant]  <= part_lookup.size1;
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
      occ_write_scrambling_id <= part_head.scrambling_id;
    end
    if (pick) begin
      vid_write_class <= part_lookup.scrambling_class;
      vid_write_first_size <= first_size;
      vid_write_second_size <= part_lookup.size1;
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
  assign started_set = part_head.set;
  assign busy = pick || emit_active || desc_valid || occ_write != '0 || vid_write_first != '0;

`ifndef SYNTHESIS
  logic desc_held;

  assign desc_held = desc_valid && !desc_ready;

  assert property (@(posedge clk) disable iff (!rst_n) desc_held |=> desc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) desc_held |=> $stable(desc));

  // Every part sends at least one descriptor, from a buffer that is ready
  assert property (@(posedge clk) disable iff (!rst_n) emit_begin |-> part_head.symbols != '0);
  assert property (@(posedge clk) disable iff (!rst_n) emit_active |-> head_ready);

  // The id maps never run out, and a lookup never meets the pick of the one before
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick |-> 32'(vid_count) + 32'(new0) + 32'(new1) <= MaxVariants);
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> $onehot0(size0_hit));
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> $onehot0(size1_hit));
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup && pick));
  assert property (@(posedge clk) disable iff (!rst_n)
                   emit_load && occ_new |-> 32'(occ_count) < MaxOccasions);
`endif

endmodule
