// Outstanding-id bitmap of one decode lane, its allocator and the id check
//
// The bitmap sits in a 1R1W RAM of 64-bit words. The allocator owns its current word in flops and
// writes it back only when it moves on, while a prefetched next word in flops snoops every RAM
// write. A free-word summary in flops picks the word to prefetch without reading the RAM, in groups
// of 16 words so that each stage of the pick stays short. An id check reads its word, merges the
// write of the cycle it read in and, one cycle later, either clears the bit in the current word's
// flops or writes the word back to the RAM.
module cal_id_pool #(
    parameter  int unsigned IdsPerLane = 8192,
    localparam int unsigned IdW        = $clog2(IdsPerLane)
) (
    input  logic           clk,
    input  logic           rst_n,
    output logic           ready,
    output logic           busy,
    output logic           can_alloc,
    input  logic           alloc,
    output logic [IdW-1:0] alloc_index,
    input  logic           check_valid,
    input  logic [IdW-1:0] check_index,
    output logic [IdW-1:0] check_index_q,
    input  logic           check_reserved,
    output logic           check_outstanding,
    output logic           checking,
    output logic           exhausted
);

  import cal_bits_pkg::*;

  localparam int unsigned WordW = 64;
  localparam int unsigned BitW = $clog2(WordW);
  localparam int unsigned Words = IdsPerLane / WordW;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned GroupWords = 16;
  localparam int unsigned Groups = Words / GroupWords;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned InGroupW = $clog2(GroupWords);

  typedef logic [WordW-1:0] word_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [Words-1:0] summary_t;
  typedef logic [Groups-1:0] groups_t;

  // Start-up clear
  logic                clear_active;
  addr_t               clear_addr;
  logic                clear_last;

  // RAM ports
  logic                read_enable;
  addr_t               read_addr;
  word_t               read_data;
  logic                write_enable;
  addr_t               write_addr;
  word_t               write_data;

  // Previous cycle's write
  logic                last_write_valid;
  addr_t               last_write_addr;
  word_t               last_write_data;

  // Allocation words
  addr_t               cur_addr;
  word_t               cur_word;
  logic                cur_full;
  word_t               cur_word_next;
  logic                cur_load;
  addr_t               cur_addr_next;
  word_t               cur_free;
  word_t               alloc_onehot;
  logic                next_valid;
  addr_t               next_addr;
  word_t               next_word;
  logic                next_hit;
  logic                swap;

  // Prefetch
  summary_t            word_free;
  logic                search_load;
  logic                search_fresh;
  summary_t            search_pool;
  summary_t            search_upper;
  groups_t             pool_any_q;
  groups_t             upper_any_q;
  logic                upper_found_q;
  logic     [Groups-1:0][InGroupW-1:0] pool_low_q;
  logic     [Groups-1:0][InGroupW-1:0] upper_low_q;
  groups_t             pick_groups;
  logic     [GroupW-1:0] pick_group;
  logic     [InGroupW-1:0] pick_low;
  logic                target_found;
  addr_t               target_addr;
  logic                fetch_issue;
  logic                fetch_pending;
  addr_t               fetch_addr;
  word_t               fetch_merged;

  // Id check
  logic                check_read;
  logic                check_pending;
  addr_t               check_addr_q;
  logic     [BitW-1:0] check_bit_q;
  logic                check_on_cur;
  logic                check_on_last;
  logic                check_ram_write;
  word_t               check_free;
  word_t               check_merged;

  assign clear_last = clear_active && (clear_addr == AddrW'(Words - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active <= 1'b1;
      clear_addr   <= '0;
    end else if (clear_active) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_last) begin
        clear_active <= 1'b0;
      end
    end
  end

  // The RAM copy of the current word is stale, so a check on it works on the flops. Both address
  // hits are taken at the read, and the word is zero outside a check.
  assign check_ram_write = check_pending && !check_on_cur;
  assign check_free = (word_t'(1) << check_bit_q) & {WordW{!check_reserved}};
  assign check_merged = !check_pending ? '0 : check_on_cur ? cur_word
      : check_on_last ? last_write_data : read_data;
  // Only set bits are freed, because a check of a free id can meet the allocation of that id
  assign cur_free = (check_pending && check_on_cur) ? (check_free & cur_word) : '0;
  assign alloc_onehot = lowest_onehot(~cur_word);

  // Write port: clear, then a check, then the write-back of a full current word. The data is zero
  // while no write is due.
  always_comb begin
    write_enable = 1'b0;
    write_addr   = cur_addr;
    write_data   = '0;
    if (clear_active) begin
      write_enable = 1'b1;
      write_addr   = clear_addr;
      write_data   = '0;
    end else if (check_ram_write) begin
      write_enable = 1'b1;
      write_addr   = check_addr_q;
      write_data   = check_merged & ~check_free;
    end else if (swap) begin
      write_enable = 1'b1;
      write_data   = cur_word & ~cur_free;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_valid <= 1'b0;
    end else begin
      last_write_valid <= write_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      last_write_addr <= write_addr;
      last_write_data <= write_data;
    end
  end

  // Read port: the check, then the prefetch
  assign check_read = check_valid && !clear_active;
  assign fetch_issue = !clear_active && !fetch_pending && !next_valid && target_found
      && !check_read;
  assign read_enable = check_read || fetch_issue;
  assign read_addr = check_read ? check_index[IdW-1:BitW] : target_addr;

  cal_ram_1r1w #(
      .Depth(Words),
      .Width(WordW)
  ) u_bitmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .rdata       (read_data),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .wdata       (write_data)
  );

  // Id check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_pending <= 1'b0;
    end else begin
      check_pending <= check_read;
    end
  end

  always_ff @(posedge clk) begin
    if (check_read) begin
      {check_addr_q, check_bit_q} <= check_index;
      check_on_cur  <= (check_index[IdW-1:BitW] == cur_addr_next);
      check_on_last <= write_enable && (write_addr == check_index[IdW-1:BitW]);
    end
  end

  assign check_index_q = {check_addr_q, check_bit_q};
  assign check_outstanding = check_pending && check_merged[check_bit_q] && !check_reserved;
  assign checking = check_pending;

  // Free-word summary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_free <= '0;
    end else if (write_enable) begin
      word_free[write_addr] <= !(&write_data);
    end
  end

  // Next word to prefetch, in two stages. We exclude every word that can become the current one
  // before the fetch issues: the current, the prefetched and the one being fetched. The scan
  // starts after the current word only to spread the ids, so a stale start costs nothing.
  assign search_load = !clear_active && (!next_valid || swap);

  always_comb begin
    search_pool = word_free;
    search_pool[cur_addr] = 1'b0;
    if (next_valid) begin
      search_pool[next_addr] = 1'b0;
    end
    if (fetch_pending) begin
      search_pool[fetch_addr] = 1'b0;
    end
  end

  assign search_upper = search_pool & ({Words{1'b1}} << cur_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_fresh <= 1'b0;
      target_found <= 1'b0;
    end else begin
      search_fresh <= search_load;
      if (search_fresh) begin
        target_found <= |pool_any_q;
      end
    end
  end

  // First stage: which groups have a free word, and the lowest free word within each group
  always_ff @(posedge clk) begin
    if (search_load) begin
      upper_found_q <= |search_upper;
      for (int g = 0; g < Groups; g++) begin
        pool_any_q[g]  <= |search_pool[g*GroupWords+:GroupWords];
        upper_any_q[g] <= |search_upper[g*GroupWords+:GroupWords];
        pool_low_q[g] <=
            InGroupW'(lowest_index(scan_t'(search_pool[g*GroupWords+:GroupWords])));
        upper_low_q[g] <=
            InGroupW'(lowest_index(scan_t'(search_upper[g*GroupWords+:GroupWords])));
      end
    end
  end

  // Second stage: the lowest group, above the current word if any is free there
  assign pick_groups = upper_found_q ? upper_any_q : pool_any_q;
  assign pick_group = GroupW'(lowest_index(scan_t'(pick_groups)));
  assign pick_low = upper_found_q ? upper_low_q[pick_group] : pool_low_q[pick_group];

  always_ff @(posedge clk) begin
    if (search_fresh) begin
      target_addr <= {pick_group, pick_low};
    end
  end

  // Prefetch fill, merged with the write of the cycle it read in
  assign fetch_merged = (last_write_valid && (last_write_addr == fetch_addr)) ? last_write_data
      : read_data;
  assign next_hit = write_enable && (write_addr == next_addr);
  assign swap = !clear_active && next_valid && cur_full && !check_ram_write;
  assign cur_addr_next = swap ? next_addr : cur_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending <= 1'b0;
      fetch_addr    <= '0;
    end else begin
      fetch_pending <= fetch_issue;
      if (fetch_issue) begin
        fetch_addr <= target_addr;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_addr  <= '0;
      cur_addr   <= '0;
    end else if (clear_last) begin
      next_valid <= 1'b1;
      next_addr  <= AddrW'(1);
      cur_addr   <= '0;
    end else if (fetch_pending) begin
      next_valid <= 1'b1;
      next_addr  <= fetch_addr;
    end else if (swap) begin
      next_valid <= 1'b0;
      cur_addr   <= next_addr;
    end
  end

  // The clear leaves both words zero, so we load them without a read. The full test of the current
  // word is kept in a flop beside it.
  always_comb begin
    cur_load = 1'b1;
    if (clear_last) begin
      cur_word_next = '0;
    end else if (swap) begin
      cur_word_next = next_word;
    end else begin
      cur_word_next = (cur_word | (alloc_onehot & {WordW{alloc}})) & ~cur_free;
      cur_load = alloc || (cur_free != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (cur_load) begin
      cur_word <= cur_word_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_full <= 1'b0;
    end else if (cur_load) begin
      cur_full <= &cur_word_next;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_last) begin
      next_word <= '0;
    end else if (fetch_pending) begin
      next_word <= fetch_merged;
    end else if (next_hit) begin
      next_word <= write_data;
    end
  end

  // Allocation
  assign can_alloc = !clear_active && !cur_full;
  assign alloc_index = {cur_addr, BitW'(onehot_index(alloc_onehot))};

  assign ready = !clear_active;
  // Every id of the lane is taken: no free bit in the current word and no other word with one
  assign exhausted = !clear_active && cur_full && !next_valid && !fetch_pending
      && (search_pool == '0);
  assign busy = clear_active || check_pending || fetch_pending;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reference bitmap, updated by the same allocations and frees
  logic  [IdsPerLane-1:0] shadow;
  word_t                  shadow_cur;
  word_t                  shadow_next;
  logic                   shadow_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      if (alloc) begin
        shadow[alloc_index] <= 1'b1;
      end
      if (check_outstanding) begin
        shadow[check_index_q] <= 1'b0;
      end
    end
  end

  assign shadow_cur = shadow[{cur_addr, BitW'(0)}+:WordW];
  assign shadow_next = shadow[{next_addr, BitW'(0)}+:WordW];
  assign shadow_answer = shadow[check_index_q] && !check_reserved;

  assert property (alloc |-> can_alloc);
  assert property (alloc |-> !shadow[alloc_index]);
  assert property (check_pending |-> check_outstanding == shadow_answer);
  assert property (!clear_active |-> cur_word == shadow_cur);
  assert property (!clear_active && next_valid |-> next_word == shadow_next);
  assert property (!clear_active && next_valid |-> next_addr != cur_addr);
  assert property (!(check_pending && fetch_pending));
  assert property (swap |-> !alloc && !next_hit);
  assert property (alloc |-> (cur_free & alloc_onehot) == '0);

  assert property (fetch_issue |-> target_addr != cur_addr);
  assert property (!clear_active |-> cur_full == (&cur_word));
  assert property (check_pending |-> check_on_cur == (check_addr_q == cur_addr));

  // Nothing writes the word being fetched while its data is on the way
  assert property (fetch_pending |-> !(write_enable && (write_addr == fetch_addr)));
`endif

endmodule
