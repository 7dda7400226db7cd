package uln_formal_pkg;
  import uln_pkg::*;

  function automatic logic [RING_IDX_W-1:0] ring_step(input logic [RING_IDX_W-1:0] index,
                                                      input logic [RING_IDX_W-1:0] size);
    return (index == size - 1'b1) ? '0 : index + 1'b1;
  endfunction

endpackage
