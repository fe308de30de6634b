// Cluster link activation and link-layer credits in both directions.
module lse_cp_link
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter int unsigned ReqDepth   = 8,
    parameter int unsigned RspDepth   = 8,
    parameter int unsigned DatDepth   = 8,
    parameter int unsigned ReqEntries = 64
) (
    input logic clk,
    input logic rst_n,
    input logic noc_ready,
    input logic isolated,

    input  logic cl_cp_rst_n,
    input  logic cl_cp_up_active_req,
    output logic cp_cl_up_active_ack,
    output logic cp_cl_down_active_req,
    input  logic cl_cp_down_active_ack,

    // cluster to port
    input  logic                            up_req_arrive,
    input  logic                            up_rsp_arrive,
    input  logic                            up_dat_arrive,
    input  logic [  $clog2(ReqDepth+1)-1:0] up_req_fill,
    input  logic [  $clog2(RspDepth+1)-1:0] up_rsp_fill,
    input  logic [  $clog2(DatDepth+1)-1:0] up_dat_fill,
    input  logic [$clog2(ReqEntries+1)-1:0] req_table_busy,
    output logic                            cp_cl_req_crd,
    output logic                            cp_cl_rsp_crd,
    output logic                            cp_cl_dat_crd,
    output logic                            up_req_held,     // the cluster holds a credit
    output logic                            up_rsp_held,
    output logic                            up_dat_held,

    // port to cluster
    input  logic cl_cp_rsp_crd,
    input  logic cl_cp_dat_crd,
    input  logic cl_cp_snp_crd,
    input  logic down_rsp_spend,
    input  logic down_dat_spend,
    input  logic down_snp_spend,
    output logic down_rsp_ready,   // run, with a credit
    output logic down_dat_ready,
    output logic down_snp_ready,
    output logic down_rsp_return,  // deactivating, credit to hand back
    output logic down_dat_return,
    output logic down_snp_return,

    // conditions
    input logic domain_out,
    input logic nothing_owed, // tables empty, no grants, out of the domain

    output link_state_e up_state,
    output link_state_e down_state,
    output logic        link_drop
);

  typedef logic [CreditCountWidth-1:0] count_t;

  link_state_e up_state_q;
  link_state_e down_state_q;
  count_t up_req_held_q;
  count_t up_rsp_held_q;
  count_t up_dat_held_q;
  count_t down_rsp_count_q;
  count_t down_dat_count_q;
  count_t down_snp_count_q;
  logic up_active_req_q;
  logic down_active_ack_q;
  logic link_open;
  logic up_granting;
  logic grant_req;
  logic grant_rsp;
  logic grant_dat;
  logic reset_drop;
  logic up_violation;
  logic down_violation;

  assign link_open = noc_ready && cl_cp_rst_n && !isolated;

  // UPSTREAM STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_state_q <= LINK_STOP;
    end else if (!link_open) begin
      up_state_q <= LINK_STOP;
    end else begin
      case (up_state_q)
        LINK_STOP: if (cl_cp_up_active_req) up_state_q <= LINK_ACTIVATE;
        LINK_ACTIVATE: up_state_q <= cl_cp_up_active_req ? LINK_RUN : LINK_STOP;
        LINK_RUN: if (!cl_cp_up_active_req) up_state_q <= LINK_DEACTIVATE;
        LINK_DEACTIVATE: begin
          if (up_req_held_q == '0 && up_rsp_held_q == '0 && up_dat_held_q == '0) begin
            up_state_q <= LINK_STOP;
          end
        end
        default: up_state_q <= LINK_STOP;
      endcase
    end
  end

  assign cp_cl_up_active_ack = up_state_q inside {LINK_RUN, LINK_DEACTIVATE};
  assign up_granting = up_state_q inside {LINK_ACTIVATE, LINK_RUN} && link_open;

  // UPSTREAM CREDITS
  // REQ credits are limited by free table entries too, so the cluster never
  // holds a credit for a request that could not get an entry.
  assign grant_req = up_granting &&
      (32'(up_req_held_q) + 32'(up_req_fill) < ReqDepth) &&
      (32'(up_req_held_q) + 32'(up_req_fill) + 32'(req_table_busy) < ReqEntries);
  assign grant_rsp = up_granting && (32'(up_rsp_held_q) + 32'(up_rsp_fill) < RspDepth);
  assign grant_dat = up_granting && (32'(up_dat_held_q) + 32'(up_dat_fill) < DatDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_req_held_q <= '0;
      up_rsp_held_q <= '0;
      up_dat_held_q <= '0;
      cp_cl_req_crd <= 1'b0;
      cp_cl_rsp_crd <= 1'b0;
      cp_cl_dat_crd <= 1'b0;
    end else if (!link_open) begin
      up_req_held_q <= '0;
      up_rsp_held_q <= '0;
      up_dat_held_q <= '0;
      cp_cl_req_crd <= 1'b0;
      cp_cl_rsp_crd <= 1'b0;
      cp_cl_dat_crd <= 1'b0;
    end else begin
      up_req_held_q <= up_req_held_q + count_t'(grant_req) - count_t'(up_req_arrive && up_req_held);
      up_rsp_held_q <= up_rsp_held_q + count_t'(grant_rsp) - count_t'(up_rsp_arrive && up_rsp_held);
      up_dat_held_q <= up_dat_held_q + count_t'(grant_dat) - count_t'(up_dat_arrive && up_dat_held);
      cp_cl_req_crd <= grant_req;
      cp_cl_rsp_crd <= grant_rsp;
      cp_cl_dat_crd <= grant_dat;
    end
  end

  assign up_req_held = up_req_held_q != '0;
  assign up_rsp_held = up_rsp_held_q != '0;
  assign up_dat_held = up_dat_held_q != '0;

  // DOWNSTREAM STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_state_q <= LINK_STOP;
    end else if (!link_open) begin
      down_state_q <= LINK_STOP;
    end else begin
      case (down_state_q)
        LINK_STOP: begin
          if (!cl_cp_down_active_ack && (cl_cp_up_active_req || !nothing_owed)) begin
            down_state_q <= LINK_ACTIVATE;
          end
        end
        LINK_ACTIVATE: if (cl_cp_down_active_ack) down_state_q <= LINK_RUN;
        LINK_RUN: begin
          if (!cl_cp_down_active_ack) begin
            down_state_q <= LINK_STOP;
          end else if (nothing_owed && up_state_q == LINK_STOP && !cl_cp_up_active_req) begin
            down_state_q <= LINK_DEACTIVATE;
          end
        end
        LINK_DEACTIVATE: if (!cl_cp_down_active_ack) down_state_q <= LINK_STOP;
        default: down_state_q <= LINK_STOP;
      endcase
    end
  end

  assign cp_cl_down_active_req = down_state_q inside {LINK_ACTIVATE, LINK_RUN};

  // DOWNSTREAM CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_rsp_count_q <= '0;
      down_dat_count_q <= '0;
      down_snp_count_q <= '0;
    end else if (!link_open || down_state_q == LINK_STOP) begin
      down_rsp_count_q <= '0;
      down_dat_count_q <= '0;
      down_snp_count_q <= '0;
    end else begin
      down_rsp_count_q <= down_rsp_count_q + count_t'(cl_cp_rsp_crd) - count_t'(down_rsp_spend);
      down_dat_count_q <= down_dat_count_q + count_t'(cl_cp_dat_crd) - count_t'(down_dat_spend);
      down_snp_count_q <= down_snp_count_q + count_t'(cl_cp_snp_crd) - count_t'(down_snp_spend);
    end
  end

  assign down_rsp_ready  = down_state_q == LINK_RUN && down_rsp_count_q != '0 && link_open;
  assign down_dat_ready  = down_state_q == LINK_RUN && down_dat_count_q != '0 && link_open;
  assign down_snp_ready  = down_state_q == LINK_RUN && down_snp_count_q != '0 && link_open;
  assign down_rsp_return = down_state_q == LINK_DEACTIVATE && down_rsp_count_q != '0 && link_open;
  assign down_dat_return = down_state_q == LINK_DEACTIVATE && down_dat_count_q != '0 && link_open;
  assign down_snp_return = down_state_q == LINK_DEACTIVATE && down_snp_count_q != '0 && link_open;

  // LINK DROP
  // Leaving a handshake out of turn, leaving the up link while in the domain,
  // or a cluster reset with anything open all count as a drop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_active_req_q   <= 1'b0;
      down_active_ack_q <= 1'b0;
    end else begin
      up_active_req_q   <= cl_cp_up_active_req;
      down_active_ack_q <= cl_cp_down_active_ack;
    end
  end

  assign reset_drop = noc_ready && !cl_cp_rst_n &&
      (up_state_q != LINK_STOP || down_state_q != LINK_STOP || !nothing_owed);
  assign up_violation = link_open && up_active_req_q && !cl_cp_up_active_req &&
      (up_state_q == LINK_ACTIVATE || (up_state_q == LINK_RUN && !domain_out));
  assign down_violation = link_open && down_active_ack_q && !cl_cp_down_active_ack &&
      down_state_q == LINK_RUN;
  assign link_drop = !isolated && (reset_drop || up_violation || down_violation);

  assign up_state = up_state_q;
  assign down_state = down_state_q;

endmodule
