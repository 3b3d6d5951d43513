// Self-test of the reference model on hand-computed cases
module tb_model_selftest;
  import cal_ref_pkg::*;

  int unsigned passed;
  int unsigned failed;
  longint unsigned now;
  int unsigned next_index[MaxLanes];
  bit [15:0] issued[$];

  // checks
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic void check_value(longint unsigned seen, longint unsigned expected,
                                      string what);
    check(seen == expected, $sformatf("%s: expected %0d (0x%0h), seen %0d (0x%0h)", what, expected,
                                      expected, seen, seen));
  endfunction

  function automatic void check_list(int unsigned seen[$], int unsigned expected[$], string what);
    string seen_text = "";
    string expected_text = "";
    bit same = seen.size() == expected.size();
    foreach (seen[i]) seen_text = {seen_text, $sformatf(" %0d", seen[i])};
    foreach (expected[i]) begin
      expected_text = {expected_text, $sformatf(" %0d", expected[i])};
      if (same && seen[i] != expected[i]) same = 0;
    end
    check(same, $sformatf("%s: expected [%s ], seen [%s ]", what, expected_text, seen_text));
  endfunction

  // register access
  function automatic int unsigned cell_addr(int unsigned cell_index, int unsigned offset);
    return CellBase + CellStride * cell_index + offset;
  endfunction

  function automatic int unsigned counter_addr(int unsigned cell_index, int unsigned offset);
    return CounterBase + CounterStride * cell_index + offset;
  endfunction

  function automatic void write(cal_ref_model model, int unsigned addr, bit [31:0] data,
                                bit expect_error = 0);
    bit [31:0] rdata;
    bit [31:0] mask;
    bit error = model.apb(1, 16'(addr), data, 4'hF, rdata, mask);
    if (error != expect_error)
      check(0, $sformatf("write 0x%04h: pslverr expected %0d, seen %0d", addr, expect_error,
                         error));
  endfunction

  function automatic void write_error(cal_ref_model model, int unsigned addr, bit [31:0] data);
    bit [31:0] rdata;
    bit [31:0] mask;
    check(model.apb(1, 16'(addr), data, 4'hF, rdata, mask),
          $sformatf("write 0x%04h gets pslverr", addr));
  endfunction

  function automatic bit [31:0] read(cal_ref_model model, int unsigned addr);
    bit [31:0] rdata;
    bit [31:0] mask;
    if (model.apb(0, 16'(addr), '0, '0, rdata, mask))
      check(0, $sformatf("read 0x%04h got pslverr", addr));
    return rdata;
  endfunction

  function automatic void expect_read(cal_ref_model model, int unsigned addr, bit [31:0] value,
                                      string what);
    bit [31:0] rdata;
    bit [31:0] mask;
    bit error = model.apb(0, 16'(addr), '0, '0, rdata, mask);
    check(!error && rdata == value && mask == '1,
          $sformatf("%s (0x%04h): expected 0x%08h, seen 0x%08h mask 0x%08h pslverr %0d", what,
                    addr, value, rdata, mask, error));
  endfunction

  function automatic void read_error(cal_ref_model model, int unsigned addr);
    bit [31:0] rdata;
    bit [31:0] mask;
    check(model.apb(0, 16'(addr), '0, '0, rdata, mask) && mask == '0,
          $sformatf("read 0x%04h gets pslverr", addr));
  endfunction

  function automatic void expect_counter(cal_ref_model model, int unsigned cell_index,
                                         int unsigned index, int unsigned value, string what);
    expect_read(model, counter_addr(cell_index, 4 * index), value, what);
  endfunction

  // configuration
  function automatic bit [31:0] set_word0(bit [13:0] symbols, int unsigned prio,
                                          int unsigned coreset, bit common, bit scrambling,
                                          bit [1:0] group_mask);
    return {1'b1, 5'd0, group_mask, scrambling, common, 2'(coreset), 4'(prio), 2'd0, symbols};
  endfunction

  function automatic bit [31:0] m_word(int unsigned m1, int unsigned m2, int unsigned m4,
                                       int unsigned m8, int unsigned m16);
    return {12'd0, 4'(m16), 4'(m8), 4'(m4), 4'(m2), 4'(m1)};
  endfunction

  function automatic void coreset_row(cal_ref_model model, int unsigned cell_index, int unsigned p,
                                      int unsigned n_cce, int unsigned duration,
                                      int unsigned scrambling_id, bit enable = 1);
    write(model, cell_addr(cell_index, OffCoresetRows + 'h10 * p),
          {enable, 13'd0, 2'(duration), 7'd0, 9'(n_cce)});
    write(model, cell_addr(cell_index, OffCoresetRows + 'h10 * p + 4), scrambling_id);
  endfunction

  function automatic void set_row(cal_ref_model model, int unsigned cell_index, int unsigned k,
                                  bit [31:0] word0, int unsigned periodicity, int unsigned offset,
                                  int unsigned duration, int unsigned dci0, int unsigned dci1,
                                  bit [31:0] word3);
    write(model, cell_addr(cell_index, OffSetRows + 'h10 * k), word0);
    write(model, cell_addr(cell_index, OffSetRows + 'h10 * k + 4),
          {4'd0, 12'(offset), 4'd0, 12'(periodicity)});
    write(model, cell_addr(cell_index, OffSetRows + 'h10 * k + 8),
          {8'(dci1), 8'(dci0), 4'd0, 12'(duration)});
    write(model, cell_addr(cell_index, OffSetRows + 'h10 * k + 12), word3);
  endfunction

  function automatic void every_slot(cal_ref_model model, int unsigned cell_index, int unsigned k,
                                     bit [31:0] word0, int unsigned dci0, int unsigned dci1,
                                     bit [31:0] word3);
    set_row(model, cell_index, k, word0, 1, 0, 1, dci0, dci1, word3);
  endfunction

  function automatic void cell_settings(cal_ref_model model, int unsigned cell_index,
                                        int unsigned crnti, int unsigned cell_id,
                                        int unsigned a0, int unsigned d,
                                        int unsigned cand_limit = 1000,
                                        int unsigned cce_limit = 2048);
    write(model, cell_addr(cell_index, OffLimits), {4'd0, 12'(cce_limit), 5'd0, 11'(cand_limit)});
    write(model, cell_addr(cell_index, OffIdentity), {6'd0, 10'(cell_id), 16'(crnti)});
    write(model, cell_addr(cell_index, OffHashD), d);
    write(model, cell_addr(cell_index, OffHashA0), a0);
    write(model, cell_addr(cell_index, OffHashA0 + 4), a0);
    write(model, cell_addr(cell_index, OffHashA0 + 8), a0);
  endfunction

  function automatic void commit(cal_ref_model model, int unsigned cell_index);
    write(model, cell_addr(cell_index, OffCommit), 1);
    expect_read(model, cell_addr(cell_index, OffCellStatus),
                read(model, cell_addr(cell_index, OffCellStatus)) | 1, "commit pending");
  endfunction

  function automatic cal_ref_plan tick(cal_ref_model model, int unsigned cell_index,
                                       int unsigned frame, int unsigned slot,
                                       int unsigned numerology = 0);
    now += 10;
    check(model.tick(now, 3'(cell_index), 10'(frame), 7'(slot), 3'(numerology)),
          $sformatf("tick of cell %0d frame %0d slot %0d accepted", cell_index, frame, slot));
    return model.last_plan;
  endfunction

  // feeding a plan's expected outputs back as observed handshakes
  function automatic bit [15:0] new_id(cal_ref_model model, int unsigned lane);
    bit [15:0] id = {model.epoch, lane[0], 13'(next_index[lane] % model.ids_per_lane)};
    next_index[lane]++;
    issued.push_back(id);
    return id;
  endfunction

  function automatic bit [127:0] job_data(cal_ref_model model, cal_job_t job, bit [15:0] id);
    return model.reduced() ? {64'd0, job_to_reduced(job, id)} : job_to_flagship(job, id);
  endfunction

  // Jobs alternate over the lanes. The job at index wrong_rnti goes out with a wrong rnti.
  function automatic void feed_jobs(cal_ref_model model, cal_ref_plan plan, int wrong_rnti = -1);
    int unsigned last_on[MaxLanes];
    int unsigned lane;
    cal_job_t job;
    for (int l = 0; l < MaxLanes; l++) last_on[l] = 0;
    foreach (plan.jobs[i]) last_on[i%model.num_lanes] = i;
    foreach (plan.jobs[i]) begin
      lane = i % model.num_lanes;
      job = plan.jobs[i];
      if (i == wrong_rnti) job.rnti = ~job.rnti;
      now++;
      model.job(now, lane, job_data(model, job, new_id(model, lane)), last_on[lane] == i);
    end
  endfunction

  function automatic bit [15:0] ce_user(cal_ref_plan plan, longint unsigned key);
    return {plan.slot, 4'(key[11:8]), 2'(key[13:12]), 3'(plan.cell_index)};
  endfunction

  function automatic void feed_ce(cal_ref_model model, cal_ref_plan plan);
    longint unsigned occasions[$];
    bit [31:0] data;
    int unsigned fill;
    if (plan.cces.size() == 0) return;
    foreach (plan.cces[i])
      if (!((plan.cces[i] >> 8) inside {occasions})) occasions.push_back(plan.cces[i] >> 8);
    foreach (occasions[o]) begin
      fill = 0;
      data = '0;
      foreach (plan.cces[i]) begin
        if ((plan.cces[i] >> 8) != occasions[o]) continue;
        data[8*fill+:8] = plan.cces[i][7:0];
        fill++;
        if (fill == 4) begin
          now++;
          model.ce(now, data, 4'hF, ce_user(plan, occasions[o] << 8), 0);
          fill = 0;
          data = '0;
        end
      end
      if (fill != 0) begin
        now++;
        model.ce(now, data, 4'((1 << fill) - 1), ce_user(plan, occasions[o] << 8), 0);
      end
    end
    now++;
    model.ce(now, '0, '0, ce_user(plan, 0), 1);
  endfunction

  function automatic void feed(cal_ref_model model, cal_ref_plan plan);
    if (plan == null) return;
    feed_ce(model, plan);
    feed_jobs(model, plan);
  endfunction

  function automatic cal_ref_plan tick_feed(cal_ref_model model, int unsigned cell_index,
                                            int unsigned frame, int unsigned slot,
                                            int unsigned numerology = 0);
    cal_ref_plan plan = tick(model, cell_index, frame, slot, numerology);
    feed(model, plan);
    return plan;
  endfunction

  function automatic void result(cal_ref_model model, bit [15:0] id, int unsigned cell_index,
                                 bit found, bit [2:0] indication);
    now++;
    model.result(now, {41'd0, indication, found, 3'(cell_index), id});
  endfunction

  function automatic int unsigned starts(cal_ref_plan plan, int unsigned level_index);
    int unsigned value = 0;
    foreach (plan.jobs[i]) if (plan.jobs[i].level == level_index) value |= 1 << plan.jobs[i].start;
    return value;
  endfunction

  function automatic cal_ref_model flagship();
    cal_ref_model model = new(8, 2, 1, 8192, 128);
    return model;
  endfunction

  function automatic cal_ref_model reduced_build();
    cal_ref_model model = new(1, 1, 0, 2048, 64);
    return model;
  endfunction

  // A cell with Y fixed at crnti (A = 1), CORESET 0 and 1 of 16 CCEs, every set disabled
  function automatic void plain_cell(cal_ref_model model, int unsigned cell_index,
                                     int unsigned crnti, int unsigned cand_limit = 1000,
                                     int unsigned cce_limit = 2048);
    cell_settings(model, cell_index, crnti, 40 + cell_index, 1, 1000, cand_limit, cce_limit);
    coreset_row(model, cell_index, 0, 16, 1, 'h100 + cell_index);
    coreset_row(model, cell_index, 1, 16, 2, 'h200 + cell_index);
  endfunction

  // tests

  function automatic void test_registers();
    cal_ref_model model = flagship();
    cal_ref_model reduced_model = reduced_build();
    bit [31:0] rdata;
    bit [31:0] mask;

    expect_read(model, AddrId, 32'h43414C31, "ID");
    expect_read(model, AddrBuild, 32'h0001_1028, "BUILD flagship");
    expect_read(reduced_model, AddrBuild, 32'h0000_0811, "BUILD reduced");
    expect_read(model, AddrDeadline, 8000, "DEADLINE reset");
    expect_read(model, AddrStatus, 32'h1, "STATUS after reset");
    write(model, AddrDeadline, 32'h0001_2345);
    expect_read(model, AddrDeadline, 32'h2345, "DEADLINE is 16 bits");
    check(!model.apb(1, AddrDeadline, 32'h0000_ABCD, 4'b0010, rdata, mask), "byte write");
    expect_read(model, AddrDeadline, 32'hAB45, "DEADLINE byte 1 written alone");
    write(model, AddrCellActive, 32'hFFFF_FFFF);
    expect_read(model, AddrCellActive, 32'hFF, "CELL_ACTIVE flagship");
    write(reduced_model, AddrCellActive, 32'hFF);
    expect_read(reduced_model, AddrCellActive, 32'h01, "CELL_ACTIVE reduced");

    // read-only, unmapped, outside the build
    write_error(model, AddrId, 0);
    write_error(model, AddrStatus, 0);
    write_error(model, AddrTickErrors, 0);
    read_error(model, 16'h0018);
    read_error(model, 16'h0108);
    read_error(model, 16'h0002);
    read_error(model, 16'h3000);
    read_error(model, 16'h8800);
    read_error(reduced_model, cell_addr(1, OffLimits));
    read_error(reduced_model, counter_addr(1, 0));
    read_error(model, cell_addr(0, 'h008));
    read_error(model, cell_addr(0, OffCoresetRows + 'h30));
    read_error(model, cell_addr(0, OffSetRows + 'hA0));
    read_error(model, counter_addr(0, 'h30));
    read_error(model, counter_addr(0, 'h50));
    write_error(model, counter_addr(0, 0), 1);
    write_error(model, counter_addr(0, OffCellState), 1);
    write_error(model, counter_addr(0, OffLastPlan), 1);
    write_error(model, counter_addr(0, OffLastPlanSlot), 1);
    write_error(model, cell_addr(0, OffCellStatus), 1);
    write(model, counter_addr(0, OffCellEvents), '1);

    // reserved bits and shadow words
    write(model, cell_addr(2, OffCoresetRows), '1);
    expect_read(model, cell_addr(2, OffCoresetRows), 32'h8003_01FF, "CORESET word 0 fields");
    write(model, cell_addr(2, OffCoresetRows + 8), 32'hDEAD_BEEF);
    expect_read(model, cell_addr(2, OffCoresetRows + 8), 32'hDEAD_BEEF, "CORESET word 2 stored");
    write(model, cell_addr(2, OffSetRows + 'h90), '1);
    expect_read(model, cell_addr(2, OffSetRows + 'h90), 32'h83FF_3FFF, "set word 0 fields");
    write(model, cell_addr(2, OffSetRows + 'h9C), '1);
    expect_read(model, cell_addr(2, OffSetRows + 'h9C), 32'h000F_FFFF, "set word 3 fields");
    write(model, cell_addr(2, OffScheduling), '1);
    expect_read(model, cell_addr(2, OffScheduling), 32'h0000_1777, "SCHEDULING fields");
    write(model, cell_addr(2, OffDelays), '1);
    expect_read(model, cell_addr(2, OffDelays), 32'hFFFF_0FFF, "DELAYS fields");

    // EPOCH until the first commit request, refused or not
    write(model, AddrEpoch, 32'h7);
    expect_read(model, AddrEpoch, 32'h3, "EPOCH");
    write(model, cell_addr(0, OffCommit), 1);
    expect_read(model, cell_addr(0, OffCellStatus), {24'd0, 4'(RefuseHash), 4'b0100},
                "empty shadow refused for its hash");
    write_error(model, AddrEpoch, 32'h1);
    expect_read(model, AddrEpoch, 32'h3, "EPOCH locked");
    expect_read(model, AddrIrqStatus, 32'h1, "commit_refused");
    check(!model.irq_expected(), "irq masked");
    write(model, AddrIrqEnable, 32'h1F);
    check(model.irq_expected(), "irq enabled");
    write(model, AddrIrqStatus, 32'h1);
    check(!model.irq_expected(), "irq cleared");
    expect_read(model, AddrIrqStatus, 32'h0, "commit_refused cleared");

    // shadow locked while pending, free again after withdrawal
    plain_cell(model, 3, 5);
    commit(model, 3);
    write_error(model, cell_addr(3, OffLimits), 0);
    expect_read(model, AddrStatus, 32'h0000_0801, "STATUS pending of cell 3");
    write(model, cell_addr(3, OffCommit), 0);
    expect_read(model, cell_addr(3, OffCommit), 0, "commit withdrawn");
    write(model, cell_addr(3, OffLimits), 0);
    check_value(model.errors, 0, "register test mismatches");
  endfunction

  function automatic void base_config(cal_ref_model model, int unsigned cell_index);
    cell_settings(model, cell_index, 'h1234, 5, 39827, 65537, 100, 200);
    write(model, cell_addr(cell_index, OffHashA0 + 4), 39829);
    write(model, cell_addr(cell_index, OffHashA0 + 8), 39839);
    write(model, cell_addr(cell_index, OffScheduling), 0);
    coreset_row(model, cell_index, 0, 24, 1, 'h77);
    coreset_row(model, cell_index, 1, 16, 2, 'h78);
    coreset_row(model, cell_index, 2, 16, 1, 'h79, 0);
    every_slot(model, cell_index, 0, set_word0(1, 0, 0, 1, 0, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    every_slot(model, cell_index, 1, set_word0(1, 0, 0, 0, 1, 3), 41, 42, m_word(0, 0, 2, 0, 0));
    for (int k = 2; k < NumSets; k++) write(model, cell_addr(cell_index, OffSetRows + 'h10 * k), 0);
  endfunction

  function automatic void refuse(cal_ref_model model, int unsigned cell_index, int unsigned code,
                                 string what);
    write(model, cell_addr(cell_index, OffCommit), 1);
    expect_read(model, cell_addr(cell_index, OffCellStatus), {24'd0, 4'(code), 4'b0100}, what);
    expect_read(model, cell_addr(cell_index, OffCommit), 0, {what, ", COMMIT clear"});
    base_config(model, cell_index);
  endfunction

  function automatic void test_validation();
    cal_ref_model model = flagship();
    base_config(model, 0);

    write(model, cell_addr(0, OffScheduling), 4);
    refuse(model, 0, RefuseNumerology, "numerology 4");
    set_row(model, 0, 0, set_word0(1, 0, 0, 1, 0, 3), 0, 0, 1, 40, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefusePeriodicity, "periodicity 0");
    set_row(model, 0, 0, set_word0(1, 0, 0, 1, 0, 3), 2561, 0, 1, 40, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefusePeriodicity, "periodicity 2561");
    set_row(model, 0, 0, set_word0(1, 0, 0, 1, 0, 3), 4, 4, 1, 40, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefuseOffset, "offset at periodicity");
    set_row(model, 0, 0, set_word0(1, 0, 0, 1, 0, 3), 1, 0, 0, 40, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefuseDuration, "duration 0");
    set_row(model, 0, 0, set_word0(1, 0, 0, 1, 0, 3), 4, 0, 5, 40, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefuseDuration, "duration above periodicity");
    every_slot(model, 0, 0, set_word0(1, 0, 0, 1, 0, 3), 40, 0, m_word(9, 0, 0, 0, 0));
    refuse(model, 0, RefuseM, "M of 9");
    coreset_row(model, 0, 0, 0, 1, 'h77);
    refuse(model, 0, RefuseNcce, "n_cce 0");
    coreset_row(model, 0, 0, 257, 1, 'h77);
    refuse(model, 0, RefuseNcce, "n_cce 257");
    write(model, cell_addr(0, OffLimits), {4'd0, 12'd200, 5'd0, 11'd1001});
    refuse(model, 0, RefuseLimit, "cand_limit 1001");
    write(model, cell_addr(0, OffLimits), {4'd0, 12'd2049, 5'd0, 11'd100});
    refuse(model, 0, RefuseLimit, "cce_limit 2049");
    every_slot(model, 0, 1, set_word0(14'h2000, 0, 1, 0, 1, 3), 41, 42, m_word(0, 0, 2, 0, 0));
    refuse(model, 0, RefuseSymbol, "symbol 13 on a 2-symbol CORESET");
    write(model, cell_addr(0, OffHashD), 1);
    refuse(model, 0, RefuseHash, "D of 1");
    write(model, cell_addr(0, OffHashA0 + 8), 65537);
    refuse(model, 0, RefuseHash, "A2 equal to D");
    every_slot(model, 0, 2, set_word0(1, 0, 0, 0, 1, 3), 41, 0, m_word(1, 0, 0, 0, 0));
    refuse(model, 0, RefusePriority, "shared prio");
    every_slot(model, 0, 0, set_word0(14'h01FF, 0, 0, 1, 0, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefuseOccasions, "nine occasions");
    every_slot(model, 0, 0, set_word0(1, 0, 0, 1, 0, 3), 0, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefuseDciSize, "dci_size0 of 0");
    every_slot(model, 0, 0, set_word0(1, 0, 2, 1, 0, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefuseCoreset, "disabled CORESET");
    every_slot(model, 0, 0, set_word0(1, 0, 3, 1, 0, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    refuse(model, 0, RefuseCoreset, "CORESET 3");
    coreset_row(model, 0, 0, 24, 0, 'h77);
    refuse(model, 0, RefuseCoreset, "CORESET duration 0");
    for (int k = 2; k < NumSets; k++)
      every_slot(model, 0, k, set_word0(1, k, 0, 0, 0, 3), 100 + 2 * k, 101 + 2 * k,
                 m_word(1, 0, 0, 0, 0));
    refuse(model, 0, RefuseVariants, "19 variants");
    write(model, cell_addr(0, OffScheduling), 4);
    write(model, cell_addr(0, OffHashD), 1);
    refuse(model, 0, RefuseNumerology, "lowest code of two");

    // boundaries that pass
    write(model, cell_addr(0, OffLimits), {4'd0, 12'd2048, 5'd0, 11'd1000});
    every_slot(model, 0, 0, set_word0(14'h2000, 0, 0, 1, 0, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    set_row(model, 0, 1, set_word0(1, 0, 0, 0, 1, 3), 2560, 2559, 2560, 41, 42,
            m_word(0, 0, 8, 0, 0));
    write(model, cell_addr(0, OffCommit), 1);
    expect_read(model, cell_addr(0, OffCellStatus), 32'h1, "boundary shadow pending");

    // the swap makes it active and the tick is planned with it
    write(model, AddrCellActive, 1);
    check(tick_feed(model, 0, 0, 0) != null, "planned with the new tables");
    model.drain_check();
    expect_read(model, cell_addr(0, OffCellStatus), 32'h2, "configured after the swap");
    expect_read(model, AddrStatus, 32'h0001_0001, "STATUS configured");
    expect_read(model, cell_addr(0, OffSetRows + 'h14), {4'd0, 12'd2559, 4'd0, 12'd2560},
                "shadow kept after the swap");
    check_value(model.errors, 0, "validation test mismatches");
  endfunction

  function automatic void test_swap_rules();
    cal_ref_model model = flagship();
    cal_ref_model reduced_model = reduced_build();
    bit [31:0] rdata;
    bit [31:0] mask;

    // scheduled by itself: passes validation, refused at the swap
    base_config(model, 0);
    write(model, cell_addr(0, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd0, 8'd0});
    commit(model, 0);
    void'(tick(model, 0, 0, 0));
    void'(model.apb(0, 16'(cell_addr(0, OffCellStatus)), '0, '0, rdata, mask));
    check_value(mask & 32'h1FF, 0, "CELL_STATUS not compared while the swap is unseen");
    model.drain_check();
    expect_read(model, cell_addr(0, OffCellStatus), {24'd0, 4'(RefuseScheduling), 4'b1100},
                "scheduled by itself");

    // scheduled by an unconfigured cell, then by a configured one
    write(model, cell_addr(0, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd2, 8'd0});
    commit(model, 0);
    void'(tick(model, 0, 0, 1));
    model.drain_check();
    expect_read(model, cell_addr(0, OffCellStatus), {24'd0, 4'(RefuseScheduling), 4'b1100},
                "scheduled by an unconfigured cell");
    base_config(model, 2);
    commit(model, 2);
    void'(tick(model, 2, 0, 0));
    commit(model, 0);
    void'(tick(model, 0, 0, 2));
    model.drain_check();
    expect_read(model, cell_addr(0, OffCellStatus), 32'h0000_0102, "scheduled by cell 2");

    // cell 2 cannot become scheduled while it schedules cell 0
    base_config(model, 2);
    write(model, cell_addr(2, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd1, 8'd0});
    base_config(model, 1);
    commit(model, 1);
    void'(tick(model, 1, 0, 0));
    commit(model, 2);
    void'(tick(model, 2, 0, 1));
    model.drain_check();
    expect_read(model, cell_addr(2, OffCellStatus), {24'd0, 4'(RefuseScheduling), 4'b1110},
                "scheduling cell cannot become scheduled");

    // 16 variants in cell 3, two more from scheduled cell 4
    base_config(model, 3);
    for (int k = 0; k < 8; k++)
      every_slot(model, 3, k, set_word0(1, k, 0, 0, 0, 3), 10 + 2 * k, 11 + 2 * k,
                 m_word(1, 0, 0, 0, 0));
    write(model, cell_addr(3, OffSetRows + 'h80), 0);
    write(model, cell_addr(3, OffSetRows + 'h90), 0);
    commit(model, 3);
    void'(tick(model, 3, 0, 0));
    base_config(model, 4);
    write(model, cell_addr(4, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd3, 8'd0});
    every_slot(model, 4, 0, set_word0(1, 0, 0, 1, 0, 3), 100, 101, m_word(1, 0, 0, 0, 0));
    write(model, cell_addr(4, OffSetRows + 'h10), 0);
    commit(model, 4);
    void'(tick(model, 4, 0, 0));
    model.drain_check();
    expect_read(model, cell_addr(3, OffCellStatus), 32'h2, "16 variants configured");
    expect_read(model, cell_addr(4, OffCellStatus), {24'd0, 4'(RefuseVariants), 4'b1100},
                "18 variants in the scheduling group");
    expect_read(model, AddrIrqStatus, 32'h1, "commit_refused at the swap");

    // no cross-carrier scheduling in the reduced build
    base_config(reduced_model, 0);
    write(reduced_model, cell_addr(0, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd0, 8'd0});
    commit(reduced_model, 0);
    void'(tick(reduced_model, 0, 0, 0));
    reduced_model.drain_check();
    expect_read(reduced_model, cell_addr(0, OffCellStatus), {24'd0, 4'(RefuseScheduling), 4'b1100},
                "reduced build has no scheduling");
    check_value(model.errors + reduced_model.errors, 0, "swap test mismatches");
  endfunction

  function automatic void test_hash();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned expected_y[3] = '{43129, 39450, 19681};
    int unsigned slots[3] = '{0, 1, 5};

    check_value(hash_y(39827, 20001, 65537, 0), 43129, "Y(0)");
    check_value(hash_y(39827, 20001, 65537, 1), 39450, "Y(1)");
    check_value(hash_y(39827, 20001, 65537, 5), 19681, "Y(5)");
    check_value(hash_y(3, 100, 1000, 0), 300, "Y(0) reduced_model");
    check_value(hash_y(3, 100, 1000, 2), 700, "Y(2) reduced_model");
    for (int y = 0; y < 12; y++) begin
      check_value(cand_start(y, 0, 24, 4, 2, 0), 4 * (y % 6), $sformatf("m 0 at Y %0d", y));
      check_value(cand_start(y, 1, 24, 4, 2, 0), 4 * ((y + 3) % 6), $sformatf("m 1 at Y %0d", y));
    end

    // the same through a plan: N 24, L 4, M 2
    cell_settings(model, 0, 20001, 9, 39827, 65537);
    coreset_row(model, 0, 0, 24, 1, 'h3C);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(0, 0, 2, 0, 0));
    write(model, AddrCellActive, 1);
    commit(model, 0);
    foreach (slots[i]) begin
      plan = tick_feed(model, 0, 0, slots[i]);
      check(plan != null && plan.jobs.size() == 2, $sformatf("two jobs in slot %0d", slots[i]));
      if (plan == null) continue;
      check_value(starts(plan, 2),
                  (1 << 4 * (expected_y[i] % 6)) | (1 << 4 * ((expected_y[i] + 3) % 6)),
                  $sformatf("L 4 starts in slot %0d", slots[i]));
      check_value(plan.carrier_cces[0], 8, $sformatf("CCEs in slot %0d", slots[i]));
      check_value(plan.jobs[0].scrambling_id, 'h3C, "scrambling id of class 1");
      check_value(plan.jobs[0].rnti, 20001, "rnti of class 1");
    end
    plan = tick_feed(model, 0, 1, 0);
    check(plan != null && starts(plan, 2) == ((1 << 4) | (1 << 16)), "Y restarts in frame 1");
    model.drain_check();
    check_value(model.errors, 0, "hash test mismatches");
    check_value(model.plans_checked, 4, "hash plans checked");
  endfunction

  function automatic void test_wrap();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    plain_cell(model, 0, 3);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(0, 0, 8, 0, 0));
    write(model, AddrCellActive, 1);
    commit(model, 0);
    plan = tick_feed(model, 0, 0, 0);
    check(plan != null, "wrap plan");
    if (plan == null) return;
    check_value(plan.jobs.size(), 4, "M 8 at N 16 merges to 4 candidates");
    check_value(starts(plan, 2), 16'h1111, "starts 0, 4, 8 and 12");
    check_value(plan.carrier_cces[0], 16, "every CCE once");
    model.drain_check();
    expect_read(model, counter_addr(0, OffLastPlan), 32'h0010_0004, "LAST_PLAN");
    check_value(model.errors, 0, "wrap test mismatches");
  endfunction

  function automatic void test_identical_sets();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned order[$];
    plain_cell(model, 0, 9);
    every_slot(model, 0, 2, set_word0(1, 1, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    every_slot(model, 0, 5, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    every_slot(model, 0, 7, set_word0(1, 0, 0, 1, 0, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    every_slot(model, 0, 8, set_word0(1, 0, 0, 1, 0, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    write(model, AddrCellActive, 1);
    commit(model, 0);
    plan = tick_feed(model, 0, 0, 0);
    check(plan != null, "identical-set plan");
    if (plan == null) return;
    order = '{7, 8, 5, 2};
    check_list(plan.order, order, "plan order");
    check_list(plan.kept_sets(0), order, "all kept");
    check_value(plan.jobs.size(), 4, "two common and two user-specific candidates");
    foreach (plan.jobs[i])
      check_value(plan.jobs[i].set, plan.jobs[i].common ? 7 : 5, "first set in generation order");
    check_value(plan.carrier_cces[0], 4, "CCEs");
    model.drain_check();
    check_value(model.errors, 0, "identical-set test mismatches");
  endfunction

  function automatic void limit_sets(cal_ref_model model, int unsigned cell_index);
    every_slot(model, cell_index, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(4, 0, 0, 0, 0));
    every_slot(model, cell_index, 1, set_word0(1, 1, 0, 0, 1, 3), 41, 0, m_word(1, 0, 0, 0, 0));
    every_slot(model, cell_index, 2, set_word0(1, 2, 1, 0, 1, 3), 40, 0, m_word(1, 0, 0, 1, 0));
    every_slot(model, cell_index, 3, set_word0(1, 3, 0, 0, 1, 3), 40, 0, m_word(1, 0, 0, 0, 0));
  endfunction

  function automatic void test_limits();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned expected[$];

    plain_cell(model, 0, 5, 4, 100);
    limit_sets(model, 0);
    plain_cell(model, 1, 5, 100, 4);
    coreset_row(model, 1, 1, 4, 2, 'h201);
    limit_sets(model, 1);
    write(model, AddrCellActive, 3);
    commit(model, 0);
    commit(model, 1);

    plan = tick_feed(model, 0, 0, 0);
    check(plan != null, "candidate-limit plan");
    if (plan == null) return;
    check_value(starts(plan, 0), (1 << 1) | (1 << 5) | (1 << 9) | (1 << 13), "set 0 starts");
    expected = '{0};
    check_list(plan.kept_sets(0), expected, "exactly on cand_limit kept");
    expected = '{1, 2, 3};
    check_list(plan.dropped_sets(0), expected, "one candidate over, and the rest, dropped");
    check_value(plan.carrier_cands[0], 4, "kept candidates");

    plan = tick_feed(model, 1, 0, 0);
    check(plan != null, "CCE-limit plan");
    if (plan == null) return;
    expected = '{0, 1};
    check_list(plan.kept_sets(1), expected, "exactly on cce_limit, then no new CCE, kept");
    expected = '{2, 3};
    check_list(plan.dropped_sets(1), expected, "one CCE over, and the rest, dropped");
    check_value(plan.carrier_cands[1], 5, "kept candidates");
    check_value(plan.carrier_cces[1], 4, "kept CCEs");

    model.drain_check();
    expect_counter(model, 0, CntDroppedSets, 3, "DROPPED_SETS cell 0");
    expect_counter(model, 1, CntDroppedSets, 2, "DROPPED_SETS cell 1");
    expect_counter(model, 0, CntKeptCandidates, 4, "KEPT_CANDIDATES cell 0");
    expect_counter(model, 1, CntJobs, 5, "JOBS cell 1");
    expect_counter(model, 1, CntCeRequests, 4, "CE_REQUESTS cell 1");
    expect_read(model, counter_addr(0, OffLastPlan), 32'h3004_0004, "LAST_PLAN cell 0");
    expect_read(model, counter_addr(1, OffLastPlan), 32'h2004_0005, "LAST_PLAN cell 1");
    expect_read(model, counter_addr(1, OffCellEvents), 32'h6,
                "set_dropped, and level_empty of the first dropped set");
    expect_read(model, AddrIrqStatus, 32'h0, "no interrupt for drops");
    check_value(model.errors, 0, "limit test mismatches");
  endfunction

  function automatic void test_common_overflow();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned expected[$];
    bit [31:0] rdata;
    bit [31:0] mask;

    // n_ci 3 must not move common candidates, and the dropped set's empty L 8 is not certain
    plain_cell(model, 2, 5, 5, 100);
    coreset_row(model, 2, 1, 4, 1, 0);
    write(model, cell_addr(2, OffScheduling), {25'd0, 3'd3, 4'd0});
    every_slot(model, 2, 0, set_word0(1, 0, 0, 1, 0, 3), 40, 0, m_word(4, 0, 0, 0, 0));
    every_slot(model, 2, 1, set_word0(1, 0, 0, 1, 0, 3), 40, 0, m_word(0, 2, 0, 0, 0));
    every_slot(model, 2, 2, set_word0(1, 0, 1, 0, 1, 3), 41, 0, m_word(1, 0, 0, 1, 0));
    write(model, AddrCellActive, 4);
    commit(model, 2);
    plan = tick_feed(model, 2, 0, 0);
    check(plan != null, "common-overflow plan");
    if (plan == null) return;
    check(plan.common_overflow, "common overflow");
    expected = '{0, 1};
    check_list(plan.kept_sets(2), expected, "common sets kept");
    expected = '{2};
    check_list(plan.dropped_sets(2), expected, "user-specific set dropped");
    check_value(starts(plan, 0), 16'h1111, "L 1 starts of the common set");
    check_value(starts(plan, 1), (1 << 0) | (1 << 8), "L 2 starts of the common set");
    check(!plan.level_empty && plan.level_empty_maybe, "empty level after the overflow");
    check_value(plan.jobs[0].scrambling_id, 42, "class 0 takes cell_id");
    check_value(plan.jobs[0].rnti, 0, "class 0 has no rnti");
    model.drain_check();
    expect_counter(model, 2, CntCommonOverflows, 1, "COMMON_OVERFLOWS");
    expect_counter(model, 2, CntDroppedSets, 1, "DROPPED_SETS");
    expect_counter(model, 2, CntPlannedSlots, 1, "PLANNED_SLOTS");
    expect_read(model, counter_addr(2, OffLastPlan), 32'h1006_0006, "LAST_PLAN");
    void'(model.apb(0, 16'(counter_addr(2, OffCellEvents)), '0, '0, rdata, mask));
    check(rdata == 32'h3 && mask == 32'hFFFF_FFFB, "overflow and drop events, level_empty unknown");
    expect_read(model, AddrIrqStatus, 32'h4, "common_overflow interrupt");

    // a level with floor(N/L) = 0
    plain_cell(model, 3, 5);
    coreset_row(model, 3, 1, 4, 1, 0);
    every_slot(model, 3, 0, set_word0(1, 0, 1, 1, 0, 3), 40, 0, m_word(1, 0, 0, 1, 0));
    write(model, AddrCellActive, 8);
    commit(model, 3);
    plan = tick_feed(model, 3, 0, 0);
    check(plan != null && plan.level_empty && plan.jobs.size() == 1, "empty L 8 on 4 CCEs");
    model.drain_check();
    expect_read(model, counter_addr(3, OffCellEvents), 32'h4, "level_empty event");
    write(model, counter_addr(3, OffCellEvents), 32'h4);
    expect_read(model, counter_addr(3, OffCellEvents), 32'h0, "level_empty cleared");
    check_value(model.errors, 0, "common-overflow test mismatches");
  endfunction

  // set 0 common for group 0, set 1 user-specific for group 1, one candidate each
  function automatic void group_cell(cal_ref_model model, bit [31:0] delays,
                                     bit [1:0] common_groups = 2'b01,
                                     bit [1:0] user_groups = 2'b10);
    plain_cell(model, 0, 5);
    write(model, cell_addr(0, OffDelays), delays);
    write(model, cell_addr(0, OffSkipDurations), 32'h0005_0403);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 1, 0, common_groups), 40, 0, m_word(1, 0, 0, 0, 0));
    every_slot(model, 0, 1, set_word0(1, 0, 0, 0, 1, user_groups), 41, 0, m_word(1, 0, 0, 0, 0));
    write(model, AddrCellActive, 1);
    commit(model, 0);
    // The swap reaches the feedback settings at the tick after the one that carries it
    void'(tick_feed(model, 0, 1023, 9));
  endfunction

  function automatic void check_plan_sets(cal_ref_plan plan, int unsigned expected[$],
                                          string what);
    int unsigned none[$];
    if (plan == null) check_list(none, expected, what);
    else check_list(plan.order, expected, what);
  endfunction

  function automatic void test_switch_delay();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    group_cell(model, 32'h0000_0002);
    plan = tick_feed(model, 0, 0, 0);
    check_plan_sets(plan, '{0}, "slot 0 in group 0");
    result(model, issued[issued.size()-1], 0, 1, IndSwitchGroup1);
    plan = tick_feed(model, 0, 0, 1);
    check_plan_sets(plan, '{0}, "slot 1 still group 0");
    plan = tick_feed(model, 0, 0, 2);
    check_plan_sets(plan, '{0}, "slot 2 still group 0");
    expect_read(model, counter_addr(0, OffCellState), 32'h0, "CELL_STATE before the switch");
    plan = tick_feed(model, 0, 0, 3);
    check_plan_sets(plan, '{1}, "slot 3 in group 1");
    model.drain_check();
    expect_read(model, counter_addr(0, OffCellState), 32'h1, "CELL_STATE group 1");
    expect_counter(model, 0, CntSwitches, 1, "SWITCHES");
    expect_counter(model, 0, CntResultsFound, 1, "RESULTS_FOUND");
    check_value(model.errors, 0, "switch test mismatches");
  endfunction

  function automatic void test_switch_and_fallback();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    // switch_delay 0, fallback_delay 0, fallback_timer 2
    group_cell(model, 32'h0002_0000);
    plan = tick_feed(model, 0, 0, 0);
    check_plan_sets(plan, '{0}, "s0 group 0");
    result(model, issued[issued.size()-1], 0, 1, IndSwitchGroup1);
    expect_read(model, counter_addr(0, OffCellState), 32'h0002_0000, "found restarts the timer");
    plan = tick_feed(model, 0, 0, 1);
    check_plan_sets(plan, '{1}, "s1 switched to group 1");
    expect_read(model, counter_addr(0, OffCellState), 32'h0001_0001, "s1 timer 1");
    plan = tick_feed(model, 0, 0, 2);
    expect_read(model, counter_addr(0, OffCellState), 32'h0000_0001, "s2 timer expired");
    result(model, issued[issued.size()-1], 0, 1, IndSwitchGroup1);
    plan = tick_feed(model, 0, 0, 3);
    check_plan_sets(plan, '{1}, "s3 switch beats the fallback");
    expect_read(model, counter_addr(0, OffCellState), 32'h0001_0001, "s3 timer restarted");
    expect_counter(model, 0, CntFallbacks, 0, "no fallback at s3");
    plan = tick_feed(model, 0, 0, 4);
    plan = tick_feed(model, 0, 0, 5);
    check_plan_sets(plan, '{0}, "s5 fell back to group 0");
    expect_counter(model, 0, CntFallbacks, 1, "FALLBACKS");

    // a switch to group 0 due with a fallback also wins
    result(model, issued[issued.size()-1], 0, 1, IndSwitchGroup1);
    plan = tick_feed(model, 0, 0, 6);
    check_plan_sets(plan, '{1}, "s6 group 1");
    plan = tick_feed(model, 0, 0, 7);
    result(model, issued[issued.size()-1], 0, 1, IndSwitchGroup0);
    plan = tick_feed(model, 0, 0, 8);
    check_plan_sets(plan, '{0}, "s8 group 0");
    model.drain_check();
    expect_counter(model, 0, CntSwitches, 4, "SWITCHES");
    expect_counter(model, 0, CntFallbacks, 1, "fallback discarded");

    // a found result without an indication restarts the timer only
    result(model, issued[issued.size()-1], 0, 1, 3'd3);
    expect_read(model, counter_addr(0, OffCellState), 32'h0002_0000, "indication 3 is none");
    check_value(model.errors, 0, "switch-fallback test mismatches");
  endfunction

  function automatic void test_skip();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    // skip_delay 0, skip_duration 0 of 3 slots, both sets in both groups
    group_cell(model, 32'h0000_0000, 2'b11, 2'b11);
    plan = tick_feed(model, 0, 0, 0);
    check_plan_sets(plan, '{0, 1}, "s0 both sets");
    result(model, issued[issued.size()-1], 0, 1, IndSkip0);
    plan = tick_feed(model, 0, 0, 1);
    check_plan_sets(plan, '{0}, "s1 skipping");
    expect_read(model, counter_addr(0, OffCellState), 32'h0000_0202, "s1 skip count 2");
    plan = tick_feed(model, 0, 0, 2);
    check_plan_sets(plan, '{0}, "s2 skipping");
    plan = tick_feed(model, 0, 0, 3);
    check_plan_sets(plan, '{0}, "s3 skipping");
    expect_read(model, counter_addr(0, OffCellState), 32'h0000_0002, "s3 last skipped slot");
    plan = tick_feed(model, 0, 0, 4);
    check_plan_sets(plan, '{0, 1}, "s4 monitoring again");
    expect_read(model, counter_addr(0, OffCellState), 32'h0, "s4 not skipping");

    // skip index 2 with a found result of another cell, and found clear ignored
    result(model, issued[issued.size()-1], 0, 0, 3'd6);
    plan = tick_feed(model, 0, 0, 5);
    check_plan_sets(plan, '{0, 1}, "found clear ignores the skip");
    result(model, issued[issued.size()-1], 0, 1, 3'd6);
    plan = tick_feed(model, 0, 0, 6);
    expect_read(model, counter_addr(0, OffCellState), 32'h0000_0402, "skip index 2 of 5 slots");
    model.drain_check();
    expect_counter(model, 0, CntSkips, 2, "SKIPS");
    check_value(model.errors, 0, "skip test mismatches");
  endfunction

  function automatic void test_cross_carrier();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned carrier_starts;
    plain_cell(model, 0, 7);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(0, 2, 0, 0, 0));
    plain_cell(model, 1, 7);
    write(model, cell_addr(1, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd0, 1'b0, 3'd2, 4'd0});
    every_slot(model, 1, 0, set_word0(1, 0, 0, 0, 0, 3), 50, 0, m_word(0, 3, 0, 0, 0));
    write(model, AddrCellActive, 3);
    commit(model, 0);
    plan = tick_feed(model, 0, 0, 0);
    check(plan != null && starts(plan, 1) == ((1 << 14) | (1 << 6)), "cell 0 alone, Mmax 2");

    commit(model, 1);
    plan = tick(model, 1, 0, 0);
    check(plan == null, "a scheduled cell plans nothing itself");
    plan = tick_feed(model, 0, 0, 1);
    check(plan != null && plan.jobs.size() == 5, "five candidates over two carriers");
    if (plan == null) return;
    carrier_starts = 0;
    foreach (plan.jobs[i]) begin
      check_value(plan.jobs[i].cell_index, 0, "job cell is the scheduling cell");
      check_value(plan.jobs[i].dci_size, plan.jobs[i].carrier != 0 ? 50 : 40, "carrier DCI size");
      check_value(plan.jobs[i].scrambling_id, 'h100, "scheduling cell CORESET scrambling");
      carrier_starts |= 1 << (plan.jobs[i].start + 16 * plan.jobs[i].carrier);
    end
    check_value(carrier_starts, ((1 << 14) | (1 << 2)) | (((1 << 2) | (1 << 6) | (1 << 12)) << 16),
                "starts with Mmax 3 and n_ci 2");
    check_value(plan.cces.size(), 8, "CCEs over both carriers");

    write(model, AddrCellActive, 1);
    plan = tick_feed(model, 0, 0, 2);
    check(plan != null && starts(plan, 1) == ((1 << 14) | (1 << 2)) && plan.jobs.size() == 2,
          "inactive carrier keeps Mmax 3");
    model.drain_check();
    expect_read(model, cell_addr(1, OffCellStatus), 32'h0000_0102, "cell 1 scheduled");
    check_value(model.errors, 0, "cross-carrier test mismatches");
  endfunction

  function automatic bit [31:0] scheduled_by(int unsigned cell_index, int unsigned n_ci);
    return {19'd0, 1'b1, 1'b0, 3'(cell_index), 1'b0, 3'(n_ci), 4'd0};
  endfunction

  // Commits the cells in order and swaps them in with every cell inactive, so the ticks that
  // carry the commits plan nothing
  function automatic void swap_in(cal_ref_model model, int unsigned cells[$],
                                  bit [7:0] active_cells);
    write(model, AddrCellActive, 0);
    foreach (cells[i]) begin
      commit(model, cells[i]);
      check(tick(model, cells[i], 1023, 0) == null, "swap tick plans nothing");
    end
    model.drain_check();
    write(model, AddrCellActive, active_cells);
  endfunction

  function automatic void expect_outcome(cal_ref_model model, int unsigned cell_index,
                                         bit [31:0] last_plan, bit [31:0] last_plan_slot,
                                         string what);
    expect_read(model, counter_addr(cell_index, OffLastPlan), last_plan, {"LAST_PLAN ", what});
    expect_read(model, counter_addr(cell_index, OffLastPlanSlot), last_plan_slot,
                {"LAST_PLAN_SLOT ", what});
  endfunction

  function automatic int unsigned carrier_jobs(cal_ref_plan plan, int unsigned carrier);
    int unsigned n = 0;
    foreach (plan.jobs[i]) if (plan.jobs[i].carrier == carrier) n++;
    return n;
  endfunction

  // Cell 0 schedules cell 1 and both have a candidate limit of 44. Sets 0 to 4 of cell 0 sit on
  // symbols 0 to 4 of a 64-CCE CORESET with eight L 1 candidates each at CCEs 3 + 8m (Y = 3), so
  // each carrier has 40 distinct candidates on 40 CCEs, told apart by DCI size 40 and 50. Sets 5
  // to 9 of cell 0 monitor in odd slots only and bring 40 more with DCI size 41, except set 9,
  // which repeats set 4. Cell 1 has no sets 5 to 9.
  function automatic void test_limits_per_cell();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned expected[$];
    cal_outcome_t outcome;
    bit [31:0] rdata;
    bit [31:0] mask;

    cell_settings(model, 0, 3, 40, 1, 1000, 44, 2048);
    coreset_row(model, 0, 0, 64, 1, 'h100);
    for (int k = 0; k < 5; k++)
      every_slot(model, 0, k, set_word0(14'(1 << k), k, 0, 0, 1, 3), 40, 0,
                 m_word(8, 0, 0, 0, 0));
    for (int k = 5; k < 9; k++)
      set_row(model, 0, k, set_word0(14'(1 << (k - 5)), k, 0, 0, 1, 3), 2, 1, 1, 41, 0,
              m_word(8, 0, 0, 0, 0));
    set_row(model, 0, 9, set_word0(14'h10, 9, 0, 0, 1, 3), 2, 1, 1, 40, 0, m_word(8, 0, 0, 0, 0));
    cell_settings(model, 1, 3, 41, 1, 1000, 44, 2048);
    coreset_row(model, 1, 0, 64, 1, 'h101);
    write(model, cell_addr(1, OffScheduling), scheduled_by(0, 0));
    for (int k = 0; k < 5; k++)
      every_slot(model, 1, k, set_word0(1, k, 0, 0, 0, 3), 50, 0, m_word(8, 0, 0, 0, 0));
    swap_in(model, '{0, 1}, 8'h03);
    expect_outcome(model, 0, 0, 0, "cell 0 before any plan");

    // frame 1 slot 0: both carriers whole
    plan = tick(model, 0, 1, 0);
    check(plan != null, "example plan, even slot");
    if (plan == null) return;
    check_value(plan.taking_part, 8'h03, "both carriers take part");
    check_value(plan.jobs.size(), 80, "80 jobs");
    check_value(plan.cces.size(), 40, "40 CE requests");
    check_value(carrier_jobs(plan, 1), 40, "40 jobs of carrier 1");
    foreach (plan.jobs[i])
      check(plan.jobs[i].level == 0 && plan.jobs[i].start % 8 == 3, "L 1 starts at 3 + 8m");
    check_value(model.outcome_count[1], 1, "one outcome of cell 1");
    check(!model.outcome_settled(1), "outcome of cell 1 open while the plan runs");
    void'(model.apb(0, 16'(counter_addr(1, OffLastPlan)), '0, '0, rdata, mask));
    check_value(mask, 0, "LAST_PLAN not compared while the plan runs");
    feed(model, plan);
    check(model.outcome_settled(1), "outcome settled once the plan is complete");
    check(!model.outcome_settled(1, now + 16), "registers may lag 16 cycles behind");
    check(model.outcome_settled(1, now + 17), "and no more");
    expect_outcome(model, 0, 32'h0028_0028, 32'h8001_0000, "cell 0, 40 of 40 kept");
    expect_outcome(model, 1, 32'h0028_0028, 32'h8001_0000, "cell 1, 40 of 40 kept");

    // frame 1 slot 1: cell 0 has 80 and drops from set 5 on, set 9 too though it adds nothing
    plan = tick_feed(model, 0, 1, 1);
    check(plan != null, "example plan, odd slot");
    if (plan == null) return;
    expected = '{0, 1, 2, 3, 4};
    check_list(plan.kept_sets(0), expected, "cell 0 keeps sets 0 to 4");
    check_list(plan.kept_sets(1), expected, "cell 1 keeps sets 0 to 4");
    expected = '{5, 6, 7, 8, 9};
    check_list(plan.dropped_sets(0), expected, "cell 0 drops the suffix from set 5");
    check_value(plan.rolled_back, 8'h01, "set 5 of cell 0 rolled back");
    check_value(plan.jobs.size(), 80, "the same 80 jobs");
    model.drain_check();
    expect_outcome(model, 0, 32'h5028_0028, 32'h8001_0001, "cell 0, five parts dropped");
    expect_outcome(model, 1, 32'h0028_0028, 32'h8001_0001, "cell 1 whole");
    expect_counter(model, 0, CntKeptCandidates, 80, "KEPT_CANDIDATES cell 0");
    expect_counter(model, 1, CntKeptCandidates, 80, "KEPT_CANDIDATES cell 1");
    expect_counter(model, 0, CntDroppedSets, 5, "DROPPED_SETS cell 0");
    expect_counter(model, 1, CntDroppedSets, 0, "DROPPED_SETS cell 1");
    expect_counter(model, 0, CntJobs, 160, "JOBS go to the cell of the plan");
    expect_counter(model, 1, CntJobs, 0, "no JOBS for the scheduled cell");
    expect_counter(model, 0, CntCeRequests, 80, "CE_REQUESTS cell 0");
    expect_counter(model, 0, CntPlannedSlots, 2, "PLANNED_SLOTS cell 0");
    expect_counter(model, 1, CntPlannedSlots, 0, "PLANNED_SLOTS cell 1");
    expect_read(model, counter_addr(0, OffCellEvents), 32'h2, "set_dropped of cell 0");
    expect_read(model, counter_addr(1, OffCellEvents), 32'h0, "no event of cell 1");

    // outcome records: cell 0 then cell 1 for each plan
    check_value(model.outcomes.size(), 4, "four outcome records");
    check_value(model.outcome_count[0], 2, "two outcomes of cell 0");
    if (model.outcomes.size() == 4) begin
      outcome = model.outcomes[2];
      check(outcome.carrier == 0 && outcome.cell_index == 0 && outcome.slot == 1 &&
            outcome.frame == 1 && outcome.last_plan == 32'h5028_0028 &&
            outcome.last_plan_slot == 32'h8001_0001, "third record is cell 0 of the odd slot");
      outcome = model.outcomes[3];
      check(outcome.carrier == 1 && outcome.last_plan == 32'h0028_0028, "fourth is cell 1");
    end
    outcome = model.expected_outcome(1);
    check(outcome.last_plan == 32'h0028_0028 && outcome.last_plan_slot == 32'h8001_0001,
          "expected_outcome of cell 1");
    check_value(model.stat_drop_plans, 1, "one plan with a drop");
    check_value(model.stat_scheduled_drop_plans, 0, "none on a scheduled carrier");
    check_value(model.stat_rollback_plans, 1, "one plan with a rollback");
    check_value(model.errors, 0, "limits-per-cell test mismatches");
  endfunction

  // N = 16, L = 8, M = 2 and DCI sizes 40 and 44 for carriers 0 and 1 with n_ci 0 and 1. With Y
  // = 6, carrier 0 starts at 8 ((6 + m) mod 2) = 0, 8 and carrier 1 at 8 ((7 + m) mod 2) = 8, 0,
  // four monitored candidates each on 16 CCEs. Cell 1's limit of 3 drops its part, and its limit
  // of 4 keeps it, with the same four jobs and 16 CE requests.
  function automatic void test_hidden_drop();
    for (int limit = 3; limit <= 4; limit++) begin
      cal_ref_model model = flagship();
      cal_ref_plan plan;
      plain_cell(model, 0, 6);
      every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 44, m_word(0, 0, 0, 2, 0));
      plain_cell(model, 1, 6, limit, 2048);
      write(model, cell_addr(1, OffScheduling), scheduled_by(0, 1));
      every_slot(model, 1, 0, set_word0(1, 0, 0, 0, 0, 3), 40, 44, m_word(0, 0, 0, 2, 0));
      swap_in(model, '{0, 1}, 8'h03);
      plan = tick_feed(model, 0, 0, 0);
      check(plan != null, "hidden-drop plan");
      if (plan == null) return;
      check_value(plan.jobs.size(), 4, $sformatf("limit %0d: four jobs", limit));
      check_value(plan.cces.size(), 16, $sformatf("limit %0d: 16 CE requests", limit));
      check_value(starts(plan, 3), (1 << 0) | (1 << 8), $sformatf("limit %0d: starts", limit));
      check_value(carrier_jobs(plan, 0), 4, $sformatf("limit %0d: jobs of carrier 0", limit));
      model.drain_check();
      expect_read(model, counter_addr(0, OffLastPlan), 32'h0010_0004,
                  $sformatf("limit %0d: LAST_PLAN cell 0", limit));
      expect_read(model, counter_addr(1, OffLastPlan), limit == 3 ? 32'h1000_0000 : 32'h0010_0004,
                  $sformatf("limit %0d: LAST_PLAN cell 1", limit));
      expect_read(model, counter_addr(1, OffLastPlanSlot), 32'h8000_0000,
                  $sformatf("limit %0d: LAST_PLAN_SLOT cell 1", limit));
      expect_counter(model, 1, CntDroppedSets, limit == 3 ? 1 : 0,
                     $sformatf("limit %0d: DROPPED_SETS cell 1", limit));
      expect_counter(model, 1, CntKeptCandidates, limit == 3 ? 0 : 4,
                     $sformatf("limit %0d: KEPT_CANDIDATES cell 1", limit));
      expect_counter(model, 0, CntDroppedSets, 0, $sformatf("limit %0d: cell 0 drops", limit));
      expect_read(model, counter_addr(1, OffCellEvents), limit == 3 ? 32'h2 : 32'h0,
                  $sformatf("limit %0d: events of cell 1", limit));
      check_value(model.stat_scheduled_drop_plans, limit == 3,
                  $sformatf("limit %0d: drop on a scheduled carrier", limit));
      check_value(model.errors, 0, $sformatf("limit %0d: hidden-drop mismatches", limit));
    end
  endfunction

  // Reduced build, limit 44. Sets 0 to 4 give 40 distinct candidates in every slot. Set 5 adds
  // eight L 1 candidates and two L 2 candidates in odd slots, 50 in all, so it is dropped there
  // although only 10 of them are new since the slot before.
  function automatic void test_reduced_consecutive();
    cal_ref_model model = reduced_build();
    cal_ref_plan plan;
    cell_settings(model, 0, 3, 40, 1, 1000, 44, 2048);
    coreset_row(model, 0, 0, 64, 1, 'h100);
    for (int k = 0; k < 5; k++)
      every_slot(model, 0, k, set_word0(14'(1 << k), k, 0, 0, 1, 3), 40, 0,
                 m_word(8, 0, 0, 0, 0));
    set_row(model, 0, 5, set_word0(14'h20, 5, 0, 0, 1, 3), 2, 1, 1, 40, 0, m_word(8, 2, 0, 0, 0));
    swap_in(model, '{0}, 8'h01);

    plan = tick_feed(model, 0, 3, 0);
    check(plan != null && plan.jobs.size() == 40, "slot 0: 40 jobs");
    model.drain_check();
    expect_outcome(model, 0, 32'h0028_0028, 32'h8003_0000, "reduced slot 0");
    plan = tick_feed(model, 0, 3, 1);
    check(plan != null && plan.jobs.size() == 40 && plan.dropped_sets(0).size() == 1,
          "slot 1: set 5 dropped");
    model.drain_check();
    expect_outcome(model, 0, 32'h1028_0028, 32'h8003_0001, "reduced slot 1, 50 against 44");
    plan = tick_feed(model, 0, 3, 2);
    model.drain_check();
    expect_outcome(model, 0, 32'h0028_0028, 32'h8003_0002, "reduced slot 2");
    expect_counter(model, 0, CntKeptCandidates, 120, "KEPT_CANDIDATES reduced");
    expect_counter(model, 0, CntDroppedSets, 1, "DROPPED_SETS reduced");

    // set 5 alone fits in a slot of its own: starts 6 and 38 at L 2, 12 new CCEs
    write(model, cell_addr(0, OffSetRows), 0);
    for (int k = 1; k < 5; k++) write(model, cell_addr(0, OffSetRows + 'h10 * k), 0);
    commit(model, 0);
    plan = tick_feed(model, 0, 3, 3);
    check(plan != null && plan.jobs.size() == 10, "set 5 alone");
    if (plan != null)
      foreach (plan.jobs[i])
        if (plan.jobs[i].level == 1)
          check(plan.jobs[i].start inside {6, 38}, "set 5 at L 2 starts at 6 and 38");
    model.drain_check();
    expect_outcome(model, 0, 32'h000C_000A, 32'h8003_0003, "set 5 alone, 10 candidates");
    check_value(model.errors, 0, "reduced consecutive-slot mismatches");
  endfunction

  // Cell 0 schedules cell 1, both with a candidate limit of 44 (Y = 3, N = 64). Common set 0 puts
  // eight L 1 candidates at 8m on symbols 0 to 4, and common set 1 on symbol 5 adds eight more
  // and two at L 2 (starts 0 and 32, new CCEs 1 and 33): 50 candidates on 50 CCEs, a common
  // overflow. User-specific sets 2 to 6 on symbols 0 to 4 are dropped for cell 0 without a
  // trial, and cell 1 keeps all five, 40 candidates at 3 + 8m with DCI size 50.
  function automatic void test_overflow_with_carrier();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned expected[$];
    cell_settings(model, 0, 3, 40, 1, 1000, 44, 2048);
    coreset_row(model, 0, 0, 64, 1, 'h100);
    every_slot(model, 0, 0, set_word0(14'h1F, 0, 0, 1, 0, 3), 40, 0, m_word(8, 0, 0, 0, 0));
    every_slot(model, 0, 1, set_word0(14'h20, 0, 0, 1, 0, 3), 40, 0, m_word(8, 2, 0, 0, 0));
    for (int k = 2; k < 7; k++)
      every_slot(model, 0, k, set_word0(14'(1 << (k - 2)), k, 0, 0, 1, 3), 40, 0,
                 m_word(8, 0, 0, 0, 0));
    cell_settings(model, 1, 3, 41, 1, 1000, 44, 2048);
    coreset_row(model, 1, 0, 64, 1, 'h101);
    write(model, cell_addr(1, OffScheduling), scheduled_by(0, 0));
    for (int k = 2; k < 7; k++)
      every_slot(model, 1, k, set_word0(1, k, 0, 0, 0, 3), 50, 0, m_word(8, 0, 0, 0, 0));
    swap_in(model, '{0, 1}, 8'h03);

    plan = tick_feed(model, 0, 0, 4);
    check(plan != null, "overflow plan");
    if (plan == null) return;
    check(plan.common_overflow, "common overflow");
    expected = '{0, 1};
    check_list(plan.kept_sets(0), expected, "cell 0 keeps its common sets");
    expected = '{2, 3, 4, 5, 6};
    check_list(plan.dropped_sets(0), expected, "and drops every user-specific set");
    check_list(plan.kept_sets(1), expected, "cell 1 keeps all of its sets");
    check_value(plan.rolled_back, 0, "no trial failed");
    check_value(plan.jobs.size(), 90, "50 common and 40 carrier 1 jobs");
    check_value(plan.cces.size(), 90, "90 CE requests");
    check_value(carrier_jobs(plan, 1), 40, "jobs of carrier 1");
    model.drain_check();
    expect_outcome(model, 0, 32'h5032_0032, 32'h8000_0004, "cell 0 over its limits");
    expect_outcome(model, 1, 32'h0028_0028, 32'h8000_0004, "cell 1 whole");
    expect_counter(model, 0, CntCommonOverflows, 1, "COMMON_OVERFLOWS cell 0");
    expect_counter(model, 1, CntCommonOverflows, 0, "COMMON_OVERFLOWS cell 1");
    expect_counter(model, 0, CntDroppedSets, 5, "DROPPED_SETS cell 0");
    expect_counter(model, 1, CntDroppedSets, 0, "DROPPED_SETS cell 1");
    expect_counter(model, 0, CntKeptCandidates, 50, "KEPT_CANDIDATES cell 0");
    expect_counter(model, 1, CntKeptCandidates, 40, "KEPT_CANDIDATES cell 1");
    expect_read(model, counter_addr(0, OffCellEvents), 32'h3, "overflow and drop of cell 0");
    expect_read(model, counter_addr(1, OffCellEvents), 32'h0, "no event of cell 1");
    expect_read(model, AddrIrqStatus, 32'h4, "common_overflow interrupt");
    check_value(model.stat_overflow_plans, 1, "one plan with a common overflow");
    check_value(model.stat_rollback_plans, 0, "no rollback");
    check_value(model.errors, 0, "overflow-with-carrier mismatches");
  endfunction

  // Cell 1 has zero limits. Its part of set 2 has no candidates (M all 0) and is kept, its parts
  // of sets 3 and 4 are dropped. Cell 0 keeps two candidates in each of sets 2 to 4 at 5 and 13.
  function automatic void test_zero_limits_scheduled();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned expected[$];
    plain_cell(model, 0, 5);
    for (int k = 2; k < 5; k++)
      every_slot(model, 0, k, set_word0(14'(1 << (k - 2)), k - 2, 0, 0, 1, 3), 40, 0,
                 m_word(2, 0, 0, 0, 0));
    plain_cell(model, 1, 5, 0, 0);
    write(model, cell_addr(1, OffScheduling), scheduled_by(0, 0));
    every_slot(model, 1, 2, set_word0(1, 0, 0, 0, 0, 3), 50, 0, m_word(0, 0, 0, 0, 0));
    for (int k = 3; k < 5; k++)
      every_slot(model, 1, k, set_word0(1, k, 0, 0, 0, 3), 50, 0, m_word(2, 0, 0, 0, 0));
    swap_in(model, '{0, 1}, 8'h03);

    plan = tick_feed(model, 0, 0, 0);
    check(plan != null, "zero-limit plan");
    if (plan == null) return;
    check_value(plan.jobs.size(), 6, "six jobs of cell 0");
    check_value(carrier_jobs(plan, 1), 0, "no job of carrier 1");
    check_value(starts(plan, 0), (1 << 5) | (1 << 13), "starts 5 and 13");
    expected = '{2};
    check_list(plan.kept_sets(1), expected, "an empty part fits zero limits");
    expected = '{3, 4};
    check_list(plan.dropped_sets(1), expected, "the rest of cell 1 dropped");
    check_value(plan.rolled_back, 8'h02, "set 3 of cell 1 rolled back");
    model.drain_check();
    expect_outcome(model, 0, 32'h0006_0006, 32'h8000_0000, "cell 0");
    expect_outcome(model, 1, 32'h2000_0000, 32'h8000_0000, "cell 1 with zero limits");
    expect_counter(model, 1, CntDroppedSets, 2, "DROPPED_SETS cell 1");
    expect_counter(model, 1, CntKeptCandidates, 0, "KEPT_CANDIDATES cell 1");
    expect_read(model, counter_addr(1, OffCellEvents), 32'h2, "set_dropped of cell 1");
    expect_read(model, counter_addr(0, OffCellEvents), 32'h0, "no event of cell 0");
    expect_read(model, AddrIrqStatus, 32'h0, "no interrupt");

    // cell 1 inactive: it takes no part, and its registers keep the last outcome
    write(model, AddrCellActive, 8'h01);
    plan = tick_feed(model, 0, 0, 1);
    check(plan != null && plan.taking_part == 8'h01, "cell 1 inactive takes no part");
    model.drain_check();
    expect_outcome(model, 1, 32'h2000_0000, 32'h8000_0000, "cell 1 kept");
    expect_outcome(model, 0, 32'h0006_0006, 32'h8000_0001, "cell 0 again");
    check_value(model.errors, 0, "zero-limit mismatches");
  endfunction

  // Generation is carrier-major. Cell 0's set 0 (prio 0) has one L 1 candidate per carrier, at 5
  // for cell 0 and at 9 for cell 1 (n_ci 4). Cell 0's set 1 (prio 1) has four, at 5, 9, 13 and
  // 1. The job at 9 is first produced by set 1 of carrier 0, before carrier 1's set 0.
  function automatic void test_generation_order();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    plain_cell(model, 0, 5);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(1, 0, 0, 0, 0));
    every_slot(model, 0, 1, set_word0(1, 1, 0, 0, 1, 3), 40, 0, m_word(4, 0, 0, 0, 0));
    plain_cell(model, 1, 5);
    write(model, cell_addr(1, OffScheduling), scheduled_by(0, 4));
    every_slot(model, 1, 0, set_word0(1, 0, 0, 0, 0, 3), 40, 0, m_word(1, 0, 0, 0, 0));
    swap_in(model, '{0, 1}, 8'h03);

    plan = tick_feed(model, 0, 0, 0);
    check(plan != null && plan.jobs.size() == 4, "four jobs");
    if (plan == null) return;
    foreach (plan.jobs[i]) begin
      case (plan.jobs[i].start)
        5: check(plan.jobs[i].set == 0 && plan.jobs[i].carrier == 0, "start 5 from set 0");
        9, 13, 1: check(plan.jobs[i].set == 1 && plan.jobs[i].carrier == 0,
                        $sformatf("start %0d from set 1 of carrier 0", plan.jobs[i].start));
        default: check(0, $sformatf("unexpected start %0d", plan.jobs[i].start));
      endcase
    end
    model.drain_check();
    expect_outcome(model, 0, 32'h0004_0004, 32'h8000_0000, "cell 0, the duplicate counted once");
    expect_outcome(model, 1, 32'h0001_0001, 32'h8000_0000, "cell 1 counts its own candidate");
    check_value(model.errors, 0, "generation-order mismatches");
  endfunction

  // Lateness is measured on each plan's own beats and exactly, however long the wait
  function automatic void test_lateness();
    cal_ref_model model = flagship();
    cal_ref_plan first;
    cal_ref_plan second;
    plain_cell(model, 0, 5);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    plain_cell(model, 1, 6);
    every_slot(model, 1, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    write(model, AddrCellActive, 3);
    commit(model, 0);
    commit(model, 1);
    write(model, AddrDeadline, 100);

    // the older plan's last job waits on lane 0 while the newer one completes on lane 1
    first = tick(model, 0, 0, 0);
    second = tick(model, 1, 0, 0);
    if (first == null || second == null) begin
      check(0, "lateness plans");
      return;
    end
    feed_ce(model, first);
    feed_ce(model, second);
    now++;
    model.job(now, 0, job_data(model, first.jobs[0], new_id(model, 0)), 0);
    now++;
    model.job(now, 1, job_data(model, second.jobs[0], new_id(model, 1)), 0);
    now++;
    model.job(now, 1, job_data(model, second.jobs[1], new_id(model, 1)), 1);
    now += 200;
    model.job(now, 0, job_data(model, first.jobs[1], new_id(model, 0)), 1);
    check_value(model.pending_plans(), 0, "both plans complete");
    expect_counter(model, 0, CntLatePlans, 1, "older plan late");
    expect_counter(model, 1, CntLatePlans, 0, "newer plan on time on its own beats");

    // 2^16 + 10 cycles is late against a DEADLINE of 65535
    write(model, AddrDeadline, 65535);
    first = tick(model, 0, 0, 1);
    if (first == null) return;
    feed_ce(model, first);
    now += 65536;
    feed_jobs(model, first);
    expect_counter(model, 0, CntLatePlans, 2, "a wait past 2^16 cycles is late");
    check_value(model.errors, 0, "lateness mismatches");
  endfunction

  // skip_delay 2 goes to 0 with the commit carried by the tick of slot 1. The result after that
  // tick still uses 2, so its skip of 3 slots starts at slot 1 + 1 + 2 = 4. Results after the
  // tick of slot 7 use 0, so a skip there starts at slot 8.
  function automatic void test_feedback_commit();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    bit [31:0] rdata;
    bit [31:0] mask;
    int unsigned hazards;
    group_cell(model, 32'h0000_0020, 2'b11, 2'b11);
    void'(tick_feed(model, 0, 0, 0));
    write(model, cell_addr(0, OffDelays), 32'h0000_0000);
    commit(model, 0);
    void'(tick_feed(model, 0, 0, 1));
    result(model, issued[issued.size()-1], 0, 1, IndSkip0);
    for (int s = 2; s < 12; s++) begin
      plan = tick_feed(model, 0, s / 10, s % 10);
      if (s == 7) result(model, issued[issued.size()-1], 0, 1, IndSkip0);
      if (s inside {[4:6], [8:10]}) check_plan_sets(plan, '{0}, $sformatf("slot %0d skipped", s));
      else check_plan_sets(plan, '{0, 1}, $sformatf("slot %0d monitored", s));
    end
    model.drain_check();
    expect_counter(model, 0, CntSkips, 2, "SKIPS");

    // A swap refused while the cell is inactive leaves its next tick unpredictable when the
    // refused bank has other delays
    hazards = model.hazards;
    write(model, cell_addr(0, OffDelays), 32'h0000_0030);
    write(model, cell_addr(0, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd0, 8'd0});
    commit(model, 0);
    write(model, AddrCellActive, 0);
    check(tick(model, 0, 2, 0) == null, "inactive carrying tick");
    void'(tick(model, 0, 2, 1));
    check_value(model.hazards, hazards + 1, "tick before the refused swap was seen");
    model.drain_check();
    void'(model.apb(0, 16'(cell_addr(0, OffCellStatus)), '0, '0, rdata, mask));
    check_value(rdata & 32'hFF, {4'(RefuseScheduling), 4'b1110}, "refused at the swap");
    check_value(model.errors, 0, "feedback-commit mismatches");
  endfunction

  function automatic void test_calendar();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    plain_cell(model, 0, 5);
    write(model, cell_addr(0, OffScheduling), 1);
    set_row(model, 0, 0, set_word0(1, 0, 0, 1, 0, 3), 4, 1, 2, 40, 0, m_word(1, 0, 0, 0, 0));
    write(model, AddrCellActive, 1);
    commit(model, 0);
    // numerology 1: a = 20 f + n, on time when (a - 1) mod 4 < 2
    check(tick_feed(model, 0, 0, 0, 1) == null, "a 0 off");
    check(tick_feed(model, 0, 0, 1, 1) != null, "a 1 on");
    check(tick_feed(model, 0, 0, 2, 1) != null, "a 2 on");
    check(tick_feed(model, 0, 0, 3, 1) == null, "a 3 off");
    check(tick_feed(model, 0, 1, 0, 1) == null, "a 20 off");
    check(tick_feed(model, 0, 1, 1, 1) != null, "a 21 on");
    check(tick_feed(model, 0, 1, 19, 1) == null, "a 39 off");

    // acceptance
    check(!model.tick(now, 3'd0, 10'd0, 7'd0, 3'd0), "numerology differs from the cell");
    check(!model.tick(now, 3'd0, 10'd0, 7'd20, 3'd1), "slot 20 at numerology 1");
    check(!model.tick(now, 3'd5, 10'd0, 7'd0, 3'd4), "numerology 4");
    check(model.tick(now, 3'd5, 10'd0, 7'd79, 3'd3), "slot 79 of an unconfigured cell");
    model.tick_dropped(now);
    model.set_startup(1);
    check(!model.tick(now, 3'd5, 10'd0, 7'd0, 3'd0), "start-up clear");
    model.set_startup(0);
    model.drain_check();
    expect_read(model, AddrTickErrors, 5, "TICK_ERRORS");
    expect_counter(model, 0, CntTicks, 7, "TICKS cell 0");
    expect_counter(model, 5, CntTicks, 1, "TICKS cell 5");
    expect_counter(model, 0, CntPlannedSlots, 3, "PLANNED_SLOTS cell 0");
    expect_read(model, AddrIrqStatus, 32'h2, "tick_error");
    check_value(model.errors, 0, "calendar test mismatches");
  endfunction

  function automatic void test_results();
    cal_ref_model model = flagship();
    cal_ref_model reduced_model = reduced_build();
    cal_ref_plan plan;
    bit [15:0] id;
    plain_cell(model, 0, 5);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    write(model, AddrEpoch, 2);
    write(model, AddrCellActive, 1);
    commit(model, 0);
    plan = tick_feed(model, 0, 0, 0);
    id = issued[issued.size()-1];
    check_value(id[15:14], 2, "job ids carry EPOCH");

    result(model, {2'd1, id[13:0]}, 0, 1, 0);
    expect_read(model, AddrStaleResults, 1, "other epoch is stale");
    result(model, {id[15:14], id[13], 13'd4000}, 0, 1, 0);
    expect_read(model, AddrBadResults, 1, "id never sent");
    expect_read(model, AddrIrqStatus, 32'h10, "bad_result");
    result(model, id, 0, 0, 0);
    result(model, id, 0, 1, 0);
    expect_read(model, AddrBadResults, 2, "id freed by the first result");
    expect_counter(model, 0, CntResultsFound, 0, "found clear not counted");

    // an id may be used again once freed
    plan = tick(model, 0, 0, 1);
    feed_ce(model, plan);
    now++;
    model.job(now, id[13], job_data(model, plan.jobs[0], id), 0);
    now++;
    model.job(now, id[13], job_data(model, plan.jobs[1], new_id(model, id[13])), 1);
    model.drain_check();
    check_value(model.errors, 0, "freed id used again");

    base_config(reduced_model, 0);
    write(reduced_model, AddrCellActive, 1);
    commit(reduced_model, 0);
    plan = tick_feed(reduced_model, 0, 0, 0);
    check(plan != null && plan.jobs.size() == 6, "reduced plan");
    reduced_model.drain_check();
    id = issued[issued.size()-1];
    result(reduced_model, id, 1, 1, 0);
    expect_read(reduced_model, AddrBadResults, 1, "cell outside the reduced build");
    result(reduced_model, id, 0, 1, 0);
    expect_read(reduced_model, AddrBadResults, 2, "its id was freed");
    result(reduced_model, {id[15:14], 1'b1, id[12:0]}, 0, 1, 0);
    expect_read(reduced_model, AddrBadResults, 3, "lane 1 outside the reduced build");
    expect_counter(reduced_model, 0, CntJobs, 6, "JOBS reduced");
    check_value(reduced_model.errors, 0, "reduced build mismatches");
  endfunction

  // Scoreboard faults, each on a fresh plan of five jobs and five CCEs on one occasion. The common
  // set 4 gives L 2 at CCE 0, set 0 gives L 1 at 5, 9, 13 and 1, and sets 1 to 3 are dropped.
  function automatic cal_ref_model fault_model(output cal_ref_plan plan);
    cal_ref_model model = flagship();
    model.quiet_errors = 1;
    plain_cell(model, 0, 5, 5, 100);
    limit_sets(model, 0);
    every_slot(model, 0, 4, set_word0(1, 0, 0, 1, 0, 3), 40, 0, m_word(0, 1, 0, 0, 0));
    write(model, AddrCellActive, 1);
    commit(model, 0);
    plan = tick(model, 0, 0, 0);
    return model;
  endfunction

  function automatic void test_scoreboard();
    cal_ref_model model;
    cal_ref_plan plan;
    cal_job_t job;
    bit [15:0] id;

    // clean run and completion time
    model = fault_model(plan);
    check(plan != null && plan.jobs.size() == 5 && plan.cces.size() == 5, "fault plan shape");
    if (plan == null) return;
    write(model, AddrDeadline, 7);
    feed(model, plan);
    model.drain_check();
    check_value(model.errors, 0, "clean plan");
    check_value(model.worst_plan_cycles, 8, "completion time");
    check_value(model.jobs_checked, 5, "jobs checked");
    check_value(model.ce_checked, 5, "CE requests checked");
    expect_counter(model, 0, CntLatePlans, 1, "late plan");
    expect_read(model, counter_addr(0, OffCellEvents), 32'hA, "late and dropped events");
    expect_read(model, AddrIrqStatus, 32'h8, "late_plan interrupt");

    // missing job
    model = fault_model(plan);
    feed_ce(model, plan);
    now++;
    model.job(now, 0, job_data(model, plan.jobs[0], new_id(model, 0)), 1);
    model.drain_check();
    check_value(model.errors, 4, "four missing jobs");

    // duplicate job inside the plan, then one after it completed
    model = fault_model(plan);
    feed_ce(model, plan);
    now++;
    model.job(now, 0, job_data(model, plan.jobs[0], new_id(model, 0)), 0);
    foreach (plan.jobs[i]) begin
      now++;
      model.job(now, 0, job_data(model, plan.jobs[i], new_id(model, 0)), i == 4);
    end
    check_value(model.errors, 1, "duplicate job");
    check_value(model.pending_plans(), 0, "plan complete despite the duplicate");
    now++;
    model.job(now, 1, job_data(model, plan.jobs[0], new_id(model, 1)), 1);
    check_value(model.errors, 2, "job after completion");

    // a field outside the identity
    model = fault_model(plan);
    feed_ce(model, plan);
    feed_jobs(model, plan, 1);
    model.drain_check();
    check_value(model.errors, 1, "wrong rnti");

    // lane bit, epoch and reused id
    model = fault_model(plan);
    feed_ce(model, plan);
    id = new_id(model, 0);
    now++;
    model.job(now, 1, job_data(model, plan.jobs[0], id), 0);
    check_value(model.errors, 1, "lane bit");
    now++;
    model.job(now, 1, job_data(model, plan.jobs[1], id), 0);
    check_value(model.errors, 3, "lane bit and id reused");
    id = new_id(model, 1);
    id[15:14] = 2'd3;
    now++;
    model.job(now, 1, job_data(model, plan.jobs[2], id), 0);
    check_value(model.errors, 4, "epoch");

    // job of a dropped set, CE tlast on a request beat, low bytes, extra request
    model = fault_model(plan);
    job = plan.jobs[1];
    job.set = 4'd1;
    job.dci_size = 8'd41;
    now++;
    model.job(now, 0, job_data(model, job, new_id(model, 0)), 0);
    check_value(model.errors, 1, "job of a dropped set");
    now++;
    model.ce(now, 32'h0, 4'b0101, ce_user(plan, 0), 1);
    check_value(model.errors, 4, "tlast, tkeep and CCE 0 twice");
    now++;
    model.ce(now, 32'h0000_00FF, 4'b0001, ce_user(plan, 0), 0);
    check_value(model.errors, 5, "extra CCE 255");
    now++;
    model.ce(now, '0, '0, ce_user(plan, 0), 0);
    check_value(model.errors, 6, "empty beat without tlast");

    // missing end beat and unknown plan
    model = fault_model(plan);
    feed_jobs(model, plan);
    now++;
    model.ce(now, {8'd13, 8'd9, 8'd5, 8'd1}, 4'hF, ce_user(plan, 0), 0);
    now++;
    model.ce(now, 32'd0, 4'h1, ce_user(plan, 0), 0);
    now++;
    model.job(now, 1, job_data(model, plan.jobs[0], new_id(model, 1)) | (128'd9 << 95), 1);
    check_value(model.errors, 1, "job for slot 9 matches no plan");
    model.drain_check();
    check_value(model.errors, 2, "no empty end beat");
    check_value(model.finish(), 2, "finish returns the count");
  endfunction

  function automatic void test_interleave();
    cal_ref_model model = flagship();
    cal_ref_plan first;
    cal_ref_plan second;
    plain_cell(model, 0, 5);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    plain_cell(model, 1, 6);
    every_slot(model, 1, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    write(model, AddrCellActive, 3);
    commit(model, 0);
    commit(model, 1);
    first = tick(model, 0, 0, 0);
    second = tick(model, 1, 0, 0);
    if (first == null || second == null) begin
      check(0, "interleave plans");
      return;
    end

    // the second plan uses only lane 1, the first only lane 0, and CE in tick order
    feed_ce(model, first);
    feed_ce(model, second);
    now++;
    model.job(now, 1, job_data(model, second.jobs[0], new_id(model, 1)), 0);
    now++;
    model.job(now, 1, job_data(model, second.jobs[1], new_id(model, 1)), 1);
    now++;
    model.job(now, 0, job_data(model, first.jobs[0], new_id(model, 0)), 0);
    now++;
    model.job(now, 0, job_data(model, first.jobs[1], new_id(model, 0)), 1);
    check_value(model.pending_plans(), 0, "both plans complete without a drain");
    check_value(model.errors, 0, "plans on separate lanes");

    // a plan out of tick order on one lane
    model.quiet_errors = 1;
    first = tick(model, 0, 0, 1);
    second = tick(model, 1, 0, 1);
    feed_ce(model, first);
    feed_ce(model, second);
    now++;
    model.job(now, 0, job_data(model, second.jobs[0], new_id(model, 0)), 1);
    now++;
    model.job(now, 0, job_data(model, first.jobs[0], new_id(model, 0)), 1);
    check_value(model.errors, 1, "earlier plan after a later one on a lane");
    model.drain_check();
    check_value(model.errors, 4, "and the jobs it left missing");

    // a plan is judged once every lane has moved past it, without waiting for a drain
    first = tick(model, 0, 0, 2);
    second = tick(model, 1, 0, 2);
    feed_ce(model, first);
    feed_ce(model, second);
    now++;
    model.job(now, 0, job_data(model, first.jobs[0], new_id(model, 0)), 1);
    now++;
    model.job(now, 1, job_data(model, second.jobs[0], new_id(model, 1)), 0);
    check_value(model.errors, 5, "missing job found when lane 1 moved on");
    now++;
    model.job(now, 1, job_data(model, second.jobs[1], new_id(model, 1)), 1);
    check_value(model.pending_plans(), 0, "both plans judged");
  endfunction

  function automatic void test_reset_and_unknowns();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    bit [15:0] id;
    bit [31:0] rdata;
    bit [31:0] mask;

    // reset drops plans, ids and settings
    plain_cell(model, 0, 5);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    write(model, AddrCellActive, 1);
    write(model, AddrDeadline, 100);
    commit(model, 0);
    plan = tick(model, 0, 0, 0);
    feed_ce(model, plan);
    now++;
    id = new_id(model, 0);
    model.job(now, 0, job_data(model, plan.jobs[0], id), 0);
    model.reset();
    check_value(model.pending_plans(), 0, "reset drops expected plans");
    expect_read(model, cell_addr(0, OffCellStatus), 0, "CELL_STATUS after reset");
    expect_read(model, AddrDeadline, 8000, "DEADLINE after reset");
    expect_read(model, cell_addr(0, OffLimits), 0, "shadow after reset");
    write(model, AddrEpoch, 0);
    result(model, id, 0, 1, 0);
    expect_read(model, AddrBadResults, 1, "ids forgotten by reset");
    expect_counter(model, 0, CntTicks, 0, "TICKS after reset");

    // a plan that sends nothing is not timed while DEADLINE is short
    plain_cell(model, 0, 5, 0, 100);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    write(model, AddrCellActive, 1);
    write(model, AddrIrqEnable, 32'h8);
    write(model, AddrDeadline, 100);
    commit(model, 0);
    plan = tick(model, 0, 0, 0);
    check(plan != null && plan.jobs.size() == 0 && plan.dropped_sets(0).size() == 1, "all dropped");
    model.drain_check();
    void'(model.apb(0, 16'(counter_addr(0, 4 * CntLatePlans)), '0, '0, rdata, mask));
    check_value(mask, 0, "LATE_PLANS unknown after an untimed empty plan");
    void'(model.apb(0, 16'(AddrIrqStatus), '0, '0, rdata, mask));
    check_value(mask[IrqLatePlan], 0, "late_plan unknown");
    check(!model.irq_known(), "irq unknown");
    write(model, AddrIrqStatus, 32'h8);
    check(model.irq_known() && !model.irq_expected(), "irq known after W1C");

    // the same with the default DEADLINE is taken as on time
    model.reset();
    plain_cell(model, 0, 5, 0, 100);
    every_slot(model, 0, 0, set_word0(1, 0, 0, 0, 1, 3), 40, 0, m_word(2, 0, 0, 0, 0));
    write(model, AddrCellActive, 1);
    commit(model, 0);
    void'(tick(model, 0, 0, 0));
    check(!model.outcome_settled(0), "empty plan not yet known decided");
    check(!model.outcome_settled(0, now + 4016) && model.outcome_settled(0, now + 4017),
          "empty plan decided within 4,000 cycles, registers 16 later");
    model.drain_check();
    check(model.outcome_settled(0), "empty plan decided at the drain");
    expect_counter(model, 0, CntLatePlans, 0, "empty plan on time");
    expect_read(model, counter_addr(0, OffLastPlan), 32'h1000_0000, "LAST_PLAN all dropped");

    // a shadow write right after the carrying tick cannot be predicted
    plain_cell(model, 1, 5);
    commit(model, 1);
    void'(tick(model, 1, 0, 0));
    void'(model.apb(1, 16'(cell_addr(1, OffLimits)), 32'h5, 4'hF, rdata, mask));
    check(!model.pslverr_known, "pslverr unknown inside the swap window");
    model.drain_check();
    void'(model.apb(1, 16'(cell_addr(1, OffLimits)), 32'h5, 4'hF, rdata, mask));
    check(model.pslverr_known, "pslverr known after the drain");
    check_value(model.errors, 0, "reset test mismatches");
  endfunction

  // Legal reorderings must pass: random lanes, any order inside a plan, CE beats of one to four
  // requests, streams drained at random. A fixed LCG keeps both simulators on one sequence.
  longint unsigned lcg;

  function automatic int unsigned draw(int unsigned range);
    lcg = lcg * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(lcg[62:31] % range);
  endfunction

  typedef struct {
    int unsigned lane;
    bit [127:0] data;
    bit last;
    bit ce;
    bit [31:0] ce_data;
    bit [3:0] keep;
    bit [15:0] user;
  } beat_t;

  beat_t lane0_beats[$];
  beat_t lane1_beats[$];
  beat_t ce_beats[$];

  function automatic void queue_plan(cal_ref_model model, cal_ref_plan plan);
    int unsigned order[$];
    int unsigned lane_of[$];
    int unsigned last_on[2];
    longint unsigned occasion_keys[$];
    longint unsigned keys[$];
    beat_t beat;
    int unsigned fill;
    int unsigned chunk;
    int unsigned pick;

    foreach (plan.jobs[i]) order.insert(draw(order.size() + 1), i);
    foreach (order[i]) lane_of.push_back(draw(model.num_lanes));
    last_on[0] = order.size();
    last_on[1] = order.size();
    foreach (order[i]) last_on[lane_of[i]] = i;
    foreach (order[i]) begin
      beat = '{default: '0};
      beat.lane = lane_of[i];
      beat.data = job_data(model, plan.jobs[order[i]], new_id(model, lane_of[i]));
      beat.last = last_on[lane_of[i]] == i;
      if (lane_of[i] == 0) lane0_beats.push_back(beat);
      else lane1_beats.push_back(beat);
    end

    if (plan.cces.size() == 0) return;
    foreach (plan.cces[i])
      if (!((plan.cces[i] >> 8) inside {occasion_keys}))
        occasion_keys.insert(draw(occasion_keys.size() + 1), plan.cces[i] >> 8);
    foreach (occasion_keys[o]) begin
      keys.delete();
      foreach (plan.cces[i])
        if ((plan.cces[i] >> 8) == occasion_keys[o])
          keys.insert(draw(keys.size() + 1), plan.cces[i]);
      while (keys.size() != 0) begin
        chunk = 1 + draw(4);
        beat = '{default: '0};
        beat.ce = 1;
        beat.user = ce_user(plan, occasion_keys[o] << 8);
        fill = 0;
        while (fill < chunk && keys.size() != 0) begin
          beat.ce_data[8*fill+:8] = keys.pop_front();
          fill++;
        end
        beat.keep = 4'((1 << fill) - 1);
        ce_beats.push_back(beat);
      end
    end
    beat = '{default: '0};
    beat.ce = 1;
    beat.last = 1;
    beat.user = ce_user(plan, 0);
    ce_beats.push_back(beat);
  endfunction

  function automatic void send_beats(cal_ref_model model, int unsigned count);
    beat_t beat;
    int unsigned stream;
    for (int unsigned i = 0; i < count; i++) begin
      if (lane0_beats.size() + lane1_beats.size() + ce_beats.size() == 0) return;
      do stream = draw(3);
      while ((stream == 0 && lane0_beats.size() == 0) || (stream == 1 && lane1_beats.size() == 0) ||
             (stream == 2 && ce_beats.size() == 0));
      now++;
      if (stream == 2) begin
        beat = ce_beats.pop_front();
        model.ce(now, beat.ce_data, beat.keep, beat.user, beat.last);
      end else begin
        beat = (stream == 0) ? lane0_beats.pop_front() : lane1_beats.pop_front();
        model.job(now, stream, beat.data, beat.last);
      end
    end
  endfunction

  function automatic void random_cell(cal_ref_model model, int unsigned cell_index,
                                      int unsigned cand_limit, int unsigned cce_limit);
    int unsigned period;
    int unsigned prio_order[$];
    bit [13:0] symbol_choice[4] = '{14'h0001, 14'h0004, 14'h0010, 14'h0080};
    cell_settings(model, cell_index, 1 + draw(65535), draw(1024), 1 + draw(1000),
                  1001 + draw(60000), cand_limit, cce_limit);
    write(model, cell_addr(cell_index, OffHashA0 + 4), 1 + draw(1000));
    write(model, cell_addr(cell_index, OffHashA0 + 8), 1 + draw(1000));
    write(model, cell_addr(cell_index, OffDelays), {16'(draw(4)), 4'd0, 4'(draw(3)), 4'(draw(3)),
                                                    4'(draw(3))});
    write(model, cell_addr(cell_index, OffSkipDurations), {8'd0, 8'(draw(4)), 8'(draw(4)),
                                                           8'(1 + draw(3))});
    coreset_row(model, cell_index, 0, 1 + draw(64), 1, draw(65536));
    coreset_row(model, cell_index, 1, 8 + draw(249), 2, draw(65536));
    for (int k = 0; k < NumSets; k++) prio_order.insert(draw(prio_order.size() + 1), k);
    for (int k = 0; k < NumSets; k++) begin
      if (draw(3) == 0) begin
        write(model, cell_addr(cell_index, OffSetRows + 'h10 * k), 0);
        continue;
      end
      period = 1 + draw(4);
      set_row(model, cell_index, k,
              set_word0(symbol_choice[draw(4)] | ((draw(2) == 0) ? symbol_choice[draw(4)] : 14'h0),
                        prio_order[k], draw(2), draw(4) == 0, draw(2), 2'(1 + draw(3))),
              period, draw(period), 1 + draw(period), 20 + draw(8),
              (draw(2) == 0) ? 0 : 20 + draw(8),
              m_word(draw(5), draw(5), draw(5), draw(4), draw(3)));
    end
  endfunction

  function automatic void test_random_streams();
    cal_ref_model model = flagship();
    cal_ref_plan plan;
    int unsigned plans = 0;
    longint unsigned jobs = 0;
    int unsigned cell_index;
    int unsigned slot[MaxCells];
    int unsigned frame[MaxCells];
    lcg = 64'd1;

    // cell 0 schedules cell 1 without drops, cell 2 schedules cell 3 under tight limits
    for (int c = 0; c < 4; c++) begin
      random_cell(model, c, c < 2 ? 1000 : 16, c < 2 ? 2048 : 40);
      slot[c] = 0;
      frame[c] = 0;
    end
    write(model, cell_addr(1, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd0, 1'b0, 3'd1, 4'd0});
    write(model, cell_addr(3, OffScheduling), {19'd0, 1'b1, 1'b0, 3'd2, 1'b0, 3'd3, 4'd0});
    write(model, AddrCellActive, 32'h0F);
    for (int c = 0; c < 4; c++) begin
      write(model, cell_addr(c, OffCommit), 1);
      check_value(read(model, cell_addr(c, OffCellStatus)), 1, $sformatf("random cell %0d", c));
      plan = tick(model, c, 0, 0);
      if (plan != null) begin
        plans++;
        jobs += plan.jobs.size();
        queue_plan(model, plan);
      end
    end

    for (int i = 0; i < 600; i++) begin
      cell_index = draw(4);
      slot[cell_index]++;
      if (slot[cell_index] == 10) begin
        slot[cell_index] = 0;
        frame[cell_index]++;
      end
      plan = tick(model, cell_index, frame[cell_index], slot[cell_index]);
      if (plan != null) begin
        plans++;
        jobs += plan.jobs.size();
        queue_plan(model, plan);
      end
      if (draw(4) == 0 && issued.size() != 0)
        result(model, issued[draw(issued.size())], draw(4), draw(2), 3'(draw(8)));
      if (draw(8) == 0) write(model, AddrCellActive, draw(16));
      send_beats(model, draw(60));
    end
    send_beats(model, 1 << 30);
    model.drain_check();
    check_value(model.errors, 0, "random stream mismatches");
    check(plans > 100 && jobs > 1000, $sformatf("random run of %0d plans, %0d jobs", plans, jobs));
    check_value(model.jobs_checked, jobs, "every job checked");
    check(model.stat_drop_plans != 0 && model.stat_scheduled_drop_plans != 0 &&
          model.stat_rollback_plans != 0, "drops on own and scheduled carriers seen");
    check_value(model.counters[2][CntDroppedSets] + model.counters[3][CntDroppedSets] != 0, 1,
                "drops counted for cells 2 and 3");
    $display("random streams: %0d plans, %0d with drops, %0d on a scheduled carrier, %0d %s",
             model.stat_plans, model.stat_drop_plans, model.stat_scheduled_drop_plans,
             model.stat_rollback_plans, "rolled back");
    $display("random streams: %0d plans, %0d jobs, %0d CE requests, %0d switches, %0d skips",
             plans, jobs, model.ce_checked,
             model.counters[0][CntSwitches] + model.counters[2][CntSwitches],
             model.counters[0][CntSkips] + model.counters[2][CntSkips]);
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    now = 0;
    for (int l = 0; l < MaxLanes; l++) next_index[l] = 0;

    test_registers();
    test_validation();
    test_swap_rules();
    test_hash();
    test_wrap();
    test_identical_sets();
    test_limits();
    test_common_overflow();
    test_switch_delay();
    test_switch_and_fallback();
    test_skip();
    test_cross_carrier();
    test_limits_per_cell();
    test_hidden_drop();
    test_reduced_consecutive();
    test_overflow_with_carrier();
    test_zero_limits_scheduled();
    test_generation_order();
    test_lateness();
    test_feedback_commit();
    test_calendar();
    test_results();
    test_scoreboard();
    test_interleave();
    test_reset_and_unknowns();
    test_random_streams();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
  end
endmodule
