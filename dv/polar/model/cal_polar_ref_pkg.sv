// Ready: ref_code, ref_rate_recover, ref_decode, ref_encode (all checked on the 589 clean codewords), ref_decode_float, ref_channel, ref_job, ref_sweep_frame, ref_path_metric
// Reference model of the polar decoder, written from the interface specification
`include "cal_polar_typedef.svh"

package cal_polar_ref_pkg;

  import cal_polar_pkg::*;

  localparam int RefMaxN = 512;
  localparam real RefShortenedFloat = 1.0e9;

  // The model holds up to eight paths, four sizes and eight RNTIs, so it takes a configuration
  // within those. The clamps and the list size come from the configuration, shipped by default.
  localparam int RefMaxPaths = 8;
  localparam int RefMaxSizes = 4;
  localparam int RefMaxRntis = 8;

  function automatic void ref_check_cfg(cal_polar_cfg_t cfg);
    if (cfg.ListSize < 1 || cfg.ListSize > RefMaxPaths || cfg.Sizes < 1 ||
        cfg.Sizes > RefMaxSizes || cfg.Rntis < 1 || cfg.Rntis > RefMaxRntis ||
        cfg.PePerPath < 1 || cfg.ChanBits < 2 || cfg.IntBits < 2 || cfg.MetricBits < 1 ||
        cfg.MetricBits > 30)
      $fatal(1, "reference model: configuration %p is outside what the model holds", cfg);
  endfunction

  function automatic int ref_chan_max(cal_polar_cfg_t cfg);
    return (1 << (cfg.ChanBits - 1)) - 1;
  endfunction

  function automatic int ref_int_max(cal_polar_cfg_t cfg);
    return (1 << (cfg.IntBits - 1)) - 1;
  endfunction

  function automatic int ref_metric_max(cal_polar_cfg_t cfg);
    return (1 << cfg.MetricBits) - 1;
  endfunction

  typedef struct {
    bit valid;
    int n_log;
    int n;
    int e;
    int k;
    int a;
    int mode;
    bit frozen[512];
    int info_index[164];
    bit role_crc[164];
    int role_index[164];
    bit [23:0] crc_start;
  } ref_code_t;

  typedef struct {
    int end_kind;
    int stop_bit;
    int rnti_index;
    int metric;
    bit [139:0] payload;
  } ref_outcome_t;

  // Float outcome, and the work of one decode in tree steps
  typedef struct {
    int end_kind;
    int stop_bit;
    int rnti_index;
    real metric;
    bit [139:0] payload;
    int steps;
  } ref_float_outcome_t;

  // Counter increments of one job
  typedef struct {
    int jobs;
    int decodes;
    int found;
    int crc_stops;
    int metric_stops;
    int sizes_skipped;
    int req_errors;
    int llr_errors;
  } ref_events_t;

  // Work of the last ref_decode or ref_decode_float call, in tree steps, and after each decision
  // step the lowest metric of the list and the steps so far. A metric limit L stops a decode
  // after the first decision step whose lowest metric is above L, so one decode without a limit
  // tells the work of every limit.
  int ref_last_steps;
  int ref_trace_count;
  real ref_trace_min_metric[164];
  int ref_trace_steps[164];

  // Standard tables
  function automatic int ref_reliability(int index);
    return int'(cal_polar_tables_pkg::Reliability[index]);
  endfunction

  function automatic int ref_interleaver(int index);
    return int'(cal_polar_tables_pkg::InterleaverPattern[index]);
  endfunction

  function automatic int ref_sub_block(int index);
    return int'(cal_polar_tables_pkg::SubBlockPattern[index]);
  endfunction

  // CRC24C, computed here from the generator polynomial
  localparam bit [24:0] RefCrcPoly = 25'h1B2B117;

  function automatic bit [23:0] ref_crc_col(int t);
    bit [23:0] rem;
    bit [23:0] col;
    bit carry;
    rem = RefCrcPoly[23:0];
    for (int step = 0; step < t; step++) begin
      carry = rem[23];
      rem   = rem << 1;
      if (carry) rem = rem ^ RefCrcPoly[23:0];
    end
    for (int c = 0; c < 24; c++) col[c] = rem[23-c];
    return col;
  endfunction

  function automatic bit [23:0] ref_crc_start(int a);
    bit [23:0] start;
    start = '0;
    for (int t = a; t < a + 24; t++) start ^= ref_crc_col(t);
    return start;
  endfunction

  // CRC bits p_0..p_23 of a payload, before the RNTI
  function automatic bit [23:0] ref_crc_bits(bit [139:0] payload, int a);
    bit [23:0] syndrome;
    syndrome = ref_crc_start(a);
    for (int j = 0; j < a; j++) if (payload[j]) syndrome ^= ref_crc_col(a - 1 - j);
    return syndrome;
  endfunction

  function automatic int ref_ceil_log2(int value);
    int result;
    result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Sub-block interleaver J(m)
  function automatic int ref_sub_block_index(int m, int n);
    return ref_sub_block((32 * m) / n) * (n / 32) + (m % (n / 32));
  endfunction

  // Code parameters
  function automatic ref_code_t ref_code(int a, int al_log2);
    ref_code_t code;
    int m;
    int n1;
    int n2;
    int n_log;
    int threshold;
    int found;
    int skip;
    int order[164];
    int index;
    code.a = a;
    code.k = a + 24;
    code.e = 108 << al_log2;
    code.valid = (code.k <= code.e);

    m = ref_ceil_log2(code.e);
    if (8 * code.e <= 9 * (1 << (m - 1)) && 16 * code.k < 9 * code.e) n1 = m - 1;
    else n1 = m;
    n2 = ref_ceil_log2(8 * code.k);
    n_log = n1;
    if (n2 < n_log) n_log = n2;
    if (9 < n_log) n_log = 9;
    if (n_log < 5) n_log = 5;
    code.n_log = n_log;
    code.n = 1 << n_log;

    if (code.e >= code.n) code.mode = int'(ModeRepetition);
    else if (16 * code.k <= 7 * code.e) code.mode = int'(ModePuncturing);
    else code.mode = int'(ModeShortening);

    // Pre-frozen set
    foreach (code.frozen[i]) code.frozen[i] = 1'b0;
    if (code.mode == int'(ModePuncturing)) begin
      for (int mm = 0; mm < code.n - code.e; mm++)
      code.frozen[ref_sub_block_index(mm, code.n)] = 1'b1;
      if (4 * code.e >= 3 * code.n) threshold = (3 * code.n - 2 * code.e + 3) / 4;
      else threshold = (9 * code.n - 4 * code.e + 15) / 16;
      for (int i = 0; i < threshold; i++) code.frozen[i] = 1'b1;
    end else if (code.mode == int'(ModeShortening)) begin
      for (int mm = code.e; mm < code.n; mm++) code.frozen[ref_sub_block_index(mm, code.n)] = 1'b1;
    end

    // Information set from the most reliable end; everything else frozen
    for (int i = 0; i < 164; i++) begin
      code.info_index[i] = 0;
      code.role_crc[i]   = 1'b0;
      code.role_index[i] = 0;
    end
    begin
      bit info[512];
      foreach (info[i]) info[i] = 1'b0;
      found = 0;
      for (int q = RefMaxN - 1; q >= 0 && found < code.k; q--) begin
        index = ref_reliability(q);
        if (index < code.n && !code.frozen[index]) begin
          info[index] = 1'b1;
          found++;
        end
      end
      for (int i = 0; i < RefMaxN; i++) code.frozen[i] = (i < code.n) ? !info[i] : 1'b1;
      found = 0;
      for (int i = 0; i < code.n; i++) begin
        if (info[i] && found < 164) begin
          code.info_index[found] = i;
          found++;
        end
      end
    end

    // Roles through the distributed-CRC interleaver
    skip  = 164 - code.k;
    found = 0;
    for (int t = 0; t < 164; t++) begin
      index = ref_interleaver(t);
      if (index >= skip && found < code.k) begin
        order[found] = index - skip;
        found++;
      end
    end
    for (int kk = 0; kk < code.k && kk < 164; kk++) begin
      code.role_crc[kk]   = (order[kk] >= code.a);
      code.role_index[kk] = code.role_crc[kk] ? order[kk] - code.a : order[kk];
    end

    code.crc_start = ref_crc_start(a);
    return code;
  endfunction

  // Circular-buffer position of soft bit k
  function automatic int ref_buffer_position(ref_code_t code, int k);
    if (code.mode == int'(ModeRepetition)) return k % code.n;
    if (code.mode == int'(ModePuncturing)) return k + code.n - code.e;
    return k;
  endfunction

  // Rate recovery
  function automatic void ref_rate_recover(input ref_code_t code, input int soft_bits[],
                                           output int chan[512],
                                           input cal_polar_cfg_t cfg = PolarCfg);
    int sum[512];
    bit covered[512];
    int d;
    int chan_max;
    chan_max = ref_chan_max(cfg);
    foreach (sum[i]) begin
      sum[i] = 0;
      covered[i] = 1'b0;
    end
    for (int k = 0; k < code.e && k < soft_bits.size(); k++) begin
      d = ref_sub_block_index(ref_buffer_position(code, k), code.n);
      sum[d] += soft_bits[k];
      covered[d] = 1'b1;
    end
    foreach (chan[i]) begin
      if (i >= code.n) chan[i] = 0;
      else if (!covered[i]) chan[i] = (code.mode == int'(ModeShortening)) ? chan_max : 0;
      else if (sum[i] > chan_max) chan[i] = chan_max;
      else if (sum[i] < -chan_max) chan[i] = -chan_max;
      else chan[i] = sum[i];
    end
  endfunction

  function automatic void ref_rate_recover_float(input ref_code_t code, input real soft_bits[],
                                                 output real chan[512]);
    bit covered[512];
    int d;
    foreach (chan[i]) begin
      chan[i] = 0.0;
      covered[i] = 1'b0;
    end
    for (int k = 0; k < code.e && k < soft_bits.size(); k++) begin
      d = ref_sub_block_index(ref_buffer_position(code, k), code.n);
      chan[d] += soft_bits[k];
      covered[d] = 1'b1;
    end
    if (code.mode == int'(ModeShortening))
      for (int i = 0; i < code.n; i++) if (!covered[i]) chan[i] = RefShortenedFloat;
  endfunction

  // Successive-cancellation list decoder. One body serves both models: with fixed set, every
  // value is an integer and the clamps of the specification apply; without, nothing saturates.
  function automatic real ref_sat(real value, bit fixed, int int_max);
    if (!fixed) return value;
    if (value > int_max) return int_max;
    if (value < -int_max) return -int_max;
    return value;
  endfunction

  function automatic real ref_metric_add(real metric, real amount, bit fixed, int metric_max);
    real sum;
    sum = metric + amount;
    if (fixed && sum > metric_max) sum = metric_max;
    return sum;
  endfunction

  function automatic real ref_abs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic ref_float_outcome_t ref_decode_core(
      input ref_code_t code, input real chan[512], input bit [15:0] rnti[8], input bit [7:0] mask,
      input int limit, input bit fixed, input bit forced = 1'b0,
      input bit forced_bits[164] = '{default: 1'b0}, input cal_polar_cfg_t cfg = PolarCfg);
    ref_float_outcome_t outcome;
    int n_log;
    int n;
    int list_size;
    int int_max;
    int metric_max;
    bit [7:0] rnti_bits;
    // Path storage, addressed through slot_store
    real alpha[8][512];
    bit ret_left[8][512];
    bit ret_right[8][512];
    real metric[8];
    bit pass[8];
    bit [7:0] rmask[8];
    bit [23:0] syndrome[8];
    bit [139:0] payload[8];
    int slot_store[8];
    int live;
    // Tree walk
    bit zero[1024];
    int phase[10];
    int s;
    int j;
    int h;
    int info_count;
    bit done;
    bit stopped;
    // Decision step
    real cand_metric[16];
    int cand_order[16];
    int kept;
    int kept_c[8];
    int child_count[8];
    bit store_free[8];
    int new_store[8];
    int parent;
    int bit_value;
    int tmp;
    real lambda;
    real a_val;
    real b_val;
    real penalty;
    int best;

    ref_check_cfg(cfg);
    list_size = cfg.ListSize;
    int_max = ref_int_max(cfg);
    metric_max = ref_metric_max(cfg);
    rnti_bits = 8'((1 << cfg.Rntis) - 1);
    mask &= rnti_bits;
    n_log = code.n_log;
    n = code.n;
    outcome.end_kind = int'(EndCrcStop);
    outcome.stop_bit = 0;
    outcome.rnti_index = 0;
    outcome.metric = 0.0;
    outcome.payload = '0;
    outcome.steps = 0;

    // Zero nodes as a heap: node (s, j) at 2^(9 - s) + j
    for (int leaf = 0; leaf < RefMaxN; leaf++) zero[RefMaxN+leaf] = code.frozen[leaf];
    for (int node = RefMaxN - 1; node >= 1; node--) zero[node] = zero[2*node] & zero[2*node+1];
    zero[0] = 1'b0;

    live = 1;
    for (int p = 0; p < 8; p++) begin
      slot_store[p] = p;
      metric[p] = 0.0;
      pass[p] = 1'b1;
      rmask[p] = mask;
      syndrome[p] = code.crc_start;
      payload[p] = '0;
    end

    s = n_log;
    j = 0;
    phase[s] = 0;
    info_count = 0;
    ref_trace_count = 0;
    done = 1'b0;
    stopped = 1'b0;
    while (!done) begin
      h = (s > 0) ? (1 << (s - 1)) : 0;
      if (phase[s] == 0 && zero[(1<<(9-s))+j]) begin
        // Zero node: penalty and zero bits
        for (int p = 0; p < live; p++) begin
          penalty = 0.0;
          for (int i = 0; i < (1 << s); i++) begin
            a_val = (s == n_log) ? chan[i] : alpha[slot_store[p]][(1<<s)+i];
            if (a_val < 0.0) penalty -= a_val;
          end
          metric[p] = ref_metric_add(metric[p], penalty, fixed, metric_max);
          for (int i = 0; i < (1 << s); i++) begin
            if (j % 2 == 0) ret_left[slot_store[p]][(1<<s)+i] = 1'b0;
            else ret_right[slot_store[p]][(1<<s)+i] = 1'b0;
          end
        end
        outcome.steps += ((1 << s) + cfg.PePerPath - 1) / cfg.PePerPath;
        phase[s] = 3;
      end else if (phase[s] == 0 && s == 0) begin
        // Information leaf: extend every path with 0 and 1
        for (int p = 0; p < live; p++) begin
          lambda = alpha[slot_store[p]][1];
          for (int b = 0; b < 2; b++) begin
            cand_metric[2*p+b] = metric[p];
            if (b != ((lambda < 0.0) ? 1 : 0))
              cand_metric[2*p+b] = ref_metric_add(metric[p], ref_abs(lambda), fixed, metric_max);
          end
        end
        for (int c = 0; c < 2 * live; c++) cand_order[c] = c;
        for (int x = 1; x < 2 * live; x++) begin
          for (int y = x; y > 0; y--) begin
            if (cand_metric[cand_order[y]] < cand_metric[cand_order[y-1]] ||
                (cand_metric[cand_order[y]] == cand_metric[cand_order[y-1]] &&
                 cand_order[y] < cand_order[y-1])) begin
              tmp = cand_order[y];
              cand_order[y] = cand_order[y-1];
              cand_order[y-1] = tmp;
            end
          end
        end
        kept = (2 * live < list_size) ? 2 * live : list_size;
        // Kept candidates in order of c give the new slots
        for (int x = 0; x < kept; x++) kept_c[x] = cand_order[x];

        // A single path held to known bits, for checks of the list's bookkeeping
        if (forced) begin
          kept = 1;
          kept_c[0] = int'(forced_bits[info_count]);
        end
        for (int x = 1; x < kept; x++) begin
          for (int y = x; y > 0 && kept_c[y] < kept_c[y-1]; y--) begin
            tmp = kept_c[y];
            kept_c[y] = kept_c[y-1];
            kept_c[y-1] = tmp;
          end
        end

        // Storage: the first child of a parent takes the parent's store, a second child a copy
        for (int p = 0; p < 8; p++) begin
          child_count[p] = 0;
          store_free[p]  = 1'b1;
        end
        for (int x = 0; x < kept; x++) child_count[kept_c[x]/2]++;
        for (int p = 0; p < live; p++) if (child_count[p] > 0) store_free[slot_store[p]] = 1'b0;
        begin
          bit taken[8];
          real new_metric[8];
          bit new_pass[8];
          bit [7:0] new_rmask[8];
          bit [23:0] new_syndrome[8];
          bit [139:0] new_payload[8];
          int free_store;
          foreach (taken[p]) taken[p] = 1'b0;
          for (int x = 0; x < kept; x++) begin
            parent = kept_c[x] / 2;
            bit_value = kept_c[x] % 2;
            if (!taken[parent]) begin
              new_store[x]  = slot_store[parent];
              taken[parent] = 1'b1;
            end else begin
              free_store = -1;
              for (int st = 0; st < 8 && free_store < 0; st++) begin
                if (store_free[st]) begin
                  bit used;
                  used = 1'b0;
                  for (int y = 0; y < x; y++) if (new_store[y] == st) used = 1'b1;
                  if (!used) free_store = st;
                end
              end
              new_store[x] = free_store;
              for (int i = 1; i < n; i++) begin
                alpha[free_store][i] = alpha[slot_store[parent]][i];
                ret_left[free_store][i] = ret_left[slot_store[parent]][i];
                ret_right[free_store][i] = ret_right[slot_store[parent]][i];
              end
            end
            new_metric[x] = cand_metric[kept_c[x]];
            new_pass[x] = pass[parent];
            new_rmask[x] = rmask[parent];
            new_syndrome[x] = syndrome[parent];
            new_payload[x] = payload[parent];

            // Role of the leaf
            if (!code.role_crc[info_count]) begin
              new_payload[x][code.role_index[info_count]] = bit_value[0];
              if (bit_value == 1)
                new_syndrome[x] ^= ref_crc_col(code.a - 1 - code.role_index[info_count]);
            end else if (code.role_index[info_count] < 8) begin
              if (bit_value[0] != new_syndrome[x][code.role_index[info_count]]) new_pass[x] = 1'b0;
            end else begin
              bit v;
              v = bit_value[0] ^ new_syndrome[x][code.role_index[info_count]];
              for (int r = 0; r < cfg.Rntis; r++) begin
                if (rnti[r][23-code.role_index[info_count]] != v) new_rmask[x][r] = 1'b0;
              end
              if (new_rmask[x] == 8'h00) new_pass[x] = 1'b0;
            end
          end
          // Stores of paths that were dropped stay available for later copies
          begin
            int spare;
            bit used_store[8];
            foreach (used_store[st]) used_store[st] = 1'b0;
            for (int x = 0; x < kept; x++) used_store[new_store[x]] = 1'b1;
            spare = kept;
            for (int st = 0; st < 8; st++)
            if (!used_store[st]) begin
              slot_store[spare] = st;
              spare++;
            end
          end
          for (int x = 0; x < kept; x++) begin
            slot_store[x] = new_store[x];
            metric[x] = new_metric[x];
            pass[x] = new_pass[x];
            rmask[x] = new_rmask[x];
            syndrome[x] = new_syndrome[x];
            payload[x] = new_payload[x];
            if (j % 2 == 0) ret_left[new_store[x]][1] = kept_c[x][0];
            else ret_right[new_store[x]][1] = kept_c[x][0];
          end
        end
        live = kept;
        outcome.steps += 3;
        ref_trace_min_metric[info_count] = metric[0];
        for (int p = 1; p < live; p++)
        if (metric[p] < ref_trace_min_metric[info_count])
          ref_trace_min_metric[info_count] = metric[p];
        ref_trace_steps[info_count] = outcome.steps;
        ref_trace_count = info_count + 1;

        // Early stops
        begin
          bit any_pass;
          bit all_above;
          any_pass  = 1'b0;
          all_above = 1'b1;
          for (int p = 0; p < live; p++) begin
            if (pass[p]) any_pass = 1'b1;
            if (metric[p] <= limit) all_above = 1'b0;
          end
          if (!any_pass) begin
            outcome.end_kind = int'(EndCrcStop);
            outcome.stop_bit = info_count;
            stopped = 1'b1;
          end else if (limit != 0 && all_above) begin
            outcome.end_kind = int'(EndMetricStop);
            outcome.stop_bit = info_count;
            stopped = 1'b1;
          end
        end
        info_count++;
        phase[s] = 3;
        if (stopped) done = 1'b1;
      end else if (phase[s] == 0) begin
        // Left input
        for (int p = 0; p < live; p++) begin
          for (int i = 0; i < h; i++) begin
            if (s == n_log) begin
              a_val = chan[i];
              b_val = chan[i+h];
            end else begin
              a_val = alpha[slot_store[p]][(1<<s)+i];
              b_val = alpha[slot_store[p]][(1<<s)+i+h];
            end
            lambda = (ref_abs(a_val) < ref_abs(b_val)) ? ref_abs(a_val) : ref_abs(b_val);
            if ((a_val < 0.0) != (b_val < 0.0)) lambda = -lambda;
            alpha[slot_store[p]][h+i] = lambda;
          end
        end
        outcome.steps += (h + cfg.PePerPath - 1) / cfg.PePerPath;
        phase[s] = 1;
        s = s - 1;
        j = 2 * j;
        phase[s] = 0;
      end else if (phase[s] == 1) begin
        // Right input
        for (int p = 0; p < live; p++) begin
          for (int i = 0; i < h; i++) begin
            if (s == n_log) begin
              a_val = chan[i];
              b_val = chan[i+h];
            end else begin
              a_val = alpha[slot_store[p]][(1<<s)+i];
              b_val = alpha[slot_store[p]][(1<<s)+i+h];
            end
            if (ret_left[slot_store[p]][h+i]) lambda = ref_sat(b_val - a_val, fixed, int_max);
            else lambda = ref_sat(b_val + a_val, fixed, int_max);
            alpha[slot_store[p]][h+i] = lambda;
          end
        end
        outcome.steps += (h + cfg.PePerPath - 1) / cfg.PePerPath;
        phase[s] = 2;
        s = s - 1;
        j = 2 * j + 1;
        phase[s] = 0;
      end else if (phase[s] == 2) begin
        // Partial sums
        if (s < n_log) begin
          for (int p = 0; p < live; p++) begin
            for (int i = 0; i < h; i++) begin
              bit left_bit;
              bit right_bit;
              left_bit  = ret_left[slot_store[p]][h+i];
              right_bit = ret_right[slot_store[p]][h+i];
              if (j % 2 == 0) begin
                ret_left[slot_store[p]][(1<<s)+i]   = left_bit ^ right_bit;
                ret_left[slot_store[p]][(1<<s)+i+h] = right_bit;
              end else begin
                ret_right[slot_store[p]][(1<<s)+i]   = left_bit ^ right_bit;
                ret_right[slot_store[p]][(1<<s)+i+h] = right_bit;
              end
            end
          end
        end
        phase[s] = 3;
      end

      // Return to the parent
      if (!done && phase[s] == 3) begin
        if (s == n_log) done = 1'b1;
        else begin
          s = s + 1;
          j = j / 2;
        end
      end
    end
    ref_last_steps = outcome.steps;
    if (stopped) return outcome;

    // Winner
    best = -1;
    for (int p = 0; p < live; p++) if (pass[p] && (best < 0 || metric[p] < metric[best])) best = p;
    outcome.stop_bit = code.k;
    if (best < 0) begin
      outcome.end_kind = int'(EndCrcStop);
      return outcome;
    end
    if (limit != 0 && metric[best] > limit) begin
      outcome.end_kind = int'(EndMetricStop);
      return outcome;
    end
    outcome.end_kind = int'(EndFound);
    outcome.metric   = metric[best];
    outcome.payload  = payload[best];
    for (int a_bit = code.a; a_bit < 140; a_bit++) outcome.payload[a_bit] = 1'b0;
    outcome.rnti_index = 0;
    for (int r = cfg.Rntis - 1; r >= 0; r--) if (rmask[best][r]) outcome.rnti_index = r;
    return outcome;
  endfunction

  function automatic ref_outcome_t ref_decode(input ref_code_t code, input int chan[512],
                                              input bit [15:0] rnti[8], input bit [7:0] mask,
                                              input int limit,
                                              input cal_polar_cfg_t cfg = PolarCfg);
    ref_outcome_t outcome;
    ref_float_outcome_t core;
    real chan_real[512];
    foreach (chan_real[i]) chan_real[i] = chan[i];
    core = ref_decode_core(code, chan_real, rnti, mask, limit, 1'b1, 1'b0, '{default: 1'b0}, cfg);
    outcome.end_kind = core.end_kind;
    outcome.stop_bit = core.stop_bit;
    outcome.rnti_index = core.rnti_index;
    outcome.metric = int'(core.metric);
    outcome.payload = core.payload;
    return outcome;
  endfunction

  // Floating point, no saturation anywhere. The limit is only compared with the winner's real
  // metric at the end, which gives the same outcome because the stops are exact.
  function automatic ref_float_outcome_t ref_decode_float(
      input ref_code_t code, input real chan[512], input bit [15:0] rnti[8], input bit [7:0] mask,
      input real limit, input cal_polar_cfg_t cfg = PolarCfg);
    ref_float_outcome_t core;
    core = ref_decode_core(code, chan, rnti, mask, 0, 1'b0, 1'b0, '{default: 1'b0}, cfg);
    if (limit > 0.0 && core.end_kind == int'(EndFound) && core.metric > limit) begin
      core.end_kind = int'(EndMetricStop);
      core.rnti_index = 0;
      core.metric = 0.0;
      core.payload = '0;
    end
    return core;
  endfunction

  // Metric of the one path that decides the bits of a given DCI, walked alone. A list winner with
  // that DCI must carry exactly this metric, whatever happened to the other paths.
  function automatic int ref_path_metric(input ref_code_t code, input int chan[512],
                                         input bit [139:0] payload, input bit [15:0] rnti_value,
                                         input cal_polar_cfg_t cfg = PolarCfg);
    ref_float_outcome_t core;
    real chan_real[512];
    bit [15:0] rnti[8];
    bit [23:0] crc;
    bit forced_bits[164];
    crc = ref_crc_bits(payload, code.a);
    for (int c = 8; c < 24; c++) crc[c] ^= rnti_value[23-c];
    foreach (forced_bits[kk]) forced_bits[kk] = 1'b0;
    for (int kk = 0; kk < code.k; kk++)
    forced_bits[kk] = code.role_crc[kk] ? crc[code.role_index[kk]] : payload[code.role_index[kk]];
    foreach (chan_real[i]) chan_real[i] = chan[i];
    foreach (rnti[r]) rnti[r] = rnti_value;
    core = ref_decode_core(code, chan_real, rnti, 8'h01, 0, 1'b1, 1'b1, forced_bits, cfg);
    return int'(core.metric);
  endfunction

  // Transmit chain
  function automatic void ref_encode(input bit [139:0] payload, input int a, input int al_log2,
                                     input bit [15:0] rnti, output bit coded[]);
    ref_code_t code;
    bit [23:0] crc;
    bit u[512];
    bit y[512];
    int source;
    code = ref_code(a, al_log2);
    crc  = ref_crc_bits(payload, a);
    for (int c = 8; c < 24; c++) crc[c] ^= rnti[23-c];
    coded = new[code.e];
    foreach (u[i]) u[i] = 1'b0;
    for (int kk = 0; kk < code.k; kk++) begin
      if (code.role_crc[kk]) u[code.info_index[kk]] = crc[code.role_index[kk]];
      else u[code.info_index[kk]] = payload[code.role_index[kk]];
    end

    // x = u G_N in place
    for (int half = 1; half < code.n; half = half * 2)
    for (int i = 0; i < code.n; i++) if ((i & half) == 0) u[i] = u[i] ^ u[i+half];

    for (int mm = 0; mm < code.n; mm++) y[mm] = u[ref_sub_block_index(mm, code.n)];
    for (int k = 0; k < code.e; k++) begin
      source   = ref_buffer_position(code, k);
      coded[k] = y[source];
    end
  endfunction

  // Channel: a 64-bit generator of our own, so every simulator draws the same frames
  function automatic longint unsigned ref_rand64(inout longint unsigned state);
    longint unsigned z;
    state = state + 64'h9E3779B97F4A7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic real ref_uniform(inout longint unsigned state);
    longint unsigned value;
    value = ref_rand64(state) >> 11;
    return (real'(value) + 0.5) / 9007199254740992.0;
  endfunction

  // Box-Muller, one draw per call
  function automatic real ref_gauss(inout longint unsigned state);
    real u1;
    real u2;
    u1 = ref_uniform(state);
    u2 = ref_uniform(state);
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // LLR quantizer
  function automatic int ref_quantize(real llr, real gain);
    real scaled;
    int  q;
    scaled = gain * llr;
    if (scaled > 127.0) return 127;
    if (scaled < -127.0) return -127;
    q = (scaled < 0.0) ? -int'($floor(-scaled + 0.5)) : int'($floor(scaled + 0.5));
    return q;
  endfunction

  // QPSK over AWGN, one bit per real dimension with amplitude +-1, Es/N0 = 1 / sigma^2.
  // amplitude 0 gives a noise-only job at the same noise level.
  function automatic void ref_channel(input bit coded[], input real esn0_db, input real amplitude,
                                      input real gain, inout longint unsigned state,
                                      output int soft_bits[], output real llr[]);
    real sigma2;
    real r;
    sigma2 = 1.0 / (10.0 ** (esn0_db / 10.0));
    soft_bits = new[coded.size()];
    llr = new[coded.size()];
    foreach (coded[k]) begin
      r = (coded[k] ? -amplitude : amplitude) + $sqrt(sigma2) * ref_gauss(state);
      llr[k] = 2.0 * r / sigma2;
      soft_bits[k] = ref_quantize(llr[k], gain);
    end
  endfunction

  // Random payload of A bits
  function automatic bit [139:0] ref_random_payload(int a, inout longint unsigned state);
    bit [191:0] bits;
    bit [139:0] payload;
    bits[63:0] = ref_rand64(state);
    bits[127:64] = ref_rand64(state);
    bits[191:128] = ref_rand64(state);
    payload = bits[139:0];
    for (int j = a; j < 140; j++) payload[j] = 1'b0;
    return payload;
  endfunction

  // Clean soft bits of a codeword
  function automatic void ref_clean_soft(input bit coded[], input int level,
                                         output int soft_bits[]);
    soft_bits = new[coded.size()];
    foreach (coded[k]) soft_bits[k] = coded[k] ? -level : level;
  endfunction

  // Frames of the fixed-point loss and early-stop sweep. Code 0 is A = 40 at AL 2 and code 1 is
  // A = 140 at AL 8, both with RNTI 16'h4A3C as RNTI 0 and mask 8'h01. A frame depends on the
  // code, its index and whether it is noise-only, so any bench can rebuild it.
  localparam real RefSweepGain = 4.0;
  localparam bit [15:0] RefSweepRnti = 16'h4A3C;

  function automatic void ref_sweep_frame(input int code_id, input int frame, input bit noise_only,
                                          input real esn0_db, output bit [139:0] payload,
                                          output int soft_bits[], output real llr[]);
    longint unsigned state;
    bit coded[];
    int a;
    int al_log2;
    a = (code_id == 0) ? 40 : 140;
    al_log2 = (code_id == 0) ? 1 : 3;
    state = (longint'(code_id) << 40) | (longint'(noise_only) << 32) | longint'(frame);
    payload = ref_random_payload(a, state);
    ref_encode(payload, a, al_log2, RefSweepRnti, coded);
    ref_channel(coded, esn0_db, noise_only ? 0.0 : 1.0, RefSweepGain, state, soft_bits, llr);
  endfunction

  // One job: request checks, search over the sizes, response and counter increments, on the
  // records and sizes of one configuration
  class ref_job_model #(
      parameter cal_polar_cfg_t Cfg = PolarCfg,
      parameter type req_t = cal_polar_pkg::req_t,
      parameter type rsp_t = cal_polar_pkg::rsp_t
  );
    localparam int SizeIdxBits = `CAL_POLAR_INDEX_W(Cfg.Sizes);
    localparam int RntiIdxBits = `CAL_POLAR_INDEX_W(Cfg.Rntis);
    localparam int MetricBits = Cfg.MetricBits;

    static function bit request_error(req_t req);
      if (req.al_log2 > MaxLogAl) return 1'b1;
      if (req.num_sizes == 0 || req.num_sizes > Cfg.Sizes) return 1'b1;
      for (int i = 0; i < Cfg.Sizes; i++) begin
        if (i < req.num_sizes) begin
          if (req.size_a[i] < MinA || req.size_a[i] > MaxA) return 1'b1;
          if (req.rnti_mask[i] == '0) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    static function void run(input req_t req, input int soft_bits[], input bit packet_ok,
                             output rsp_t rsp, output ref_events_t ev);
      ref_code_t code;
      ref_outcome_t outcome;
      int chan[512];
      bit [15:0] rnti[8];
      bit [7:0] mask;
      rsp = '0;
      rsp.job_id = req.job_id;
      ev = '{default: 0};
      ev.jobs = 1;
      if (request_error(req)) begin
        rsp.status = StatusReqError;
        ev.req_errors = 1;
        return;
      end
      if (!packet_ok) begin
        rsp.status = StatusLlrError;
        ev.llr_errors = 1;
        return;
      end
      foreach (rnti[r]) rnti[r] = '0;
      for (int r = 0; r < Cfg.Rntis; r++) rnti[r] = req.rnti[r];
      rsp.status = StatusNotFound;
      for (int i = 0; i < Cfg.Sizes; i++) begin
        if (i >= int'(req.num_sizes)) break;
        code = ref_code(int'(req.size_a[i]), int'(req.al_log2));
        if (!code.valid) begin
          rsp.sizes_skipped[i] = 1'b1;
          ev.sizes_skipped++;
          continue;
        end
        rsp.sizes_decoded[i] = 1'b1;
        ev.decodes++;
        ref_rate_recover(code, soft_bits, chan, Cfg);
        mask = 8'(req.rnti_mask[i]);
        outcome = ref_decode(code, chan, rnti, mask, int'(req.metric_limit), Cfg);
        if (outcome.end_kind == int'(EndFound)) begin
          rsp.status = StatusFound;
          rsp.size_index = SizeIdxBits'(i);
          rsp.rnti_index = RntiIdxBits'(outcome.rnti_index);
          rsp.a = req.size_a[i];
          rsp.payload = outcome.payload;
          rsp.metric = MetricBits'(outcome.metric);
          ev.found = 1;
          return;
        end
        if (outcome.end_kind == int'(EndCrcStop)) ev.crc_stops++;
        else ev.metric_stops++;
      end
    endfunction
  endclass

  // The same on the records of the shipped build
  function automatic bit ref_request_error(cal_polar_pkg::req_t req);
    return ref_job_model#()::request_error(req);
  endfunction

  function automatic void ref_job(input cal_polar_pkg::req_t req, input int soft_bits[],
                                  input bit packet_ok, output cal_polar_pkg::rsp_t rsp,
                                  output ref_events_t ev);
    ref_job_model#()::run(req, soft_bits, packet_ok, rsp, ev);
  endfunction

endpackage
