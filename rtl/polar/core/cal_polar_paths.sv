// Polar decoder path state: pass flag, RNTI mask, syndrome and payload bits of each path
//
// Each decision step rebuilds every live slot from its parent's state and the bit it took. The
// leaf's role is held by the core from two cycles before the update, so we look up its CRC column,
// CRC bit and RNTI bits ahead, and the update itself is a parent mux followed by one step of logic.
module cal_polar_paths #(
    parameter cal_polar_pkg::cal_polar_cfg_t Cfg = cal_polar_pkg::PolarCfg,
    localparam int unsigned NumPaths = Cfg.ListSize,
    localparam int unsigned NumRntis = Cfg.Rntis,
    localparam int unsigned PathW = $clog2(NumPaths),
    localparam int unsigned RntiIdxW = $clog2(NumRntis)
) (
    input logic clk,
    input logic rst_n,

    // Start of a decode: slot 0 takes the start state
    input logic                                                     init,
    input logic [  cal_polar_pkg::AW-1:0]                           a,
    input logic [cal_polar_pkg::CrcW-1:0]                           crc_start,
    input logic [           NumRntis-1:0][cal_polar_pkg::RntiW-1:0] rnti,
    input logic [           NumRntis-1:0]                           rnti_mask,

    // Decision step: new slot j copies slot parent[j] and takes bit[j] in the given role
    input logic                                           update,
    input logic                 [NumPaths-1:0]            upd_live,
    input logic                 [NumPaths-1:0][PathW-1:0] upd_parent,
    input logic                 [NumPaths-1:0]            upd_bit,
    input cal_polar_pkg::role_t                           upd_role,

    // State after the last update, from flops
    output logic [NumPaths-1:0]               pass,
    output logic [NumPaths-1:0][NumRntis-1:0] mask,

    // Winner read-out
    input  logic [              PathW-1:0] winner,
    output logic [cal_polar_pkg::MaxA-1:0] winner_payload,
    output logic [           RntiIdxW-1:0] winner_rnti
);

  import cal_polar_pkg::AW;
  import cal_polar_pkg::CrcW;
  import cal_polar_pkg::MaxA;
  import cal_polar_pkg::MinA;
  import cal_polar_pkg::RntiW;
  import cal_polar_pkg::RoleIdxW;
  import cal_polar_pkg::role_t;

  localparam int unsigned CrcIdxW = $clog2(CrcW);
  localparam int unsigned RntiBitW = $clog2(RntiW);
  localparam int unsigned ScrambledFirst = CrcW - RntiW;

  // Role look-ahead, first stage: column index and CRC bit of the role
  role_t          role_q;
  logic  [AW-1:0] column_index_q;

  always_ff @(posedge clk) begin
    role_q         <= upd_role;
    column_index_q <= a - AW'(1) - upd_role.index;
  end

  // Second stage: the column of a payload bit, the one-hot CRC bit and the RNTI bits it checks.
  // Only payload roles index below A, so other indices read a zero column.
  logic [    CrcW-1:0] column_q;
  logic [    CrcW-1:0] crc_bit_q;
  logic                scrambled_q;
  logic [NumRntis-1:0] rnti_bit_q;
  logic [ CrcIdxW-1:0] crc_index;
  logic [RntiBitW-1:0] rnti_position;

  logic [    CrcW-1:0] column;

  assign crc_index = role_q.index[CrcIdxW-1:0];
  assign rnti_position = RntiBitW'(CrcW - 1) - crc_index[RntiBitW-1:0];

  // The column table as a decoder and one OR per bit, which synthesis keeps shallow
  always_comb begin
    column = '0;
    for (int t = 0; t < MaxA; t++) begin
      column = column | ({CrcW{column_index_q == AW'(t)}} & cal_polar_tables_pkg::CrcColumn[t]);
    end
  end

  always_ff @(posedge clk) begin
    column_q    <= column;
    crc_bit_q   <= CrcW'(1) << crc_index;
    scrambled_q <= crc_index >= CrcIdxW'(ScrambledFirst);
    for (int r = 0; r < NumRntis; r++) begin
      rnti_bit_q[r] <= rnti[r][rnti_position];
    end
  end

  // Payload bit of the role
  logic [MaxA-1:0] payload_bit;

  always_comb begin
    payload_bit = '0;
    if (!role_q.crc) begin
      payload_bit = MaxA'(1) << role_q.index;
    end
  end

  // Path state. Pass flags and masks are control state and reset. Syndromes are loaded at init,
  // and payload bits as they are decided.
  logic [NumPaths-1:0]                             pass_q;
  logic [NumPaths-1:0][NumRntis-1:0]               mask_q;
  logic [NumPaths-1:0][    CrcW-1:0]               syndrome_q;
  logic [NumPaths-1:0][    MaxA-1:0]               payload_q;

  // Outcome of each old slot for either bit, from flops alone, so that the update only has to pick
  // the parent's outcome
  logic [NumPaths-1:0][         1:0]               pass_taken;
  logic [NumPaths-1:0][         1:0][NumRntis-1:0] mask_taken;

  for (genvar i = 0; i < NumPaths; i++) begin : g_outcome
    logic check;

    assign check = |(syndrome_q[i] & crc_bit_q);

    for (genvar b = 0; b < 2; b++) begin : g_bit
      logic                value;
      logic [NumRntis-1:0] mask_kept;

      assign value = (b == 1) ^ check;
      assign mask_kept = mask_q[i] & (value ? rnti_bit_q : ~rnti_bit_q);

      always_comb begin
        pass_taken[i][b] = pass_q[i];
        mask_taken[i][b] = mask_q[i];
        if (role_q.crc && !scrambled_q) begin
          pass_taken[i][b] = pass_q[i] && !value;
        end else if (role_q.crc) begin
          pass_taken[i][b] = pass_q[i] && (mask_kept != '0);
          mask_taken[i][b] = mask_kept;
        end
      end
    end
  end

  for (genvar j = 0; j < NumPaths; j++) begin : g_slot
    logic                pass_next;
    logic [NumRntis-1:0] mask_next;
    logic [    CrcW-1:0] syndrome_next;
    logic [    MaxA-1:0] payload_next;
    logic                load;

    // Parent's state with the new bit
    assign pass_next = pass_taken[upd_parent[j]][upd_bit[j]];
    assign mask_next = mask_taken[upd_parent[j]][upd_bit[j]];
    assign syndrome_next = syndrome_q[upd_parent[j]] ^ (column_q & {CrcW{upd_bit[j] && !role_q.crc}});
    assign payload_next = (payload_q[upd_parent[j]] & ~payload_bit) | (payload_bit & {MaxA{upd_bit[j]}});

    // Slots outside the new list are held
    assign load = update && upd_live[j];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_q[j] <= 1'b0;
        mask_q[j] <= '0;
      end else if (init && j == 0) begin
        pass_q[j] <= 1'b1;
        mask_q[j] <= rnti_mask;
      end else if (load) begin
        pass_q[j] <= pass_next;
        mask_q[j] <= mask_next;
      end
    end

    always_ff @(posedge clk) begin
      if (init && j == 0) begin
        syndrome_q[j] <= crc_start;
      end else if (load) begin
        syndrome_q[j] <= syndrome_next;
        payload_q[j]  <= payload_next;
      end
    end
  end

  assign pass = pass_q;
  assign mask = mask_q;

  // Winner read-out. Bits at and above A may hold a longer payload of an earlier decode.
  logic [    MaxA-1:0] below_a;
  logic [NumRntis-1:0] winner_mask;

  for (genvar k = 0; k < MaxA; k++) begin : g_below
    assign below_a[k] = AW'(k) < a;
  end

  assign winner_mask = mask_q[winner];
  assign winner_payload = payload_q[winner] & below_a;

  always_comb begin
    winner_rnti = '0;
    for (int r = NumRntis - 1; r >= 0; r--) begin
      if (winner_mask[r]) begin
        winner_rnti = RntiIdxW'(r);
      end
    end
  end

`ifndef SYNTHESIS
  // Live slots after init and each update, for the checks below
  logic [NumPaths-1:0] check_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_live <= '0;
    end else if (init) begin
      check_live <= NumPaths'(1);
    end else if (update) begin
      check_live <= upd_live;
    end
  end

  // Parent state of each new slot
  logic [NumPaths-1:0]               check_pass;
  logic [NumPaths-1:0][NumRntis-1:0] check_mask;

  for (genvar j = 0; j < NumPaths; j++) begin : g_parent
    assign check_pass[j] = pass_q[upd_parent[j]];
    assign check_mask[j] = mask_q[upd_parent[j]];
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(init && update));
  assert property (@(posedge clk) disable iff (!rst_n) init |-> rnti_mask != '0);
  assert property (@(posedge clk) disable iff (!rst_n) init |-> a >= AW'(MinA) && a <= AW'(MaxA));

  // The role, A and the RNTIs are held for the two cycles of look-ahead
  role_t [         1:0]            check_role;
  logic  [         1:0][   AW-1:0] check_a;
  logic  [NumRntis-1:0][RntiW-1:0] check_rnti;

  always_ff @(posedge clk) begin
    check_role <= {check_role[0], upd_role};
    check_a    <= {check_a[0], a};
    check_rnti <= rnti;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   update |-> check_role[0] == upd_role && check_role[1] == upd_role);
  assert property (@(posedge clk) disable iff (!rst_n)
                   update |-> check_a[0] == a && check_a[1] == a && check_rnti == rnti);

  // The role indexes a payload or CRC bit
  assert property (@(posedge clk) disable iff (!rst_n)
                   update && !upd_role.crc |-> upd_role.index < RoleIdxW'(a));
  assert property (@(posedge clk) disable iff (!rst_n)
                   update && upd_role.crc |-> upd_role.index < RoleIdxW'(CrcW));

  // The new list is a prefix of slots with live parents
  assert property (@(posedge clk) disable iff (!rst_n)
                   update |-> upd_live[0] && ((upd_live & (upd_live + 1'b1)) == '0));

  for (genvar j = 0; j < NumPaths; j++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     update && upd_live[j] |-> check_live[upd_parent[j]]);

    // A pass flag never comes back, and a mask only loses RNTIs
    assert property (@(posedge clk) disable iff (!rst_n)
                     update && upd_live[j] && !pass_q[upd_parent[j]] |=> !pass_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     update && upd_live[j] |=> (mask_q[j] & ~$past(
        check_mask[j]
    )) == '0);
    assert property (@(posedge clk) disable iff (!rst_n)
                     update && upd_live[j] && role_q.crc && scrambled_q |=> pass_q[j] == (mask_q[j] != '0)
                     || !$past(
        check_pass[j]
    ));
  end
`endif

endmodule
