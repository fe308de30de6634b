// Control and configuration page of the cluster port.
module lse_cp_control
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter  node_id_t    NodeId        = '0,
    parameter  int unsigned ReqEntries    = 64,
    parameter  int unsigned SnpEntries    = 32,
    localparam int unsigned ReqIndexWidth = $clog2(ReqEntries),
    localparam int unsigned SnpIndexWidth = $clog2(SnpEntries)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    output cp_time_t                            now,
    output cp_time_t                            timeout,
    // cluster sideband
    input  logic                                cl_cp_rst_n,
    input  logic                                cl_cp_syscoreq,
    output logic                                cp_cl_syscoack,
    output logic                                cp_hn_isolate,
    input  logic                                hn_cp_purge_busy,
    output logic                                cp_mn_in_domain,
    // domain and isolation state
    output logic                                isolated,
    output logic                                forwarding,
    output domain_state_e                       domain_state,
    // link
    input  link_state_e                         up_state,
    input  link_state_e                         down_state,
    input  logic                                link_drop,
    // tables
    input  logic                                req_empty,
    input  logic                                req_expired,
    input  logic          [    ReqIndexWidth:0] req_busy,
    input  logic                                snp_empty,
    input  logic                                snp_expired,
    input  logic          [    SnpIndexWidth:0] snp_busy,
    input  logic                                grant_expired,
    input  logic                                grants_held,
    input  logic          [GrantCountWidth-1:0] grants_unused,
    input  logic          [                7:0] retries_waiting,
    input  logic                                grant_return_valid,
    // deliveries to the cluster
    input  logic                                xp_rsp_valid,
    input  logic                                xp_rsp_deliver,
    input  logic                                grant_untracked,
    input  logic                                xp_dat_valid,
    input  logic                                xp_dat_deliver,
    input  logic                                xp_snp_valid,
    input  logic                                snp_alloc_ready,
    input  logic                                down_snp_ready,
    // error events
    input  logic                                up_req_pop,
    input  logic                                req_hdr_bad,
    input  req_op_e                             req_opcode,
    input  pa_t                                 req_addr,
    input  logic                                up_rsp_pop,
    input  logic                                rsp_hdr_bad,
    input  logic                                up_dat_pop,
    input  logic                                dat_hdr_bad,
    input  logic                                dat_bad_data,
    input  logic                                xp_rsp_pop,
    input  logic                                xp_rsp_hdr_bad,
    input  logic                                xp_dat_pop,
    input  logic                                xp_dat_hdr_bad,
    input  logic                                xp_dat_bad_data,
    input  logic                                xp_snp_pop,
    input  logic                                xp_snp_hdr_bad,
    // configuration
    input  cfg_req_t                            xp_cp_cfg,
    output cfg_rsp_t                            cp_xp_cfg,
    output ras_irq_t                            cp_misc_irq,
    output cfg_req_t                            cfg_sam,
    input  cfg_rsp_t                            sam_cfg
);

  localparam int unsigned ErrSources = 4;

  cp_time_t now_q;
  logic isolated_q;
  logic isolation_clear;
  domain_state_e domain_state_q;

  // TIME BASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  assign now = now_q;

  // COHERENCY DOMAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_state_q <= DOMAIN_OUT;
    end else if (isolated_q || link_drop) begin
      domain_state_q <= DOMAIN_OUT;
    end else begin
      case (domain_state_q)
        DOMAIN_OUT: begin
          if (cl_cp_syscoreq && up_state == LINK_RUN && down_state == LINK_RUN) begin
            domain_state_q <= DOMAIN_ENTER;
          end
        end
        DOMAIN_ENTER: domain_state_q <= DOMAIN_IN;
        DOMAIN_IN: if (!cl_cp_syscoreq) domain_state_q <= DOMAIN_EXIT;
        DOMAIN_EXIT: if (snp_empty) domain_state_q <= DOMAIN_OUT;
        default: domain_state_q <= DOMAIN_OUT;
      endcase
    end
  end

  // forwarding opens one cycle ahead of the acknowledge and closes with the request
  assign forwarding = !isolated_q && domain_state_q inside {DOMAIN_ENTER, DOMAIN_IN};
  assign cp_cl_syscoack = domain_state_q inside {DOMAIN_IN, DOMAIN_EXIT};
  assign cp_mn_in_domain = forwarding;
  assign domain_state = domain_state_q;

  // ISOLATION
  cp_time_t stall_count_q;
  logic delivery_stalled;
  logic stall_expired;
  logic isolate;
  logic timeout_cause_q;
  logic drop_cause_q;
  logic reset_seen_q;
  logic clear_allowed;

  // A cluster that stops taking flits would back up the mesh, so a delivery
  // held up for the timeout isolates the cluster too.
  assign delivery_stalled = !isolated_q &&
      ((xp_rsp_valid && !grant_untracked && !xp_rsp_deliver) || (xp_dat_valid && !xp_dat_deliver) ||
       (xp_snp_valid && forwarding && snp_alloc_ready && !down_snp_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_count_q <= '0;
    else if (delivery_stalled) stall_count_q <= stall_count_q + 1'b1;
    else stall_count_q <= '0;
  end

  assign stall_expired = delivery_stalled && timeout != '0 && stall_count_q == timeout;
  assign isolate = !isolated_q &&
      (link_drop || req_expired || snp_expired || grant_expired || stall_expired);

  assign clear_allowed = isolated_q && reset_seen_q && !hn_cp_purge_busy && req_empty &&
      snp_empty && !grants_held && retries_waiting == '0 && !grant_return_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isolated_q <= 1'b0;
      timeout_cause_q <= 1'b0;
      drop_cause_q <= 1'b0;
      reset_seen_q <= 1'b0;
    end else if (isolate) begin
      isolated_q <= 1'b1;
      timeout_cause_q <= !link_drop;
      drop_cause_q <= link_drop;
      reset_seen_q <= !cl_cp_rst_n;
    end else if (isolated_q) begin
      if (!cl_cp_rst_n) reset_seen_q <= 1'b1;
      if (isolation_clear && clear_allowed) begin
        isolated_q   <= 1'b0;
        reset_seen_q <= 1'b0;
      end
    end
  end

  assign isolated = isolated_q;
  assign cp_hn_isolate = isolated_q;

  // CONFIGURATION AND ERRORS
  cfg_req_t page_unit_cfg;
  cfg_rsp_t unit_page_cfg;
  err_event_t [ErrSources-1:0] unit_page_err;
  logic [7:0] isolation_status;
  logic domain_break;

  // The port answers snoops for a cluster it does not forward them to, so a
  // line the cluster takes or gives back now may lose its dirty data later.
  // The request is still sent, and the error is recorded.
  assign domain_break = up_req_pop && !isolated_q && !forwarding && moves_line(req_opcode);

  always_comb begin
    unit_page_err = '0;
    unit_page_err[0].valid = (up_req_pop && !isolated_q && req_hdr_bad) ||
        (up_rsp_pop && !isolated_q && rsp_hdr_bad) || (up_dat_pop && !isolated_q && dat_hdr_bad) ||
        (xp_rsp_pop && xp_rsp_hdr_bad) || (xp_dat_pop && xp_dat_hdr_bad) ||
        (xp_snp_pop && xp_snp_hdr_bad);
    unit_page_err[0].err_class = ERR_UNCONTAINABLE;
    unit_page_err[0].addr = req_addr;
    unit_page_err[0].addr_valid = up_req_pop && !isolated_q && req_hdr_bad;
    unit_page_err[1].valid = dat_bad_data || xp_dat_bad_data;
    unit_page_err[1].err_class = ERR_DEFERRED;
    unit_page_err[2].valid = isolate;
    unit_page_err[2].err_class = ERR_UNCORRECTED;
    unit_page_err[2].syndrome = 16'({
      stall_expired, grant_expired, snp_expired, req_expired, link_drop
    });
    unit_page_err[3].valid = domain_break;
    unit_page_err[3].err_class = ERR_UNCONTAINABLE;
    unit_page_err[3].addr = req_addr;
    unit_page_err[3].addr_valid = 1'b1;
    unit_page_err[3].syndrome = 16'(req_opcode);
  end

  assign isolation_status = {
    clear_allowed,
    grants_held || retries_waiting != '0,
    !req_empty,
    hn_cp_purge_busy,
    reset_seen_q,
    drop_cause_q,
    timeout_cause_q,
    isolated_q
  };

  lse_cfg_page #(
      .NodeType  (NODE_CLUSTER),
      .NodeId    (NodeId),
      .ErrSources(ErrSources)
  ) u_page (
      .clk          (clk),
      .rst_n        (rst_n),
      .xp_dev_cfg   (xp_cp_cfg),
      .dev_xp_cfg   (cp_xp_cfg),
      .page_unit_cfg(page_unit_cfg),
      .unit_page_cfg(unit_page_cfg),
      .unit_page_err(unit_page_err),
      .page_misc_irq(cp_misc_irq)
  );

  lse_cp_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .page_unit_cfg   (page_unit_cfg),
      .unit_page_cfg   (unit_page_cfg),
      .cfg_sam         (cfg_sam),
      .sam_cfg         (sam_cfg),
      .timeout         (timeout),
      .isolation_clear (isolation_clear),
      .isolation_status(isolation_status),
      .req_busy        (7'(req_busy)),
      .snp_busy        (6'(snp_busy)),
      .grants_unused   (grants_unused),
      .retries_waiting (retries_waiting),
      .up_state        (up_state),
      .down_state      (down_state),
      .domain_state    (domain_state_q)
  );

endmodule
