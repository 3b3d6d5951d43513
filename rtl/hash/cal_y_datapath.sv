// Y datapath of one CORESET index: per-cell Y store and square-and-multiply jump
//
// A request waits in a one-entry register. We then pick the base and the exponent: the
// stored Y and the slot distance when the store holds this frame and a slot no later than
// the request, or the C-RNTI and slot + 1 otherwise. The multiplier raises A to the exponent
// left to right, starting from A itself at the leading one. The last multiply scans the base
// as its multiplier, so a C-RNTI above D needs no reduction first. Y then goes into the store,
// and a serial reduction works out Y mod floor(N/L) for the five levels, one bit of Y a cycle,
// for the tag table.
module cal_y_datapath #(
    parameter int unsigned NumCells = cal_pkg::MaxCells,
    parameter int unsigned Coreset  = 0
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the C-RNTI, D and this CORESET's A are read
    input  cal_pkg::cell_cfg_t   [cal_pkg::MaxCells-1:0] cell_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cal_pkg::n_cce_t      [cal_pkg::MaxCells-1:0] coreset_n_cce,
    input  logic                                         req_valid,
    output logic                                         req_ready,
    input  cal_pkg::y_req_t                              req,
    output logic                                         write_valid,
    output logic                 [    cal_pkg::TagW-1:0] write_tag,
    output cal_hash_pkg::y_mod_t                         write_mod,
    output logic                 [   cal_pkg::NCceW-1:0] write_n_cce,
    output logic                                         write_set_valid,
    output logic                                         idle
);

  import cal_pkg::*;
  import cal_hash_pkg::*;

  localparam int unsigned LeadW = $clog2(ExpW);
  localparam int unsigned CountW = $clog2(HashW);

  typedef enum logic [2:0] {
    YIdle,
    YExponent,
    YLead,
    YStart,
    YRun,
    YReduce,
    YWrite
  } y_state_e;

  typedef enum logic [1:0] {
    OpSquare,
    OpTimesA,
    OpFinal
  } op_e;

  // Request register
  logic   held_q;
  y_req_t held_req_q;

  assign req_ready = !held_q;

  // Per-cell store
  logic     [NumCells-1:0][ HashW-1:0] store_y_q;
  logic     [NumCells-1:0][FrameW-1:0] store_frame_q;
  logic     [NumCells-1:0][ SlotW-1:0] store_slot_q;
  logic     [NumCells-1:0]             store_valid_q;

  // Working registers
  y_state_e                            state_q;
  logic     [    TagW-1:0]             tag_q;
  logic     [   CellW-1:0]             cell_q;
  logic     [  FrameW-1:0]             frame_q;
  logic     [   SlotW-1:0]             slot_q;
  logic                                restart_q;
  logic     [   HashW-1:0]             c_rnti_q;
  logic     [   HashW-1:0]             a_q;
  logic     [   HashW-1:0]             d_q;
  logic     [   NCceW-1:0]             n_cce_q;
  logic     [   HashW-1:0]             stored_y_q;
  logic     [  FrameW-1:0]             stored_frame_q;
  logic     [   SlotW-1:0]             stored_slot_q;
  logic                                stored_valid_q;
  logic                                use_store_q;
  logic     [    ExpW-1:0]             jump_exponent_q;
  logic     [    ExpW-1:0]             restart_exponent_q;
  logic     [   LeadW-1:0]             lead_q;
  logic                                zero_q;
  logic     [   HashW-1:0]             base_q;
  logic     [    ExpW-1:0]             exponent_q;
  logic     [     LeadW:0]             bits_left_q;
  op_e                                 op_q;
  logic                                final_launched_q;

  logic                                take;
  logic     [   HashW-1:0]             entry_y;
  logic     [  FrameW-1:0]             entry_frame;
  logic     [   SlotW-1:0]             entry_slot;
  logic                                entry_valid;
  logic     [     SlotW:0]             slot_distance;
  logic     [    ExpW-1:0]             exponent;
  logic     [   HashW-1:0]             base;
  logic     [   LeadW-1:0]             lead;
  logic                                launch;
  logic     [   HashW-1:0]             multiplier;
  logic                                mult_busy;
  logic     [   HashW-1:0]             product;
  logic                                preset;
  logic     [   HashW-1:0]             preset_value;

  assign take = (state_q == YIdle) && held_q;

  // Store entry of the waiting request
  always_comb begin
    entry_y = '0;
    entry_frame = '0;
    entry_slot = '0;
    entry_valid = 1'b0;
    for (int index = 0; index < NumCells; index++) begin
      if (held_req_q.cell_index == CellW'(index)) begin
        entry_y = store_y_q[index];
        entry_frame = store_frame_q[index];
        entry_slot = store_slot_q[index];
        entry_valid = store_valid_q[index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      held_q <= 1'b1;
    end else if (take) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      held_req_q <= req;
    end
  end

  // Load the request, its cell settings and its store entry
  always_ff @(posedge clk) begin
    if (take) begin
      tag_q          <= held_req_q.tag;
      cell_q         <= held_req_q.cell_index;
      frame_q        <= held_req_q.frame;
      slot_q         <= held_req_q.slot;
      restart_q      <= held_req_q.restart;
      c_rnti_q       <= HashW'(cell_cfg[held_req_q.cell_index].c_rnti);
      a_q            <= cell_cfg[held_req_q.cell_index].hash_a[Coreset];
      d_q            <= cell_cfg[held_req_q.cell_index].hash_d;
      n_cce_q        <= coreset_n_cce[held_req_q.cell_index][Coreset];
      stored_y_q     <= entry_y;
      stored_frame_q <= entry_frame;
      stored_slot_q  <= entry_slot;
      stored_valid_q <= entry_valid;
    end
  end

  // Exponent candidates
  assign slot_distance = {1'b0, slot_q} - {1'b0, stored_slot_q};

  always_ff @(posedge clk) begin
    if (state_q == YExponent) begin
      use_store_q <= stored_valid_q && !restart_q && (frame_q == stored_frame_q)
          && !slot_distance[SlotW];
      jump_exponent_q <= ExpW'(slot_distance[SlotW-1:0]);
      restart_exponent_q <= ExpW'(slot_q) + 1'b1;
    end
  end

  // Leading one of the exponent, whose bits below it are then scanned MSB first. The position
  // and the zero flag are registered before YStart, where they steer the shift and the preset.
  assign exponent = use_store_q ? jump_exponent_q : restart_exponent_q;
  assign base = use_store_q ? stored_y_q : c_rnti_q;

  always_comb begin
    lead = '0;
    for (int position = 0; position < ExpW; position++) begin
      if (exponent[position]) begin
        lead = LeadW'(position);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == YLead) begin
      lead_q <= lead;
      zero_q <= (exponent == '0);
    end
  end

  // Square-and-multiply sequence
  assign launch = (state_q == YRun) && !mult_busy && !final_launched_q;

  always_comb begin
    unique case (op_q)
      OpSquare: multiplier = product;
      OpTimesA: multiplier = a_q;
      default:  multiplier = base_q;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state_q == YStart) begin
      base_q           <= base;
      exponent_q       <= exponent << (ExpW - 32'(lead_q));
      bits_left_q      <= (LeadW + 1)'(lead_q);
      op_q             <= (lead_q == '0) ? OpFinal : OpSquare;
      final_launched_q <= 1'b0;
    end else if (launch) begin
      unique case (op_q)
        OpSquare: begin
          if (exponent_q[ExpW-1]) begin
            op_q <= OpTimesA;
          end else begin
            exponent_q  <= exponent_q << 1;
            bits_left_q <= bits_left_q - 1'b1;
            op_q        <= (bits_left_q == (LeadW + 1)'(1)) ? OpFinal : OpSquare;
          end
        end
        OpTimesA: begin
          exponent_q  <= exponent_q << 1;
          bits_left_q <= bits_left_q - 1'b1;
          op_q        <= (bits_left_q == (LeadW + 1)'(1)) ? OpFinal : OpSquare;
        end
        default: final_launched_q <= 1'b1;
      endcase
    end
  end

  // The product starts as A, or as the stored Y itself when the exponent is 0
  assign preset = (state_q == YStart);
  assign preset_value = zero_q ? base : a_q;

  cal_mod_mult u_mult (
      .clk         (clk),
      .rst_n       (rst_n),
      .preset      (preset),
      .preset_value(preset_value),
      .start       (launch),
      .multiplier  (multiplier),
      .modulus     (d_q),
      .busy        (mult_busy),
      .product     (product)
  );

  // Y mod floor(N/L), MSB of Y first. Each level has one subtractor, and its registered borrow
  // picks the partial remainder for the next bit. Y rotates through its register, so it is
  // back in place for the write.
  logic              reduce_load;
  logic [ HashW-1:0] reduce_y_q;
  logic [CountW-1:0] reduce_count_q;

  assign reduce_load = (state_q == YStart && zero_q)
      || (state_q == YRun && !mult_busy && final_launched_q);

  always_ff @(posedge clk) begin
    if (reduce_load) begin
      reduce_y_q     <= zero_q ? base : product;
      reduce_count_q <= CountW'(HashW - 1);
    end else if (state_q == YReduce) begin
      reduce_y_q     <= {reduce_y_q[HashW-2:0], reduce_y_q[HashW-1]};
      reduce_count_q <= reduce_count_q - 1'b1;
    end
  end

  for (genvar level = 0; level < NumLevels; level++) begin : g_reduce
    localparam int unsigned KW = NCceW - level;
    localparam int unsigned RemW = KW - 1;

    logic [  KW-1:0] k;
    logic            no_positions_q;
    logic [RemW-1:0] sum_q;
    logic [RemW-1:0] diff_q;
    logic            below_q;
    logic [RemW-1:0] partial;
    logic [  KW-1:0] trial;
    logic [    KW:0] diff;

    assign k = KW'(n_cce_q >> level);
    assign partial = below_q ? sum_q : diff_q;
    assign trial = {partial, reduce_y_q[HashW-1]};
    assign diff = {1'b0, trial} - {1'b0, k};

    always_ff @(posedge clk) begin
      if (reduce_load) begin
        no_positions_q <= k == '0;
        sum_q          <= '0;
        below_q        <= 1'b1;
      end else if (state_q == YReduce) begin
        sum_q   <= trial[RemW-1:0];
        diff_q  <= diff[RemW-1:0];
        below_q <= diff[KW];
      end
    end

    // A level without positions keeps 0
    assign write_mod[level] = no_positions_q ? '0 : ModW'(partial);
  end

  // Sequence state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= YIdle;
    end else begin
      unique case (state_q)
        YIdle: begin
          if (take) begin
            state_q <= YExponent;
          end
        end
        YExponent: state_q <= YLead;
        YLead: state_q <= YStart;
        YStart: state_q <= zero_q ? YReduce : YRun;
        YRun: begin
          if (!mult_busy && final_launched_q) begin
            state_q <= YReduce;
          end
        end
        YReduce: begin
          if (reduce_count_q == '0) begin
            state_q <= YWrite;
          end
        end
        YWrite: state_q <= YIdle;
        default: state_q <= YIdle;
      endcase
    end
  end

  // Result. A newer request of the same tag already waiting keeps the tag's Y invalid.
  assign write_valid = (state_q == YWrite);
  assign write_tag = tag_q;
  assign write_n_cce = n_cce_q;
  assign write_set_valid = !(held_q && held_req_q.tag == tag_q);

  for (genvar index = 0; index < NumCells; index++) begin : g_store
    logic hit;

    assign hit = write_valid && (cell_q == CellW'(index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        store_valid_q[index] <= 1'b0;
      end else if (hit) begin
        store_valid_q[index] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (hit) begin
        store_y_q[index]     <= reduce_y_q;
        store_frame_q[index] <= frame_q;
        store_slot_q[index]  <= slot_q;
      end
    end
  end

  assign idle = !held_q && (state_q == YIdle);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req_ready |-> int'(req.cell_index) < NumCells);
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && req_ready |-> int'(req.slot) < MaxSlotsPerFrame);
  assert property (@(posedge clk) disable iff (!rst_n)
                   held_q |-> held_req_q.coreset == CoresetW'(Coreset));
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == YStart |-> exponent <= ExpW'(MaxSlotsPerFrame));
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_q == YStart |-> d_q >= HashW'(2) && a_q < d_q);
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> reduce_y_q < d_q);
  for (genvar level = 0; level < NumLevels; level++) begin : g_mod_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     write_valid && (n_cce_q >> level) != '0
                     |-> NCceW'(write_mod[level]) < (n_cce_q >> level)
                     && 32'(write_mod[level]) == 32'(reduce_y_q) % 32'(n_cce_q >> level));
  end

  // Test plan cover point: a restart in a later frame, or a jump over more than half a frame
  logic [ExpW-1:0] half_frame;

  assign half_frame = ExpW'(5) << cell_cfg[cell_q].numerology;

  cov_y_long_jump :
  cover property (@(posedge clk) disable iff (!rst_n)
                  state_q == YLead && ((stored_valid_q && !restart_q && frame_q != stored_frame_q)
                  || (use_store_q && jump_exponent_q > half_frame)));
`endif

endmodule
