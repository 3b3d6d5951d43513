// Helpers shared by the feedback unit's modules
package cal_fb_pkg;

  // Cell index to a one-hot over every cell of the widest build. Callers keep the bits of their
  // own build's cells, so an index outside the build hits nothing.
  function automatic logic [cal_pkg::MaxCells-1:0] cell_onehot(
      logic valid, logic [cal_pkg::CellW-1:0] cell_index);
    logic [cal_pkg::MaxCells-1:0] hit;
    for (int c = 0; c < cal_pkg::MaxCells; c++) begin
      hit[c] = valid && (cell_index == cal_pkg::CellW'(c));
    end
    return hit;
  endfunction

endpackage
