// Register map, commits and the swap

function bit cal_ref_model::apb(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                                output bit [31:0] exp_rdata, output bit [31:0] cmp_mask,
                                input longint unsigned cycle = 0);
  int unsigned cell_index;
  exp_rdata = '0;
  cmp_mask = '1;
  pslverr_known = 1;
  read_cycle = cycle;

  // Registers sit at word addresses only, so a byte address inside a word is unmapped.
  if (addr[1:0] != 2'b00) begin
    cmp_mask = '0;
    return 1;
  end

  if (addr < CellBase)
    return global_access(write, addr, wdata, strobe_mask(strb), exp_rdata, cmp_mask);

  if (addr < CellBase + CellStride * MaxCells) begin
    cell_index = (addr - CellBase) / CellStride;
    if (cell_index < num_cells)
      return cell_access(cell_index, (addr - CellBase) % CellStride, write, wdata, strb, exp_rdata,
                         cmp_mask);
  end else if (addr >= CounterBase && addr < CounterBase + CounterStride * MaxCells) begin
    cell_index = (addr - CounterBase) / CounterStride;
    if (cell_index < num_cells)
      return counter_access(cell_index, (addr - CounterBase) % CounterStride, write, wdata, strb,
                            exp_rdata, cmp_mask);
  end
  cmp_mask = '0;
  return 1;
endfunction

function bit cal_ref_model::global_access(bit write, bit [15:0] addr, bit [31:0] wdata,
                                          bit [31:0] bytes, output bit [31:0] exp_rdata,
                                          output bit [31:0] cmp_mask);
  bit [7:0] build_cells = 8'((1 << num_cells) - 1);
  exp_rdata = '0;
  cmp_mask = '1;
  case (addr)
    AddrId: begin
      exp_rdata = IdValue;
      if (write) begin
        cmp_mask = '0;
        return 1;
      end
    end
    AddrBuild: begin
      exp_rdata = {15'd0, cross_carrier, 8'(job_width / 8), 4'(num_lanes), 4'(num_cells)};
      if (write) begin
        cmp_mask = '0;
        return 1;
      end
    end
    AddrEpoch: begin
      if (write) begin
        if (epoch_locked) begin
          cmp_mask = '0;
          return 1;
        end
        if (bytes[0]) epoch = wdata[1:0];
      end
      exp_rdata = {30'd0, epoch};
    end
    AddrDeadline: begin
      if (write) deadline = (deadline & ~bytes[15:0]) | (wdata[15:0] & bytes[15:0]);
      exp_rdata = {16'd0, deadline};
    end
    AddrCellActive: begin
      if (write && bytes[0]) cell_active = wdata[7:0] & build_cells;
      exp_rdata = {24'd0, cell_active};
    end
    AddrStatus: begin
      if (write) begin
        cmp_mask = '0;
        return 1;
      end
      exp_rdata[0] = 1'b1;
      for (int c = 0; c < num_cells; c++) begin
        exp_rdata[8+c] = pending[c];
        exp_rdata[16+c] = configured[c];
        if (swap_window[c]) begin
          cmp_mask[8+c] = 0;
          cmp_mask[16+c] = 0;
        end
      end
    end
    AddrIrqStatus: begin
      if (write && bytes[0]) begin
        irq_status &= ~wdata[4:0];
        irq_unknown &= ~wdata[4:0];
        stamp++;
        for (int b = 0; b < 5; b++) if (wdata[b]) irq_clear_stamp[b] = stamp;
        if (wdata[IrqCommonOverflow] && overflow_open != 0) irq_unknown[IrqCommonOverflow] = 1;
      end
      exp_rdata = {27'd0, irq_status};
      cmp_mask[4:0] = ~irq_unknown;
    end
    AddrIrqEnable: begin
      if (write && bytes[0]) irq_enable = wdata[4:0];
      exp_rdata = {27'd0, irq_enable};
    end
    AddrTickErrors, AddrStaleResults, AddrBadResults: begin
      if (write) begin
        cmp_mask = '0;
        return 1;
      end
      exp_rdata = (addr == AddrTickErrors) ? tick_errors :
                  (addr == AddrStaleResults) ? stale_results : bad_results;
    end
    default: begin
      cmp_mask = '0;
      return 1;
    end
  endcase
  return 0;
endfunction

function bit [31:0] cal_ref_model::cell_status(int unsigned cell_index);
  bit [31:0] value = '0;
  value[0] = pending[cell_index];
  value[1] = configured[cell_index];
  value[2] = refused[cell_index];
  value[3] = refused_at_swap[cell_index];
  value[7:4] = refusal_code[cell_index];
  value[8] = configured[cell_index] && active[cell_index].scheduled();
  return value;
endfunction

function bit cal_ref_model::cell_access(int unsigned cell_index, int unsigned offset, bit write,
                                        bit [31:0] wdata, bit [3:0] strb,
                                        output bit [31:0] exp_rdata,
                                        output bit [31:0] cmp_mask);
  bit [31:0] field;
  bit [31:0] value;
  exp_rdata = '0;
  cmp_mask = '1;

  if (offset == OffCommit) begin
    if (write) begin
      if (swap_window[cell_index]) begin
        pslverr_known = 0;
        hazard($sformatf("COMMIT of cell %0d written before its swap was seen", cell_index));
      end
      if (strb[0]) begin
        if (wdata[0]) commit_request(cell_index);
        else pending[cell_index] = 0;
      end
      return 0;
    end
    exp_rdata[0] = pending[cell_index];
    if (swap_window[cell_index]) cmp_mask[0] = 0;
    return 0;
  end

  if (offset == OffCellStatus) begin
    if (write) begin
      cmp_mask = '0;
      return 1;
    end
    exp_rdata = cell_status(cell_index);
    if (swap_window[cell_index]) cmp_mask[8:0] = '0;
    return 0;
  end

  if (shadow[cell_index].field_mask(offset, field)) begin
    if (write) begin
      if (pending[cell_index]) begin
        cmp_mask = '0;
        return 1;
      end
      if (swap_window[cell_index]) begin
        pslverr_known = 0;
        hazard($sformatf("shadow of cell %0d written before its swap was seen", cell_index));
      end
      value = shadow[cell_index].get(offset);
      value = ((value & ~strobe_mask(strb)) | (wdata & strobe_mask(strb))) & field;
      shadow[cell_index].put(offset, value);
      return 0;
    end
    exp_rdata = shadow[cell_index].get(offset);
    return 0;
  end

  cmp_mask = '0;
  return 1;
endfunction

function bit cal_ref_model::counter_access(int unsigned cell_index, int unsigned offset, bit write,
                                           bit [31:0] wdata, bit [3:0] strb,
                                           output bit [31:0] exp_rdata,
                                           output bit [31:0] cmp_mask);
  exp_rdata = '0;
  cmp_mask = '1;

  if (offset < 4 * NumCounters) begin
    if (write) begin
      cmp_mask = '0;
      return 1;
    end
    exp_rdata = counters[cell_index][offset/4];
    if (offset / 4 == CntLatePlans && late_unknown[cell_index]) cmp_mask = '0;
    return 0;
  end

  case (offset)
    OffCellState: begin
      if (write) begin
        cmp_mask = '0;
        return 1;
      end
      exp_rdata = {fallback_left[cell_index], skip_count[cell_index], 6'd0, skipping[cell_index],
                   group[cell_index]};
    end
    OffCellEvents: begin
      if (write) begin
        if (strb[0]) begin
          events[cell_index] &= ~wdata[3:0];
          events_unknown[cell_index] &= ~wdata[3:0];
          stamp++;
          for (int b = 0; b < 4; b++) if (wdata[b]) event_clear_stamp[cell_index][b] = stamp;
          if (wdata[EvCommonOverflow] && cell_overflow_open[cell_index] != 0)
            events_unknown[cell_index][EvCommonOverflow] = 1;
          if (wdata[EvSetDropped] && cell_dropped_open[cell_index] != 0)
            events_unknown[cell_index][EvSetDropped] = 1;
        end
        return 0;
      end
      exp_rdata = {28'd0, events[cell_index]};
      cmp_mask[3:0] = ~events_unknown[cell_index];
    end
    OffLastPlan, OffLastPlanSlot: begin
      if (write) begin
        cmp_mask = '0;
        return 1;
      end
      exp_rdata = (offset == OffLastPlan) ? last_plan_word[cell_index] :
                                            last_plan_slot_word[cell_index];
      if (!outcome_settled(cell_index, read_cycle)) cmp_mask = '0;
    end
    default: begin
      cmp_mask = '0;
      return 1;
    end
  endcase
  return 0;
endfunction

// A second request while one is pending finds the same shadow, so it passes again and
// changes nothing.
function void cal_ref_model::commit_request(int unsigned cell_index);
  int unsigned code;
  epoch_locked = 1;
  if (pending[cell_index]) return;
  code = shadow[cell_index].validate();
  refused_at_swap[cell_index] = 0;
  if (code != 0) begin
    refused[cell_index] = 1;
    refusal_code[cell_index] = 4'(code);
    set_irq(IrqCommitRefused);
  end else begin
    refused[cell_index] = 0;
    refusal_code[cell_index] = '0;
    pending[cell_index] = 1;
  end
endfunction

function int unsigned cal_ref_model::swap_check(int unsigned cell_index);
  cal_ref_bank next = shadow[cell_index];
  cal_ref_bank lead;
  cal_ref_bank bank;
  int unsigned sched;
  bit member;
  bit variants[int unsigned];

  // scheduling rules
  if (next.scheduled()) begin
    sched = next.sched_cell();
    if (!cross_carrier || sched == cell_index || sched >= num_cells) return RefuseScheduling;
    if (!configured[sched] || active[sched].scheduled()) return RefuseScheduling;
    for (int d = 0; d < num_cells; d++)
      if (d != cell_index && configured[d] && active[d].scheduled() &&
          active[d].sched_cell() == cell_index)
        return RefuseScheduling;
  end else begin
    sched = cell_index;
  end

  // variants of the scheduling group
  lead = (sched == cell_index) ? next : active[sched];
  for (int k = 0; k < NumSets; k++) begin
    if (!lead.set_enable(k)) continue;
    for (int d = 0; d < num_cells; d++) begin
      bank = (d == cell_index) ? next : active[d];
      member = (d == sched) || (d == cell_index) ||
               (configured[d] && active[d].scheduled() && active[d].sched_cell() == sched);
      if (!member || !bank.set_enable(k)) continue;
      variants[lead.scrambling_class(k)*256+bank.dci_size0(k)] = 1;
      if (bank.dci_size1(k) != 0) variants[lead.scrambling_class(k)*256+bank.dci_size1(k)] = 1;
    end
  end
  if (variants.num() > MaxVariants) return RefuseVariants;
  return 0;
endfunction

function void cal_ref_model::swap(int unsigned cell_index);
  int unsigned code = swap_check(cell_index);
  pending[cell_index] = 0;
  if (code != 0) begin
    refused[cell_index] = 1;
    refused_at_swap[cell_index] = 1;
    refusal_code[cell_index] = 4'(code);
    if (!irq_status[IrqCommitRefused]) begin
      irq_unknown[IrqCommitRefused] = 1;
      swap_window_irq[cell_index] = 1;
    end
    set_irq(IrqCommitRefused);
    refused_bank[cell_index].copy_from(shadow[cell_index]);
    refused_open[cell_index] = 1;
  end else begin
    refused_open[cell_index] = 0;
    active[cell_index].copy_from(shadow[cell_index]);
    configured[cell_index] = 1;
    refused[cell_index] = 0;
    refused_at_swap[cell_index] = 0;
    refusal_code[cell_index] = '0;
  end
endfunction
