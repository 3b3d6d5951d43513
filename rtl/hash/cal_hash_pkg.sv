// Widths and records shared inside the hash engine
package cal_hash_pkg;

  import cal_pkg::*;

  // Y arithmetic
  localparam int unsigned MulW = HashW + 2;
  localparam int unsigned ExpW = SlotW + 1;
  localparam int unsigned MaxSlotsPerFrame = 80;

  // Start arithmetic, signed, holds up to 2 * 256 + 1 and -256
  localparam int unsigned CandW = NCceW + 2;
  localparam int unsigned SpanW = 8;
  localparam int unsigned SpanDiffW = SpanW + 1;

  // Set-up pipeline: one register stage per bit of K in the division by Mmax
  localparam int unsigned SetupSteps = NCceW;

  // Y mod floor(N/L) of every level, below K <= 256. A level keeps only its own low bits.
  localparam int unsigned ModW = NCceW - 1;

  typedef logic [NumLevels-1:0][ModW-1:0] y_mod_t;

  // Remainders of every plan tag and CORESET, and the N they were worked out with
  typedef y_mod_t [NumContexts-1:0][NumCoresets-1:0] y_mod_table_t;
  typedef logic [NumContexts-1:0][NumCoresets-1:0] y_flags_t;
  typedef logic [NumContexts-1:0][NumCoresets-1:0][NCceW-1:0] y_n_cce_t;

  // Descriptor fields carried along the set-up pipeline
  typedef struct packed {
    logic [TagW-1:0]              tag;
    logic [CellW-1:0]             carrier;
    logic [SetW-1:0]              set;
    logic                         common;
    logic [OccW-1:0]              occasion;
    logic [MaxVariants-1:0]       vids;
    logic                         set_last;
    logic [NCceW-1:0]             n_cce;
    logic [NumLevels-1:0]         active;
    logic [NumLevels-1:0][MW-1:0] last_m;
    logic [NumLevels-1:0][MW-1:0] m_max;
  } setup_info_t;

  // Constants of one aggregation level, worked out before the level streams
  typedef struct packed {
    logic [NCceW-1:0]     offset_mod;
    logic [CandW-1:0]     offset_mod_minus_k;
    logic [CandW-1:0]     minus_k;
    logic [NCceW-1:0]     quotient;
    logic [SpanW-1:0]     remainder;
    logic [SpanDiffW-1:0] remainder_minus_span;
    logic [MW-1:0]        last_m;
  } level_const_t;

  // Lowest set bit of a level mask, one-hot
  function automatic logic [NumLevels-1:0] lowest_level(logic [NumLevels-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic logic [LevelW-1:0] level_index(logic [NumLevels-1:0] onehot);
    logic [LevelW-1:0] index;
    index = '0;
    for (int level = 0; level < NumLevels; level++) begin
      if (onehot[level]) begin
        index = LevelW'(level);
      end
    end
    return index;
  endfunction

endpackage
