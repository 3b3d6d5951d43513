// Widths of the list decoder core, worked out from the configuration
package cal_polar_core_pkg;

  // Stage memories and channel rows hold one LLR per processing element, so a node of a stage
  // above log2(elements) reads rows r and r + half, and a node at or below it reads one row.
  function automatic int unsigned pe_log(int unsigned pe_per_path);
    return $clog2(pe_per_path);
  endfunction

  function automatic int unsigned stage_bits(int unsigned log_max_n);
    return $clog2(log_max_n + 1);
  endfunction

  // Row of a node's operand within a stage memory, at least one bit
  function automatic int unsigned row_bits(int unsigned pe_per_path, int unsigned log_max_n);
    return (log_max_n > pe_log(pe_per_path) + 1) ? log_max_n - 1 - pe_log(pe_per_path) : 1;
  endfunction

  function automatic int unsigned elem_bits(int unsigned pe_per_path);
    return $clog2(pe_per_path + 1);
  endfunction

  // Largest penalty of one row
  function automatic int unsigned penalty_bits(int unsigned pe_per_path, int unsigned int_bits);
    return int_bits - 1 + $clog2(pe_per_path);
  endfunction

  // Information bits that a code table can hold
  function automatic int unsigned role_count(int unsigned log_max_n);
    return (cal_polar_pkg::MaxK < (1 << log_max_n)) ? cal_polar_pkg::MaxK : (1 << log_max_n);
  endfunction

endpackage
