// Testbench classes shared by the unit and top-level benches
package skh_tb_pkg;
  `include "skh_tb_types.svh"
  `include "skh_mem.svh"
  `include "skh_pt_builder.svh"
  `include "skh_ref_model.svh"
  `include "skh_tx_model.svh"
endpackage
