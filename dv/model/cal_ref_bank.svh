// One bank of a cell's settings and table rows, as firmware wrote it
class cal_ref_bank;
  bit [31:0] limits;
  bit [31:0] identity;
  bit [31:0] hash_d;
  bit [31:0] hash_a[NumCoresets];
  bit [31:0] scheduling;
  bit [31:0] delays;
  bit [31:0] skip_durations;
  bit [31:0] coreset_row[NumCoresets][4];
  bit [31:0] set_row[NumSets][4];

  function new();
    clear();
  endfunction

  function void clear();
    limits = '0;
    identity = '0;
    hash_d = '0;
    scheduling = '0;
    delays = '0;
    skip_durations = '0;
    for (int p = 0; p < NumCoresets; p++) begin
      hash_a[p] = '0;
      for (int w = 0; w < 4; w++) coreset_row[p][w] = '0;
    end
    for (int k = 0; k < NumSets; k++)
      for (int w = 0; w < 4; w++) set_row[k][w] = '0;
  endfunction

  function void copy_from(cal_ref_bank other);
    limits = other.limits;
    identity = other.identity;
    hash_d = other.hash_d;
    scheduling = other.scheduling;
    delays = other.delays;
    skip_durations = other.skip_durations;
    for (int p = 0; p < NumCoresets; p++) begin
      hash_a[p] = other.hash_a[p];
      for (int w = 0; w < 4; w++) coreset_row[p][w] = other.coreset_row[p][w];
    end
    for (int k = 0; k < NumSets; k++)
      for (int w = 0; w < 4; w++) set_row[k][w] = other.set_row[k][w];
  endfunction

  // Shadowed words by offset in the cell block. Returns 0 for an offset that is not one.
  function bit field_mask(int unsigned offset, output bit [31:0] mask);
    int unsigned word;
    mask = '0;
    if (offset >= OffSetRows && offset < OffSetRows + 'h10 * NumSets) begin
      word = (offset - OffSetRows) % 'h10 / 4;
      case (word)
        0: mask = 32'h83FF_3FFF;
        1: mask = 32'h0FFF_0FFF;
        2: mask = 32'hFFFF_0FFF;
        default: mask = 32'h000F_FFFF;
      endcase
      return 1;
    end
    if (offset >= OffCoresetRows && offset < OffCoresetRows + 'h10 * NumCoresets) begin
      word = (offset - OffCoresetRows) % 'h10 / 4;
      case (word)
        0: mask = 32'h8003_01FF;
        1: mask = 32'h0000_FFFF;
        default: mask = 32'hFFFF_FFFF;
      endcase
      return 1;
    end
    case (offset)
      OffLimits: mask = 32'h0FFF_07FF;
      OffIdentity: mask = 32'h03FF_FFFF;
      OffHashD, OffHashA0, OffHashA0 + 4, OffHashA0 + 8: mask = 32'h0001_FFFF;
      OffScheduling: mask = 32'h0000_1777;
      OffDelays: mask = 32'hFFFF_0FFF;
      OffSkipDurations: mask = 32'h00FF_FFFF;
      default: return 0;
    endcase
    return 1;
  endfunction

  function bit [31:0] get(int unsigned offset);
    if (offset >= OffSetRows)
      return set_row[(offset - OffSetRows) / 'h10][(offset - OffSetRows) % 'h10 / 4];
    if (offset >= OffCoresetRows)
      return coreset_row[(offset - OffCoresetRows) / 'h10][(offset - OffCoresetRows) % 'h10 / 4];
    case (offset)
      OffLimits: return limits;
      OffIdentity: return identity;
      OffHashD: return hash_d;
      OffHashA0: return hash_a[0];
      OffHashA0 + 4: return hash_a[1];
      OffHashA0 + 8: return hash_a[2];
      OffScheduling: return scheduling;
      OffDelays: return delays;
      OffSkipDurations: return skip_durations;
      default: return '0;
    endcase
  endfunction

  function void put(int unsigned offset, bit [31:0] value);
    if (offset >= OffSetRows)
      set_row[(offset - OffSetRows) / 'h10][(offset - OffSetRows) % 'h10 / 4] = value;
    else if (offset >= OffCoresetRows)
      coreset_row[(offset - OffCoresetRows) / 'h10][(offset - OffCoresetRows) % 'h10 / 4] = value;
    else
      case (offset)
        OffLimits: limits = value;
        OffIdentity: identity = value;
        OffHashD: hash_d = value;
        OffHashA0: hash_a[0] = value;
        OffHashA0 + 4: hash_a[1] = value;
        OffHashA0 + 8: hash_a[2] = value;
        OffScheduling: scheduling = value;
        OffDelays: delays = value;
        OffSkipDurations: skip_durations = value;
        default: ;
      endcase
  endfunction

  // cell settings
  function int unsigned cand_limit();
    return limits[10:0];
  endfunction
  function int unsigned cce_limit();
    return limits[27:16];
  endfunction
  function int unsigned crnti();
    return identity[15:0];
  endfunction
  function int unsigned cell_id();
    return identity[25:16];
  endfunction
  function int unsigned d();
    return hash_d[16:0];
  endfunction
  function int unsigned a(int unsigned p);
    return (p < NumCoresets) ? hash_a[p][16:0] : 0;
  endfunction
  function int unsigned numerology();
    return scheduling[2:0];
  endfunction
  function int unsigned n_ci();
    return scheduling[6:4];
  endfunction
  function int unsigned sched_cell();
    return scheduling[10:8];
  endfunction
  function bit scheduled();
    return scheduling[12];
  endfunction
  function int unsigned switch_delay();
    return delays[3:0];
  endfunction
  function int unsigned skip_delay();
    return delays[7:4];
  endfunction
  function int unsigned fallback_delay();
    return delays[11:8];
  endfunction
  function int unsigned fallback_timer();
    return delays[31:16];
  endfunction
  function int unsigned skip_duration(int unsigned index);
    return (index < 3) ? skip_durations[8*index+:8] : 0;
  endfunction

  // CORESET rows; CORESET 3 does not exist and reads as a disabled empty row
  function int unsigned n_cce(int unsigned p);
    return (p < NumCoresets) ? coreset_row[p][0][8:0] : 0;
  endfunction
  function int unsigned coreset_duration(int unsigned p);
    return (p < NumCoresets) ? coreset_row[p][0][17:16] : 0;
  endfunction
  function bit coreset_enable(int unsigned p);
    return (p < NumCoresets) ? coreset_row[p][0][31] : 1'b0;
  endfunction
  function int unsigned scrambling_id(int unsigned p);
    return (p < NumCoresets) ? coreset_row[p][1][15:0] : 0;
  endfunction

  // set rows
  function bit [13:0] symbols(int unsigned k);
    return set_row[k][0][13:0];
  endfunction
  function int unsigned prio(int unsigned k);
    return set_row[k][0][19:16];
  endfunction
  function int unsigned coreset(int unsigned k);
    return set_row[k][0][21:20];
  endfunction
  function bit common(int unsigned k);
    return set_row[k][0][22];
  endfunction
  function bit scrambling_class(int unsigned k);
    return set_row[k][0][23];
  endfunction
  function bit [1:0] group_mask(int unsigned k);
    return set_row[k][0][25:24];
  endfunction
  function bit set_enable(int unsigned k);
    return set_row[k][0][31];
  endfunction
  function int unsigned periodicity(int unsigned k);
    return set_row[k][1][11:0];
  endfunction
  function int unsigned offset(int unsigned k);
    return set_row[k][1][27:16];
  endfunction
  function int unsigned duration(int unsigned k);
    return set_row[k][2][11:0];
  endfunction
  function int unsigned dci_size0(int unsigned k);
    return set_row[k][2][23:16];
  endfunction
  function int unsigned dci_size1(int unsigned k);
    return set_row[k][2][31:24];
  endfunction
  function int unsigned m(int unsigned k, int unsigned level_index);
    return set_row[k][3][4*level_index+:4];
  endfunction

  // Validation at the commit request. Returns the lowest failing code, 0 when the bank passes.
  function int unsigned validate();
    bit [15:0] fail = '0;
    bit occasions[int unsigned];
    bit variants[int unsigned];
    bit prio_used[int unsigned];

    if (numerology() > 3) fail[RefuseNumerology] = 1;
    if (cand_limit() > MaxCandLimit || cce_limit() > MaxCceLimit) fail[RefuseLimit] = 1;
    if (d() < 2) fail[RefuseHash] = 1;
    for (int p = 0; p < NumCoresets; p++) begin
      if (a(p) >= d()) fail[RefuseHash] = 1;
      if (coreset_enable(p)) begin
        if (n_cce(p) == 0 || n_cce(p) > 256) fail[RefuseNcce] = 1;
        if (coreset_duration(p) == 0) fail[RefuseCoreset] = 1;
      end
    end

    for (int k = 0; k < NumSets; k++) begin
      if (!set_enable(k)) continue;
      if (periodicity(k) == 0 || periodicity(k) > MaxPeriodicity) fail[RefusePeriodicity] = 1;
      if (offset(k) >= periodicity(k)) fail[RefuseOffset] = 1;
      if (duration(k) == 0 || duration(k) > periodicity(k)) fail[RefuseDuration] = 1;
      for (int li = 0; li < NumLevels; li++) if (m(k, li) > MaxM) fail[RefuseM] = 1;
      for (int s = 0; s < NumSymbols; s++)
        if (symbols(k)[s]) begin
          if (s + coreset_duration(coreset(k)) > NumSymbols) fail[RefuseSymbol] = 1;
          occasions[coreset(k)*16+s] = 1;
        end
      if (!common(k)) begin
        if (prio_used.exists(prio(k))) fail[RefusePriority] = 1;
        prio_used[prio(k)] = 1;
      end
      if (dci_size0(k) == 0) fail[RefuseDciSize] = 1;
      if (coreset(k) >= NumCoresets || !coreset_enable(coreset(k))) fail[RefuseCoreset] = 1;
      variants[scrambling_class(k)*256+dci_size0(k)] = 1;
      if (dci_size1(k) != 0) variants[scrambling_class(k)*256+dci_size1(k)] = 1;
    end
    if (occasions.num() > MaxOccasions) fail[RefuseOccasions] = 1;
    if (variants.num() > MaxVariants) fail[RefuseVariants] = 1;

    for (int code = 1; code < 16; code++) if (fail[code]) return code;
    return 0;
  endfunction
endclass
