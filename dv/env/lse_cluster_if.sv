// Cluster link of one cluster port, named as at the fabric top.
interface lse_cluster_if (
    input logic clk
);
  import lse_pkg::*;

  logic      cl_noc_rst_n;

  // CLUSTER TO FABRIC
  req_chan_t cl_noc_req;
  logic      noc_cl_req_crd;
  rsp_chan_t cl_noc_rsp;
  logic      noc_cl_rsp_crd;
  dat_chan_t cl_noc_dat;
  logic      noc_cl_dat_crd;

  // FABRIC TO CLUSTER
  rsp_chan_t noc_cl_rsp;
  logic      cl_noc_rsp_crd;
  dat_chan_t noc_cl_dat;
  logic      cl_noc_dat_crd;
  snp_chan_t noc_cl_snp;
  logic      cl_noc_snp_crd;

  // ACTIVATION AND DOMAIN
  logic      cl_noc_up_active_req;
  logic      noc_cl_up_active_ack;
  logic      noc_cl_down_active_req;
  logic      cl_noc_down_active_ack;
  logic      cl_noc_syscoreq;
  logic      noc_cl_syscoack;

endinterface
