// Rate-matching position type

package ym_rm_pkg;
  import ym_pkg::*;

  // Non-filler index with its distances to the filler start and to the wrap
  typedef struct packed {
    logic [NCB_W-1:0] v;
    logic [NCB_W-1:0] to_fs;
    logic [NCB_W-1:0] to_len;
    logic lt_fs;
  } ym_rm_pos_t;

  // Form the distances of index v
  function automatic ym_rm_pos_t rm_pos_of(input logic [NCB_W-1:0] v, input logic [NCB_W-1:0] fs,
                                           input logic [NCB_W-1:0] len);
    ym_rm_pos_t pos;
    pos.v = v;
    pos.to_fs = fs - v;
    pos.to_len = len - v;
    pos.lt_fs = (v < fs);
    return pos;
  endfunction

endpackage
