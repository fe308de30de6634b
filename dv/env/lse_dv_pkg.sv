// Testbench classes: reference model, cluster caches, memory and APB models.
package lse_dv_pkg;
  import lse_pkg::*;

  `include "lse_dv_util.svh"
  `include "lse_ref_model.svh"
  typedef class lse_dv_cov;
  `include "lse_cluster_model.svh"
  `include "lse_axi_mem_model.svh"
  `include "lse_apb_driver.svh"
  `include "lse_dv_cov.svh"

endpackage
