// Device port of a unit that is not in the build yet: no flits, no credits, configuration errors.
module lse_dev_tieoff (
    input  logic               clk,
    input  logic               rst_n,
    output lse_pkg::req_chan_t dev_xp_req,
    output logic               dev_xp_req_crd,
    output lse_pkg::rsp_chan_t dev_xp_rsp,
    output logic               dev_xp_rsp_crd,
    output lse_pkg::snp_chan_t dev_xp_snp,
    output logic               dev_xp_snp_crd,
    output lse_pkg::dat_chan_t dev_xp_dat,
    output logic               dev_xp_dat_crd,
    input  lse_pkg::cfg_req_t  xp_dev_cfg,
    output lse_pkg::cfg_rsp_t  dev_xp_cfg,
    output lse_pkg::ras_irq_t  dev_misc_irq
);

  // The crosspoint never sends here because no credit is granted.
  assign dev_xp_req = '0;
  assign dev_xp_req_crd = 1'b0;
  assign dev_xp_rsp = '0;
  assign dev_xp_rsp_crd = 1'b0;
  assign dev_xp_snp = '0;
  assign dev_xp_snp_crd = 1'b0;
  assign dev_xp_dat = '0;
  assign dev_xp_dat_crd = 1'b0;
  assign dev_misc_irq = '0;

  // CONFIGURATION
  // Every access is answered with an error, so a walk of the tree reports the
  // page as present but failing instead of hanging the APB port.
  logic cfg_valid_q;
  logic unused_cfg;

  assign unused_cfg = ^{xp_dev_cfg.write, xp_dev_cfg.offset, xp_dev_cfg.strb, xp_dev_cfg.wdata};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_valid_q <= 1'b0;
    end else begin
      cfg_valid_q <= xp_dev_cfg.valid;
    end
  end

  assign dev_xp_cfg.valid = cfg_valid_q;
  assign dev_xp_cfg.err   = 1'b1;
  assign dev_xp_cfg.rdata = '0;

endmodule
