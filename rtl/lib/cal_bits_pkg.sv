// Bit-scan helpers shared by the units
package cal_bits_pkg;

  // Callers zero-extend their masks to ScanW and truncate the results. The unused upper bits are
  // constant zero, so synthesis trims them away.
  localparam int unsigned ScanW = 64;
  localparam int unsigned ScanIdxW = $clog2(ScanW);

  typedef logic [ScanW-1:0] scan_t;
  typedef logic [ScanIdxW-1:0] scan_idx_t;

  // Lowest set bit as a one-hot, through a log-depth prefix OR
  function automatic scan_t lowest_onehot(scan_t bits);
    scan_t below;
    below = bits << 1;
    for (int shift = 1; shift < ScanW; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  // Index of a one-hot vector, as an OR of the set positions
  function automatic scan_idx_t onehot_index(scan_t onehot);
    scan_idx_t index;
    index = '0;
    for (int position = 0; position < ScanW; position++) begin
      if (onehot[position]) begin
        index = index | scan_idx_t'(position);
      end
    end
    return index;
  endfunction

  // Index of the lowest set bit, zero for an empty mask
  function automatic scan_idx_t lowest_index(scan_t bits);
    return onehot_index(lowest_onehot(bits));
  endfunction

endpackage
