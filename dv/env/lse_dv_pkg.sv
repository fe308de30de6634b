// Testbench classes: reference model, cluster caches, memory and APB models.
package lse_dv_pkg;
  import lse_pkg::*;

  `include "lse_dv_util.svh"
  typedef class lse_atomic_checker;
  `include "lse_ref_model.svh"
  `include "lse_atomic_model.svh"
  typedef class lse_dv_cov;
  `include "lse_cluster_model.svh"
  `include "lse_axi_mem_model.svh"
  `include "lse_axi_io_master.svh"
  `include "lse_axi_per_model.svh"
  `include "lse_apb_driver.svh"
  `include "lse_io_monitor.svh"
  `include "lse_dv_cov.svh"

endpackage
