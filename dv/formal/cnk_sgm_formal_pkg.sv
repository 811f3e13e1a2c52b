// Types of the path-cost bound harnesses
package cnk_sgm_formal_pkg;
  import cnk_pkg::*;

  // One group on its way down the path pipeline
  typedef struct packed {
    logic valid;
    logic lane;
    logic [GROUP_W-1:0] group;
    logic last;
    logic first;
  } track_t;

endpackage
