// Jobs, packets and stimulus helpers of the polar decoder testbench
`timescale 1ns / 1ps
`include "cal_polar_typedef.svh"

package cal_polar_tb_pkg;
  import cal_polar_pkg::*;

  // Configuration of the decoder under test and its records. The bench modules import these
  // names one by one, so that they win over the shipped ones of cal_polar_pkg.
`ifdef CAL_POLAR_CFG_L4
  localparam cal_polar_cfg_t Cfg = cal_polar_l4_pkg::Cfg;
  typedef cal_polar_l4_pkg::req_t req_t;
  typedef cal_polar_l4_pkg::rsp_t rsp_t;
`else
  localparam cal_polar_cfg_t Cfg = PolarCfg;
  typedef cal_polar_pkg::req_t req_t;
  typedef cal_polar_pkg::rsp_t rsp_t;
`endif
  localparam int unsigned NumPaths = Cfg.ListSize;
  localparam int unsigned MaxSizes = Cfg.Sizes;
  localparam int unsigned NumRntis = Cfg.Rntis;
  localparam int unsigned MetricW = Cfg.MetricBits;
  localparam int unsigned LimitW = Cfg.LimitBits;
  localparam int unsigned SizeIdxW = `CAL_POLAR_INDEX_W(Cfg.Sizes);
  localparam int unsigned RntiIdxW = `CAL_POLAR_INDEX_W(Cfg.Rntis);
  localparam int ChanMax = (1 << (Cfg.ChanBits - 1)) - 1;
  localparam int MetricMax = (1 << Cfg.MetricBits) - 1;

  // BUILD as the specification lays it out
  localparam bit [31:0] BuildValue = {
    4'(Cfg.IntBits), 4'(Cfg.ChanBits), 4'(Cfg.Rntis), 4'(Cfg.Sizes), 8'(Cfg.PePerPath),
    8'(Cfg.ListSize)
  };

  typedef cal_polar_ref_pkg::ref_job_model#(Cfg, req_t, rsp_t) job_model_t;

  // Counter order of the register map, from JOBS up
  localparam int unsigned EvJobs = 0;
  localparam int unsigned EvDecodes = 1;
  localparam int unsigned EvFound = 2;
  localparam int unsigned EvCrcStops = 3;
  localparam int unsigned EvMetricStops = 4;
  localparam int unsigned EvSizesSkipped = 5;
  localparam int unsigned EvReqErrors = 6;
  localparam int unsigned EvLlrErrors = 7;
  localparam int unsigned EvIdDiscards = 8;

  typedef longint unsigned counts_t[NumCounters];

  typedef enum int {
    PacketGood,
    PacketShort,
    PacketLong,
    PacketKeepMid,
    PacketKeepLast
  } packet_kind_e;

  typedef enum int {
    LlrClean,
    LlrNoisy,
    LlrNoise
  } llr_kind_e;

  // Sub-block interleaver pattern, TS 38.212 Table 5.4.1.1-1
  localparam int SubBlockPattern[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  // One job as the testbench sends it. A job may carry only a packet (id discards) or only a
  // request whose packet is sent elsewhere.
  class tb_job;
    string label;
    req_t req;
    bit has_request = 1'b1;
    bit has_packet = 1'b1;
    bit [JobIdW-1:0] packet_id;
    packet_kind_e packet_kind = PacketGood;
    int llrs[];
    int sent_size = -1;
    int unsigned sent_rnti;
    bit [MaxA-1:0] sent_payload;
    bit [63:0] beat_data[$];
    bit [7:0] beat_keep[$];
    rsp_t expected;
    counts_t events;
    longint unsigned response_cycle;
    longint unsigned core_cycles;
  endclass

  function automatic int unsigned llrs_of(int unsigned al_log2);
    return LlrsPerE << al_log2;
  endfunction

  function automatic int unsigned beats_of(int unsigned al_log2);
    return (llrs_of(al_log2) + LlrsPerBeat - 1) / LlrsPerBeat;
  endfunction

  function automatic bit request_error(req_t req);
    if (req.al_log2 > MaxLogAl) return 1'b1;
    if (req.num_sizes == 0 || req.num_sizes > MaxSizes) return 1'b1;
    for (int i = 0; i < int'(req.num_sizes); i++) begin
      if (req.size_a[i] < MinA || req.size_a[i] > MaxA) return 1'b1;
      if (req.rnti_mask[i] == '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Circular-buffer position to code bit, J(m) of the specification
  function automatic int unsigned sub_block(int unsigned m, int unsigned n);
    int unsigned width = n / SubBlocks;
    return SubBlockPattern[m/width] * width + m % width;
  endfunction

  // Beats of a packet from its soft bits, with one of the packet faults. Bytes past E are random
  // and their keep bits are low.
  function automatic void build_beats(tb_job job, int unsigned al_log2);
    int unsigned e = llrs_of(al_log2 > MaxLogAl ? 0 : al_log2);
    int unsigned beats = beats_of(al_log2 > MaxLogAl ? 0 : al_log2);
    job.beat_data.delete();
    job.beat_keep.delete();
    for (int unsigned t = 0; t < beats; t++) begin
      bit [63:0] data;
      bit [ 7:0] keep;
      for (int unsigned b = 0; b < LlrsPerBeat; b++) begin
        int unsigned k = t * LlrsPerBeat + b;
        if (k < e && k < job.llrs.size()) begin
          data[8*b+:8] = 8'(job.llrs[k]);
          keep[b] = 1'b1;
        end else begin
          data[8*b+:8] = 8'($urandom);
          keep[b] = 1'b0;
        end
      end
      job.beat_data.push_back(data);
      job.beat_keep.push_back(keep);
    end
    case (job.packet_kind)
      PacketShort: begin
        void'(job.beat_data.pop_back());
        void'(job.beat_keep.pop_back());
        if ($urandom % 2 && job.beat_data.size() > 2) begin
          void'(job.beat_data.pop_back());
          void'(job.beat_keep.pop_back());
        end
        job.beat_keep[job.beat_keep.size()-1] = 8'hFF;
      end
      PacketLong: begin
        job.beat_keep[job.beat_keep.size()-1] = 8'hFF;
        job.beat_data.push_back({$urandom, $urandom});
        job.beat_keep.push_back(e % 8 == 0 ? 8'hFF : 8'h0F);
      end
      PacketKeepMid: begin
        int unsigned t = $urandom % (beats - 1);
        bit [7:0] keep;
        do keep = 8'($urandom); while (keep == 8'hFF);
        job.beat_keep[t] = keep;
      end
      PacketKeepLast: begin
        bit [7:0] keep;
        if (e % 8 != 0) keep = 8'hFF;
        else do keep = 8'($urandom); while (keep == 8'hFF);
        job.beat_keep[beats-1] = keep;
      end
      default: ;
    endcase
  endfunction

  // Standard normal draw
  function automatic real gauss();
    real u1 = (real'($urandom % 1000000) + 0.5) / 1000000.0;
    real u2 = real'($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int quantize(real value);
    int level = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    if (level > 127) level = 127;
    if (level < -127) level = -127;
    return level;
  endfunction

  // Soft bits from transmitted bits: amplitude per bit and Gaussian noise of the given deviation,
  // both in LLR steps. An amplitude of 0 gives noise alone.
  function automatic void soft_from_bits(ref int llrs[], input bit bits[], input real amplitude,
                                         input real deviation);
    foreach (llrs[k]) begin
      real value = (k < bits.size() && bits[k]) ? -amplitude : amplitude;
      if (deviation > 0.0) value += deviation * gauss();
      llrs[k] = quantize(value);
    end
  endfunction

  function automatic string rsp_text(rsp_t rsp);
    return $sformatf(
        "id 0x%04h status %0d size %0d rnti %0d A %0d metric %0d skipped %b decoded %b payload 0x%035h",
        rsp.job_id,
        rsp.status,
        rsp.size_index,
        rsp.rnti_index,
        rsp.a,
        rsp.metric,
        rsp.sizes_skipped,
        rsp.sizes_decoded,
        rsp.payload
    );
  endfunction

endpackage
