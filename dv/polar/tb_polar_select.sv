// Unit testbench of the list selection, against a reference of the decision step's ordering rule
`timescale 1ns / 1ps

module tb_polar_select;
  import cal_polar_pkg::*;

  localparam int unsigned NumCand = 2 * NumPaths;
  localparam int unsigned MetricMax = (1 << MetricW) - 1;
  localparam int unsigned Watchdog = 2_000_000;

  logic                             clk;
  logic                             rst_n;

  logic                             in_valid;
  logic [NumPaths-1:0]              in_live;
  logic [NumPaths-1:0][MetricW-1:0] in_metric;
  logic [NumPaths-1:0][   IntW-1:0] in_llr;
  logic                             out_valid;
  logic [NumPaths-1:0]              out_live;
  logic [NumPaths-1:0][  PathW-1:0] out_parent;
  logic [NumPaths-1:0]              out_bit;
  logic [NumPaths-1:0][MetricW-1:0] out_metric;

  cal_polar_select u_dut (
      .clk,
      .rst_n,
      .in_valid,
      .in_live,
      .in_metric,
      .in_llr,
      .out_valid,
      .out_live,
      .out_parent,
      .out_bit,
      .out_metric
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reference of the decision step
  typedef struct {
    int unsigned live;
    int unsigned metric[NumPaths];
    int          llr[NumPaths];
  } step_t;

  typedef struct {
    bit          cut_tie;
    int unsigned count;
    int unsigned parent[NumPaths];
    int unsigned bit_value[NumPaths];
    int unsigned metric[NumPaths];
  } list_t;

  // Candidate c = 2p + b costs |lambda| when b is not the hard decision, clamped. The first
  // min(8, 2 live) by (metric, c) are kept and listed in order of c.
  function automatic list_t reference(step_t step);
    list_t       result;
    int unsigned cost       [NumCand];
    bit          taken      [NumCand];
    int unsigned keep_count;

    for (int c = 0; c < 2 * step.live; c++) begin
      int p, b, hard, magnitude;
      p = c / 2;
      b = c % 2;
      hard = (step.llr[p] < 0) ? 1 : 0;
      magnitude = (step.llr[p] < 0) ? -step.llr[p] : step.llr[p];
      cost[c] = step.metric[p] + ((b != hard) ? magnitude : 0);
      if (cost[c] > MetricMax) cost[c] = MetricMax;
      taken[c] = 1'b0;
    end

    keep_count = (2 * step.live < NumPaths) ? 2 * step.live : NumPaths;
    for (int n = 0; n < keep_count; n++) begin
      int best;
      best = -1;
      for (int c = 0; c < 2 * step.live; c++) begin
        if (!taken[c] && (best < 0 || cost[c] < cost[best])) best = c;
      end
      taken[best] = 1'b1;
    end

    // A tie across the cut: the last kept and the first dropped candidate share a metric
    result.cut_tie = 1'b0;
    for (int c = 0; c < 2 * step.live; c++) begin
      for (int d = 0; d < 2 * step.live; d++) begin
        if (taken[c] && !taken[d] && cost[c] == cost[d]) result.cut_tie = 1'b1;
      end
    end

    result.count = 0;
    for (int c = 0; c < 2 * step.live; c++) begin
      if (taken[c]) begin
        result.parent[result.count] = c / 2;
        result.bit_value[result.count] = c % 2;
        result.metric[result.count] = cost[c];
        result.count++;
      end
    end
    return result;
  endfunction

  // Stimulus of one kind
  string test_name;
  int unsigned passed;
  int unsigned failed;
  int unsigned edges;
  int unsigned ties_seen;
  int unsigned clamps_seen;
  int unsigned cut_ties_seen;
  int unsigned steps_by_live[NumPaths+1];

  function automatic step_t draw_step(string kind);
    step_t step;
    step.live = $urandom_range(1, NumPaths);
    if ($urandom_range(0, 3) == 0) step.live = NumPaths;
    for (int p = 0; p < NumPaths; p++) begin
      case (kind)
        "ties": begin
          step.metric[p] = 100 * $urandom_range(0, 3) + $urandom_range(0, 2);
          step.llr[p] = int'($urandom_range(0, 6)) - 3;
          if ($urandom_range(0, 3) == 0) step.llr[p] = 100 * (int'($urandom_range(0, 2)) - 1);
        end
        "clamp": begin
          step.metric[p] = MetricMax - $urandom_range(0, 200);
          if ($urandom_range(0, 2) == 0) step.metric[p] = MetricMax;
          step.llr[p] = int'($urandom_range(0, 254)) - 127;
        end
        default: begin
          step.metric[p] = $urandom_range(0, MetricMax);
          if ($urandom_range(0, 1) == 0) step.metric[p] = $urandom_range(0, 400);
          step.llr[p] = int'($urandom_range(0, 254)) - 127;
        end
      endcase
    end
    return step;
  endfunction

  // Expected lists, each due at the edge two after its step
  typedef struct {
    list_t       list;
    int unsigned due;
  } expect_t;

  expect_t                             expected    [$];

  // Last value of each output slot, to check that unused slots hold
  logic    [NumPaths-1:0][  PathW-1:0] held_parent;
  logic    [NumPaths-1:0]              held_bit;
  logic    [NumPaths-1:0][MetricW-1:0] held_metric;

  task automatic drive_idle();
    in_valid = 1'b0;
    in_live = 'x;
    in_metric = 'x;
    in_llr = 'x;
  endtask

  // One step in the next cycle. Slots outside the list carry unknown values.
  task automatic drive_step(step_t step, bit now = 1'b0);
    expect_t entry;
    if (!now) @(negedge clk);
    in_valid = 1'b1;
    for (int p = 0; p < NumPaths; p++) begin
      in_live[p] = p < step.live;
      in_metric[p] = (p < step.live) ? MetricW'(step.metric[p]) : 'x;
      in_llr[p] = (p < step.live) ? IntW'(step.llr[p]) : 'x;
    end
    entry.list = reference(step);
    entry.due  = edges + 2;
    expected.push_back(entry);
    for (int s = 1; s < entry.list.count; s++) begin
      if (entry.list.metric[s] == entry.list.metric[s-1]) ties_seen++;
    end
    if (entry.list.cut_tie) cut_ties_seen++;
    steps_by_live[step.live]++;
    for (int s = 0; s < entry.list.count; s++) begin
      if (entry.list.metric[s] == MetricMax) clamps_seen++;
    end
    @(negedge clk);
    drive_idle();
  endtask

  always @(posedge clk) edges <= edges + 1;

  // Checks after each edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (expected.size() > 0 && expected[0].due == edges) begin
        expect_t entry;
        bit      good;
        entry = expected.pop_front();
        good  = out_valid;
        for (int s = 0; s < NumPaths; s++) begin
          if (s < entry.list.count) begin
            good &= out_live[s] === 1'b1;
            good &= out_parent[s] === PathW'(entry.list.parent[s]);
            good &= out_bit[s] === entry.list.bit_value[s][0];
            good &= out_metric[s] === MetricW'(entry.list.metric[s]);
          end else begin
            good &= out_live[s] === 1'b0;
            good &= out_parent[s] === held_parent[s];
            good &= out_bit[s] === held_bit[s];
            good &= out_metric[s] === held_metric[s];
          end
        end
        if (good) begin
          passed++;
        end else begin
          failed++;
          $error("step due at edge %0d: kept %0d, got live %b parents %p bits %b metrics %p",
                 entry.due, entry.list.count, out_live, out_parent, out_bit, out_metric);
          for (int s = 0; s < entry.list.count; s++) begin
            $display("  expected slot %0d: parent %0d bit %0d metric %0d", s, entry.list.parent[s],
                     entry.list.bit_value[s], entry.list.metric[s]);
          end
        end
      end else if (out_valid) begin
        failed++;
        $error("out_valid at edge %0d with no step due", edges);
      end
    end
    held_parent <= out_parent;
    held_bit    <= out_bit;
    held_metric <= out_metric;
  end

  // Reset drops the steps in flight, and a step follows in the first cycle after it
  task automatic pulse_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    repeat (cycles) @(negedge clk);
    if (out_valid !== 1'b0 || out_live !== '0) begin
      failed++;
      $error("outputs not cleared in reset");
    end
    rst_n = 1'b1;
    drive_step(draw_step("random"), 1'b1);
  endtask

  // A step whose kept list is written out by hand as (parent, bit, metric) per slot
  task automatic directed_step(int unsigned live, int metric, int llr, int unsigned count,
                               int unsigned kept[][3]);
    step_t step;
    list_t list;
    step.live = live;
    for (int p = 0; p < NumPaths; p++) begin
      step.metric[p] = metric + 10 * p;
      step.llr[p] = llr;
    end
    if (metric < 0) begin
      for (int p = 0; p < NumPaths; p++) step.metric[p] = MetricMax;
    end
    list = reference(step);
    if (list.count != count) begin
      failed++;
      $error("reference keeps %0d, expected %0d", list.count, count);
    end
    for (int s = 0; s < count; s++) begin
      if (list.parent[s] != kept[s][0] || list.bit_value[s] != kept[s][1]
          || list.metric[s] != kept[s][2]) begin
        failed++;
        $error("reference slot %0d differs from the worked step", s);
      end
    end
    drive_step(step);
    repeat (2) @(negedge clk);
  endtask

  task automatic directed();
    // One path: both children, in bit order, the one against the sign pays |lambda|
    directed_step(1, 0, 5, 2, '{'{0, 0, 0}, '{0, 1, 5}});
    directed_step(1, 0, -5, 2, '{'{0, 0, 5}, '{0, 1, 0}});
    // lambda = 0 favours 0 and both children tie
    directed_step(1, 7, 0, 2, '{'{0, 0, 7}, '{0, 1, 7}});
    // Four paths keep all eight children
    directed_step(4, 0, 20, 8,
                  '{
                      '{0, 0, 0},
                      '{0, 1, 20},
                      '{1, 0, 10},
                      '{1, 1, 30},
                      '{2, 0, 20},
                      '{2, 1, 40},
                      '{3, 0, 30},
                      '{3, 1, 50}
                  });
    // Eight paths, metrics 0, 10, .. 70 and |lambda| 15: the eight lowest are 0 10 15 20 25 30 35 40
    directed_step(8, 0, -15, 8,
                  '{
                      '{0, 0, 15},
                      '{0, 1, 0},
                      '{1, 0, 25},
                      '{1, 1, 10},
                      '{2, 0, 35},
                      '{2, 1, 20},
                      '{3, 1, 30},
                      '{4, 1, 40}
                  });
    // Penalized children tie with the next path's favoured ones, and the lower c wins each tie
    directed_step(8, 0, 10, 8,
                  '{
                      '{0, 0, 0},
                      '{0, 1, 10},
                      '{1, 0, 10},
                      '{1, 1, 20},
                      '{2, 0, 20},
                      '{2, 1, 30},
                      '{3, 0, 30},
                      '{3, 1, 40}
                  });
    // Every metric at the clamp: all sixteen tie, the first eight by c stay
    directed_step(8, -1, -100, 8,
                  '{
                      '{0, 0, 4095},
                      '{0, 1, 4095},
                      '{1, 0, 4095},
                      '{1, 1, 4095},
                      '{2, 0, 4095},
                      '{2, 1, 4095},
                      '{3, 0, 4095},
                      '{3, 1, 4095}
                  });
  endtask

  task automatic run_steps(string kind, int unsigned steps, bit full_rate);
    for (int n = 0; n < steps; n++) begin
      drive_step(draw_step(kind));
      // drive_step used two cycles, one step in three at the most
      if (full_rate) begin
        @(negedge clk);
      end else begin
        repeat ($urandom_range(1, 4)) @(negedge clk);
      end
    end
  endtask

  initial begin
    int unsigned steps;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("STEPS=%d", steps)) steps = 20_000;
    passed = 0;
    failed = 0;
    edges = 0;
    ties_seen = 0;
    clamps_seen = 0;
    cut_ties_seen = 0;
    foreach (steps_by_live[n]) steps_by_live[n] = 0;
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": begin
        run_steps("random", steps / 2, 1'b1);
        run_steps("random", steps / 2, 1'b0);
        for (int n = 1; n <= NumPaths; n++) begin
          if (steps_by_live[n] < steps / 100) begin
            failed++;
            $error("only %0d steps with %0d live paths", steps_by_live[n], n);
          end
        end
      end
      "ties": begin
        run_steps("ties", steps, 1'b1);
        if (ties_seen < steps / 4 || cut_ties_seen < steps / 10) begin
          failed++;
          $error("only %0d equal metrics among kept candidates, %0d across the cut", ties_seen,
                 cut_ties_seen);
        end
      end
      "clamp": begin
        run_steps("clamp", steps, 1'b0);
        if (clamps_seen < steps / 4) begin
          failed++;
          $error("only %0d clamped metrics among kept candidates", clamps_seen);
        end
      end
      // Hand-worked steps, each also checked against the reference
      "directed": begin
        directed();
      end
      // Reset with a step in either stage, then a step in the first cycle after reset
      "reset": begin
        for (int n = 0; n < steps / 10; n++) begin
          run_steps("random", 3, 1'b1);
          fork
            drive_step(draw_step("ties"));
            begin
              repeat ($urandom_range(1, 3)) @(posedge clk);
              pulse_reset($urandom_range(1, 3));
            end
          join
          @(negedge clk);
        end
      end
      default: begin
        failed++;
        $error("unknown test %s", test_name);
      end
    endcase

    repeat (4) @(negedge clk);
    if (expected.size() != 0) begin
      failed++;
      $error("%0d steps never answered", expected.size());
    end
    if (passed == 0) failed++;
    $display("polar_select %s: %0d ties, %0d across the cut, %0d clamped metrics", test_name,
             ties_seen, cut_ties_seen, clamps_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "polar_select %s failed", test_name);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", Watchdog);
  end

endmodule
