// Random-stimulus run of the admission and rollback properties
`timescale 1ns / 1ps

module tb_formal;
  import cal_pkg::*;

  localparam int unsigned PendingDepth = 16;
  localparam int unsigned Cces = 16;

  int unsigned cycles = 20000;
  // A plan finishes well within this many cycles unless something hangs
  int unsigned watchdog = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [1:0][CandLimitW-1:0] cand_limit;
  logic [1:0][CceCntW-1:0] cce_limit;
  logic [NumCoresets-1:0][NCceW-1:0] coreset_n_cce;
  set_row_t [NumSets-1:0] set_rows;
  logic [NumSets-1:0][1:0][DciW-1:0] carrier_sizes;
  logic plan_go;
  logic [NumSets-1:0] plan_sets;
  logic [NumSets-1:0] plan_sets1;
  logic row_go;
  logic desc_go;
  logic cand_go;
  logic cand_done;
  logic [LevelW-1:0] cand_level;
  logic [CceW-1:0] cand_start;
  logic [MaxVariants-1:0] cand_vids;
  logic pend_go;
  logic free_go;

  always #1 clk = !clk;

  cal_formal_harness #(
      .AllItems(1'b1)
  ) u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .cand_limit    (cand_limit),
      .cce_limit     (cce_limit),
      .coreset_n_cce (coreset_n_cce),
      .set_rows      (set_rows),
      .carrier_sizes (carrier_sizes),
      .plan_go       (plan_go),
      .plan_sets     (plan_sets),
      .plan_sets1    (plan_sets1),
      .row_go        (row_go),
      .desc_go       (desc_go),
      .cand_go       (cand_go),
      .cand_done     (cand_done),
      .cand_level    (cand_level),
      .cand_start    (cand_start),
      .cand_vids     (cand_vids),
      .pend_go       (pend_go),
      .free_go       (free_go),
      .watch_occasion('0),
      .watch_level   ('0),
      .watch_start   ('0),
      .watch_vid     ('0),
      .watch_cce     ('0)
  );

  // Percent chance
  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // A valid table: unique priorities, at most two first symbols, small DCI sizes so ids repeat
  task automatic draw_config();
    int unsigned order[NumSets];
    for (int unsigned set = 0; set < NumSets; set++) begin
      order[set] = set;
    end
    order.shuffle();
    for (int unsigned index = 0; index < 2; index++) begin
      cand_limit[index] = CandLimitW'($urandom_range(PendingDepth - 8));
      if (chance(10)) begin
        cce_limit[index] = CceCntW'($urandom_range(4095));
      end else if (chance(10)) begin
        cce_limit[index] = CceCntW'($urandom_range(3));
      end else begin
        cce_limit[index] = CceCntW'($urandom_range(48, 4));
      end
    end
    for (int unsigned coreset = 0; coreset < NumCoresets; coreset++) begin
      coreset_n_cce[coreset] = NCceW'($urandom_range(Cces, 1));
    end
    for (int unsigned set = 0; set < NumSets; set++) begin
      set_row_t row;
      row = '0;
      row.enable = chance(70);
      row.common = chance(25);
      row.coreset = CoresetW'($urandom_range(NumCoresets - 1));
      row.prio = SetW'(order[set]);
      row.scrambling_class = chance(50);
      row.group_mask = 2'b11;
      row.symbols = 14'(1) << $urandom_range(3);
      if (chance(40)) begin
        row.symbols |= 14'(1) << $urandom_range(3);
      end
      for (int unsigned level = 0; level < NumLevels; level++) begin
        row.m[level] = MW'($urandom_range(8));
      end
      row.dci_size0 = DciW'($urandom_range(3, 1));
      row.dci_size1 = chance(50) ? '0 : DciW'($urandom_range(3, 1));
      set_rows[set] = row;
      carrier_sizes[set][0] = chance(50) ? row.dci_size0 : DciW'($urandom_range(3, 1));
      carrier_sizes[set][1] = chance(50) ? row.dci_size1 : DciW'($urandom_range(3));
    end
  endtask

  // Neighbour choices for the next cycle; candidates are drawn to fit the held descriptor
  task automatic draw_choices();
    int unsigned n_cce;
    int unsigned size;
    n_cce = 32'(u_harness.desc_hold.n_cce);
    if (n_cce == 0 || n_cce > Cces) begin
      n_cce = 1;
    end
    plan_go = chance(30);
    plan_sets = NumSets'($urandom());
    plan_sets1 = chance(70) ? NumSets'($urandom()) : '0;
    row_go = chance(70);
    desc_go = chance(60);
    cand_go = chance(80);
    cand_done = chance(12);
    cand_level = LevelW'($urandom_range(NumLevels - 1));
    size = 32'(level_size(cand_level));
    while (size > n_cce) begin
      cand_level = cand_level - 1'b1;
      size = 32'(level_size(cand_level));
    end
    cand_start = CceW'($urandom_range(n_cce - size) / size * size);
    cand_vids = chance(70) ? '1 : MaxVariants'($urandom());
    pend_go = chance(60);
    free_go = chance(40);
  endtask

  // Event counts, so a run that never reaches a drop or a rollback fails
  int unsigned plans;
  int unsigned admits;
  int unsigned drops;
  int unsigned rollbacks;
  int unsigned common_overflows;
  int unsigned entries;
  int unsigned carrier1_admits;
  int unsigned carrier1_drops;
  int unsigned after_rollback;
  int unsigned overflow_other_fits;
  int unsigned since_plan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plans <= 0;
      admits <= 0;
      drops <= 0;
      rollbacks <= 0;
      common_overflows <= 0;
      entries <= 0;
      carrier1_admits <= 0;
      carrier1_drops <= 0;
      after_rollback <= 0;
      overflow_other_fits <= 0;
      since_plan <= 0;
    end else begin
      plans <= plans + 32'(u_harness.plan_sum_valid);
      admits <= admits + 32'(u_harness.admit);
      drops <= drops + 32'(u_harness.drop_now);
      rollbacks <= rollbacks + 32'(u_harness.rollback_check && u_harness.rolled[u_harness.cur]);
      carrier1_admits <= carrier1_admits + 32'(u_harness.admit && u_harness.cur);
      carrier1_drops <= carrier1_drops + 32'(u_harness.drop_now && u_harness.cur);
      after_rollback <= after_rollback + 32'(u_harness.carrier_start && u_harness.rolled[0]);
      overflow_other_fits <= overflow_other_fits + 32'(u_harness.plan_sum_valid
          && u_harness.sum_carrier && u_harness.common_over && u_harness.admitted[1] != '0);
      common_overflows <= common_overflows
          + 32'(u_harness.plan_sum_valid && u_harness.plan_sum.common_overflow);
      entries <= entries + 32'(u_harness.entry_valid);
      since_plan <= u_harness.plan_sum_valid || u_harness.quiet ? 0 : since_plan + 1;
      if (since_plan > watchdog) begin
        $fatal(1, "no plan finished in %0d cycles", watchdog);
      end
    end
  end

  initial begin
    if ($value$plusargs("CYCLES=%d", cycles)) begin
      $display("running %0d cycles", cycles);
    end
    draw_config();
    draw_choices();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      // The store swaps tables only between plans
      if (!u_harness.cfg_hold && chance(5)) begin
        draw_config();
      end
      draw_choices();
    end

    @(negedge clk);
    $display("plans %0d, admissions %0d, drops %0d, rollbacks with entries %0d,", plans, admits,
             drops, rollbacks);
    $display("common overflows %0d, entries %0d", common_overflows, entries);
    $display("carrier 1 admissions %0d and drops %0d, carrier starts after a rollback %0d,",
             carrier1_admits, carrier1_drops, after_rollback);
    $display("common overflows with carrier 1 kept %0d", overflow_other_fits);
    if (plans < 20 || admits == 0 || drops == 0 || rollbacks == 0 || common_overflows == 0
        || carrier1_admits == 0 || carrier1_drops == 0 || after_rollback == 0
        || overflow_other_fits == 0) begin
      $error("the run did not reach every case");
      $display("0 passed, 1 failed");
    end else begin
      $display("1 passed, 0 failed");
    end
    $finish;
  end

endmodule
