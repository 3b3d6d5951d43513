// Fixed-point loss and early-stop sweep of the reference model, one code per run
`timescale 1ns / 1ps

module tb_polar_sweep;
  import cal_polar_pkg::*;
  import cal_polar_ref_pkg::*;

  // Settings of the test plan
  localparam real StepDb = 0.25;
  localparam real StartDb = -6.0;
  localparam real StopDb = 6.0;
  localparam int MaxFrames = 20000;
  localparam int MaxErrors = 100;
  localparam real LowBler = 0.002;
  localparam int NoiseJobs = 2000;
  localparam real MaxLimitCostDb = 0.1;
  // Candidate limits are every multiple of LimitStep up to the largest that the field holds
  localparam int LimitStep = 16;
  localparam int NumLimits = 127;
  localparam int CheckedJobs = 200;
  localparam int CheckedLimitStride = 8;
  localparam int MaxPoints = 49;

  int code_id;
  int a;
  int al_log2;
  int frames_scale;
  int out;

  // Per grid point
  real esn0[MaxPoints];
  int frames[MaxPoints];
  int errors_fixed[MaxPoints];
  int errors_float[MaxPoints];
  int errors_limit[MaxPoints][NumLimits];
  int points;
  int limits[NumLimits];

  // Outcome and work of a limit, from the trace of a decode without one
  function automatic int traced_steps(ref_outcome_t off, int limit, output int end_kind);
    int last;
    last = ref_trace_count - 1;
    for (int k = 0; k < ref_trace_count; k++) begin
      if (off.end_kind == int'(EndCrcStop) && k == last) break;
      if (ref_trace_min_metric[k] > limit) begin
        end_kind = int'(EndMetricStop);
        return ref_trace_steps[k];
      end
    end
    end_kind = off.end_kind;
    if (off.end_kind == int'(EndFound) && off.metric > limit) end_kind = int'(EndMetricStop);
    return ref_last_steps;
  endfunction

  function automatic real bler(int errors, int count);
    if (count == 0) return 1.0;
    if (errors == 0) return 0.5 / count;
    return real'(errors) / count;
  endfunction

  // Es/N0 of BLER 1%, log-BLER linear in dB between the grid points around it
  function automatic real crossing(real values[]);
    for (int i = 1; i < values.size(); i++) begin
      if (values[i-1] >= 0.01 && values[i] < 0.01) begin
        return esn0[i-1] + StepDb * ($log10(0.01) - $log10(values[i-1])) /
            ($log10(values[i]) - $log10(values[i-1]));
      end
    end
    return 99.0;
  endfunction

  initial begin
    ref_code_t code;
    bit [15:0] rnti[8];
    string out_name;
    real point_db;
    real fixed_db;
    real float_db;
    real limit_db[NumLimits];
    real values[];
    int chosen;
    real best_ratio;

    if (!$value$plusargs("CODE=%d", code_id)) code_id = 0;
    if (!$value$plusargs("FRAMES_SCALE=%d", frames_scale)) frames_scale = 1;
    if (!$value$plusargs("OUT=%s", out_name)) out_name = "sweep.txt";
    foreach (limits[l]) limits[l] = LimitStep * (l + 1);
    a = (code_id == 0) ? 40 : 140;
    al_log2 = (code_id == 0) ? 1 : 3;
    code = ref_code(a, al_log2);
    foreach (rnti[r]) rnti[r] = RefSweepRnti;
    out = $fopen(out_name, "w");

    // BLER curves
    points = 0;
    point_db = StartDb;
    while (point_db <= StopDb + 0.001 && points < MaxPoints) begin
      bit [139:0] payload;
      int soft_bits[];
      real llr[];
      int chan[512];
      real chan_real[512];
      ref_outcome_t fixed_out;
      ref_float_outcome_t float_out;
      bit fixed_ok;
      esn0[points] = point_db;
      frames[points] = 0;
      errors_fixed[points] = 0;
      errors_float[points] = 0;
      for (int l = 0; l < NumLimits; l++) errors_limit[points][l] = 0;
      while (frames[points] < MaxFrames / frames_scale &&
             (errors_fixed[points] < MaxErrors || errors_float[points] < MaxErrors)) begin
        ref_sweep_frame(code_id, frames[points], 1'b0, point_db, payload, soft_bits, llr);
        ref_rate_recover(code, soft_bits, chan);
        ref_rate_recover_float(code, llr, chan_real);
        fixed_out = ref_decode(code, chan, rnti, 8'h01, 0);
        float_out = ref_decode_float(code, chan_real, rnti, 8'h01, 0.0);
        fixed_ok  = fixed_out.end_kind == int'(EndFound) && fixed_out.payload == payload;
        if (!fixed_ok) errors_fixed[points]++;
        if (!(float_out.end_kind == int'(EndFound) && float_out.payload == payload))
          errors_float[points]++;
        // The stops are exact, so a limit finds exactly when the winner's metric is within it
        for (int l = 0; l < NumLimits; l++)
        if (!fixed_ok || fixed_out.metric > limits[l]) errors_limit[points][l]++;
        frames[points]++;
      end
      $fdisplay(
          out, "point A %0d AL %0d esn0_db %0.2f frames %0d errors_fixed %0d errors_float %0d", a,
          1 << al_log2, point_db, frames[points], errors_fixed[points], errors_float[points]);
      begin
        string counts;
        counts = "";
        for (int l = 0; l < NumLimits; l++)
        counts = {counts, $sformatf(" %0d", errors_limit[points][l])};
        $fdisplay(out, "point_limits A %0d AL %0d esn0_db %0.2f errors_per_limit%s", a,
                  1 << al_log2, point_db, counts);
      end
      $fflush(out);
      points++;
      if (bler(
              errors_fixed[points-1], frames[points-1]
          ) < LowBler && bler(
              errors_float[points-1], frames[points-1]
          ) < LowBler)
        break;
      point_db += StepDb;
    end

    values = new[points];
    foreach (values[i]) values[i] = bler(errors_fixed[i], frames[i]);
    fixed_db = crossing(values);
    foreach (values[i]) values[i] = bler(errors_float[i], frames[i]);
    float_db = crossing(values);
    for (int l = 0; l < NumLimits; l++) begin
      foreach (values[i]) values[i] = bler(errors_limit[i][l], frames[i]);
      limit_db[l] = crossing(values);
    end

    // Noise-only jobs at the fixed-point BLER 1% Es/N0
    begin
      longint steps_off;
      longint steps_limit[NumLimits];
      int crc_stops_off;
      longint crc_stop_bits_off;
      int found_off;
      int crc_stops_limit[NumLimits];
      int metric_stops_limit[NumLimits];
      int found_limit[NumLimits];
      int exact_errors;
      int checked;
      int predicted_end[NumLimits];
      int predicted_steps[NumLimits];
      bit [139:0] payload;
      int soft_bits[];
      real llr[];
      int chan[512];
      ref_outcome_t off_out;
      ref_outcome_t limit_out;
      int off_steps;
      steps_off = 0;
      crc_stops_off = 0;
      crc_stop_bits_off = 0;
      found_off = 0;
      exact_errors = 0;
      checked = 0;
      for (int l = 0; l < NumLimits; l++) begin
        steps_limit[l] = 0;
        crc_stops_limit[l] = 0;
        metric_stops_limit[l] = 0;
        found_limit[l] = 0;
      end
      for (int job = 0; job < NoiseJobs / frames_scale; job++) begin
        ref_sweep_frame(code_id, job, 1'b1, fixed_db, payload, soft_bits, llr);
        ref_rate_recover(code, soft_bits, chan);
        off_out   = ref_decode(code, chan, rnti, 8'h01, 0);
        off_steps = ref_last_steps;
        steps_off += off_steps;
        if (off_out.end_kind == int'(EndCrcStop)) begin
          crc_stops_off++;
          crc_stop_bits_off += off_out.stop_bit;
        end
        if (off_out.end_kind == int'(EndFound)) found_off++;
        for (int l = 0; l < NumLimits; l++) begin
          predicted_steps[l] = traced_steps(off_out, limits[l], predicted_end[l]);
          steps_limit[l] += predicted_steps[l];
          if (predicted_end[l] == int'(EndCrcStop)) crc_stops_limit[l]++;
          if (predicted_end[l] == int'(EndMetricStop)) metric_stops_limit[l]++;
          if (predicted_end[l] == int'(EndFound)) found_limit[l]++;
        end

        // A real decode with the limit on a subset checks the trace and the exact-stop rule
        if (job < CheckedJobs) begin
          for (int l = 0; l < NumLimits; l += CheckedLimitStride) begin
            limit_out = ref_decode(code, chan, rnti, 8'h01, limits[l]);
            checked++;
            if (limit_out.end_kind != predicted_end[l] || ref_last_steps != predicted_steps[l])
              exact_errors++;
          end
        end
      end

      // Largest saving within the allowed cost
      chosen = -1;
      best_ratio = 2.0;
      for (int l = 0; l < NumLimits; l++) begin
        real ratio;
        ratio = real'(steps_limit[l]) / real'(steps_off);
        $fdisplay(
            out,
            "limit A %0d AL %0d limit %0d esn0_1pct_db %0.3f cost_db %0.3f noise_steps_ratio %0.4f crc_stops %0d metric_stops %0d found %0d",
            a, 1 << al_log2, limits[l], limit_db[l], limit_db[l] - fixed_db, ratio,
            crc_stops_limit[l], metric_stops_limit[l], found_limit[l]);
        if (fixed_db < 90.0 && limit_db[l] < 90.0 && limit_db[l] - fixed_db <= MaxLimitCostDb &&
            ratio < best_ratio) begin
          chosen = l;
          best_ratio = ratio;
        end
      end
      $fdisplay(
          out,
          "result A %0d AL %0d float_1pct_db %0.3f fixed_1pct_db %0.3f loss_db %0.3f target_loss_db 0.25 %s",
          a, 1 << al_log2, float_db, fixed_db, fixed_db - float_db,
          (fixed_db - float_db <= 0.25 && fixed_db < 90.0 && float_db < 90.0) ? "met" : "MISSED");
      $fdisplay(
          out,
          "noise A %0d AL %0d esn0_db %0.3f jobs %0d found %0d crc_stops %0d mean_crc_stop_bit %0.1f of K %0d steps_off %0d checked_limit_decodes %0d mismatches %0d",
          a, 1 << al_log2, fixed_db, NoiseJobs / frames_scale, found_off, crc_stops_off,
          (crc_stops_off > 0) ? real'(crc_stop_bits_off) / crc_stops_off : 0.0, code.k, steps_off,
          checked, exact_errors);
      if (chosen >= 0) begin
        $fdisplay(
            out,
            "chosen A %0d AL %0d limit %0d esn0_db %0.3f cost_db %0.3f steps_ratio %0.4f target_ratio 0.60 %s",
            a, 1 << al_log2, limits[chosen], fixed_db, limit_db[chosen] - fixed_db, best_ratio,
            (best_ratio <= 0.60) ? "met" : "MISSED");
      end else begin
        $fdisplay(
            out,
            "chosen A %0d AL %0d limit none esn0_db %0.3f cost_db none steps_ratio none target_ratio 0.60 MISSED",
            a, 1 << al_log2, fixed_db);
      end
      if (exact_errors != 0)
        $error("%0d noise-only decodes broke the exact-stop rule", exact_errors);
    end
    $fclose(out);
    $display("sweep of A %0d AL %0d written to %s", a, 1 << al_log2, out_name);
    $finish;
  end

endmodule
