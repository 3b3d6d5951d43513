// Closed plans of the job emitter, their completion, reports and context frees
//
// Streams keep plan order, so the n-th unmatched last beat of a stream belongs to the n-th held
// plan that uses the stream. A plan completes on its own last beats, even ahead of an older plan,
// and is stamped in the cycle after the handshake. Reports go out one a cycle, oldest first, and
// the oldest plan leaves and frees its context once it has reported.
module cal_emit_close #(
    parameter int unsigned NumStreams = 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [  cal_pkg::StampW-1:0] now,
    input  logic                         close,
    input  logic [    cal_pkg::TagW-1:0] close_tag,
    input  logic [       NumStreams-1:0] close_need,
    input  logic [       NumStreams-1:0] stream_last,
    output logic                         close_room,
    output logic                         plans_waiting,
    output logic                         report_valid,
    output logic [    cal_pkg::TagW-1:0] report_tag,
    output logic [cal_pkg::PlanSeqW-1:0] report_seq,
    output logic [  cal_pkg::StampW-1:0] report_finish,
    output logic                         free_valid,
    output logic [    cal_pkg::TagW-1:0] free_tag,
    output logic                         idle
);

  import cal_pkg::*;

  localparam int unsigned SeenW = $clog2(NumContexts + 1);

  typedef struct packed {
    logic [TagW-1:0]       tag;
    logic [PlanSeqW-1:0]   seq;
    logic [NumStreams-1:0] need;
    logic                  complete;
    logic                  reported;
    logic [StampW-1:0]     finish;
  } closed_t;

  closed_t [NumContexts-1:0]                            closed;
  closed_t [NumContexts-1:0]                            closed_next;
  logic    [      SeenW-1:0]                            closed_count;
  logic    [   PlanSeqW-1:0]                            close_seq;
  logic    [ NumStreams-1:0][     SeenW-1:0]            last_seen;
  logic    [NumContexts-1:0][NumStreams-1:0][SeenW-1:0] ahead;
  logic    [NumContexts-1:0]                            held_plan;
  logic    [NumContexts-1:0]                            plan_met;
  logic    [NumContexts-1:0]                            newly_complete;
  logic    [NumContexts-1:0]                            report_pick;
  logic                                                 head_leave;

  assign close_room = (closed_count != SeenW'(NumContexts));
  assign plans_waiting = (closed_count != '0);

  always_comb begin
    for (int i = 0; i < NumContexts; i++) begin
      held_plan[i] = (SeenW'(i) < closed_count);
      for (int stream = 0; stream < NumStreams; stream++) begin
        ahead[i][stream] = '0;
        for (int j = 0; j < i; j++) begin
          ahead[i][stream] = ahead[i][stream] + SeenW'(closed[j].need[stream]);
        end
      end
    end
  end

  for (genvar i = 0; i < NumContexts; i++) begin : g_closed
    logic [NumStreams-1:0] met;

    for (genvar stream = 0; stream < NumStreams; stream++) begin : g_met
      assign met[stream] = !closed[i].need[stream] || (last_seen[stream] > ahead[i][stream]);
    end

    assign plan_met[i] = &met;
    assign newly_complete[i] = held_plan[i] && !closed[i].complete && plan_met[i];
  end

  always_comb begin
    report_pick = '0;
    for (int i = NumContexts - 1; i >= 0; i--) begin
      if (held_plan[i] && closed[i].complete && !closed[i].reported) begin
        report_pick = '0;
        report_pick[i] = 1'b1;
      end
    end
  end

  assign head_leave = closed[0].reported;

  always_comb begin
    closed_next = closed;
    for (int i = 0; i < NumContexts; i++) begin
      if (newly_complete[i]) begin
        closed_next[i].complete = 1'b1;
        closed_next[i].finish   = now;
      end
      if (report_pick[i]) begin
        closed_next[i].reported = 1'b1;
      end
    end
    if (close) begin
      closed_next[closed_count[SeenW-2:0]] = '{
          tag: close_tag,
          seq: close_seq,
          need: close_need,
          complete: 1'b0,
          reported: 1'b0,
          finish: '0
      };
    end
    if (head_leave) begin
      for (int i = 0; i < NumContexts - 1; i++) begin
        closed_next[i] = closed_next[i+1];
      end
      closed_next[NumContexts-1] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed       <= '0;
      closed_count <= '0;
      close_seq    <= '0;
    end else begin
      closed       <= closed_next;
      closed_count <= closed_count + SeenW'(close) - SeenW'(head_leave);
      if (close) begin
        close_seq <= close_seq + 1'b1;
      end
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_seen[stream] <= '0;
      end else begin
        unique case ({
          stream_last[stream], head_leave && closed[0].need[stream]
        })
          2'b10:   last_seen[stream] <= last_seen[stream] + 1'b1;
          2'b01:   last_seen[stream] <= last_seen[stream] - 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Completion reports and context frees
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      free_valid   <= 1'b0;
    end else begin
      report_valid <= |report_pick;
      free_valid   <= head_leave;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumContexts; i++) begin
      if (report_pick[i]) begin
        report_tag    <= closed[i].tag;
        report_seq    <= closed[i].seq;
        report_finish <= closed[i].finish;
      end
    end
    if (head_leave) begin
      free_tag <= closed[0].tag;
    end
  end

  assign idle = !plans_waiting && !report_valid && !free_valid;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One report and one free per closed plan, with at most one plan per context
  int plans_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plans_open <= 0;
    end else begin
      plans_open <= plans_open + int'(close) - int'(free_valid);
    end
  end

  assert property (free_valid |-> plans_open > 0);
  assert property (report_valid |-> plans_open > 0);
  assert property (plans_open <= int'(NumContexts));

  // Last beats never run ahead of the plans that need them
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_seen_check
    assert property (last_seen[stream] <= closed_count);
  end
  assert property (closed_count <= SeenW'(NumContexts));
`endif

endmodule
