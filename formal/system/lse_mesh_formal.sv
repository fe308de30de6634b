// Proof harness for one channel of the 2x2 mesh: tracked flits end to end.
module lse_mesh_formal #(
    parameter int unsigned Channel = 1,
    parameter int unsigned Check = 0,
    parameter int unsigned DeliveryBound = 16,
    localparam int unsigned Dim = 2,
    localparam int unsigned Xps = Dim * Dim,
    localparam int unsigned Devices = Xps * 4,
    localparam int unsigned Width = (Channel == 0) ? lse_pkg::ReqFlitWidth :
                                    (Channel == 1) ? lse_pkg::RspFlitWidth :
                                    (Channel == 2) ? lse_pkg::SnpFlitWidth : lse_pkg::DatFlitWidth
) (
    input logic clk,

    input logic [Devices-1:0]            send_wanted,
    input logic [Devices-1:0][Width-1:0] send_flit,
    input logic [Devices-1:0]            free_wanted,
    input logic [Devices-1:0]            grant_wanted
);
  import lse_pkg::*;

  localparam int unsigned RxDepth = 4;
  localparam int unsigned CreditWidth = 5;
  localparam int unsigned AgeLsb = Width - 1 - AgeWidth;
  localparam int unsigned TgtLsb = AgeLsb - QosWidth - NodeIdWidth;
  localparam int unsigned SrcLsb = TgtLsb - NodeIdWidth;

  // Bits 0 and 1 of txn_id mark the tracked flits, as in the crosspoint proofs.
  localparam int unsigned FirstMark = SrcLsb - TxnIdWidth;
  localparam int unsigned SecondMark = FirstMark + 1;
  localparam int unsigned DeviceWidth = $clog2(Devices);
  localparam int unsigned WaitWidth = $clog2(DeliveryBound + 2);

  // property groups, one per proof
  localparam int unsigned CheckTracking = 0;
  localparam int unsigned CheckDelivery = 1;
  localparam int unsigned CheckReach = 2;
  localparam bit Live = (Check != CheckTracking);

  // PLACEMENT
  // The small build's devices, in mesh order.
  function automatic logic [15:0][3:0] small_present();
    logic [15:0][3:0] present = '0;
    for (int unsigned xp = 0; xp < Xps; xp++) begin
      for (int unsigned port = 0; port < 4; port++) begin
        present[xp][port] = dev_type(BUILD_SMALL, xp, port) != NODE_NONE;
      end
    end
    return present;
  endfunction

  localparam logic [15:0][3:0] DevPresent = small_present();

  logic rst_n;
  logic start_q = 1'b1;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // MESH UNDER PROOF
  req_chan_t [Xps-1:0][3:0] dev_xp_req;
  logic      [Xps-1:0][3:0] xp_dev_req_crd;
  req_chan_t [Xps-1:0][3:0] xp_dev_req;
  logic      [Xps-1:0][3:0] dev_xp_req_crd;
  rsp_chan_t [Xps-1:0][3:0] dev_xp_rsp;
  logic      [Xps-1:0][3:0] xp_dev_rsp_crd;
  rsp_chan_t [Xps-1:0][3:0] xp_dev_rsp;
  logic      [Xps-1:0][3:0] dev_xp_rsp_crd;
  snp_chan_t [Xps-1:0][3:0] dev_xp_snp;
  logic      [Xps-1:0][3:0] xp_dev_snp_crd;
  snp_chan_t [Xps-1:0][3:0] xp_dev_snp;
  logic      [Xps-1:0][3:0] dev_xp_snp_crd;
  dat_chan_t [Xps-1:0][3:0] dev_xp_dat;
  logic      [Xps-1:0][3:0] xp_dev_dat_crd;
  dat_chan_t [Xps-1:0][3:0] xp_dev_dat;
  logic      [Xps-1:0][3:0] dev_xp_dat_crd;
  cfg_flit_t                mesh_mn_cfg;
  cfg_req_t  [Xps-1:0][3:0] xp_dev_cfg;
  ras_irq_t  [Xps-1:0]      xp_misc_irq;

  lse_mesh #(
      .Dim       (Dim),
      .DevPresent(DevPresent)
  ) u_mesh (
      .clk           (clk),
      .rst_n         (rst_n),
      .dev_xp_req    (dev_xp_req),
      .xp_dev_req_crd(xp_dev_req_crd),
      .xp_dev_req    (xp_dev_req),
      .dev_xp_req_crd(dev_xp_req_crd),
      .dev_xp_rsp    (dev_xp_rsp),
      .xp_dev_rsp_crd(xp_dev_rsp_crd),
      .xp_dev_rsp    (xp_dev_rsp),
      .dev_xp_rsp_crd(dev_xp_rsp_crd),
      .dev_xp_snp    (dev_xp_snp),
      .xp_dev_snp_crd(xp_dev_snp_crd),
      .xp_dev_snp    (xp_dev_snp),
      .dev_xp_snp_crd(dev_xp_snp_crd),
      .dev_xp_dat    (dev_xp_dat),
      .xp_dev_dat_crd(xp_dev_dat_crd),
      .xp_dev_dat    (xp_dev_dat),
      .dev_xp_dat_crd(dev_xp_dat_crd),
      .mn_mesh_cfg   ('0),
      .mesh_mn_cfg   (mesh_mn_cfg),
      .xp_dev_cfg    (xp_dev_cfg),
      .dev_xp_cfg    ('0),
      .xp_misc_irq   (xp_misc_irq)
  );

  // CHANNEL SELECT
  // The channel under proof is driven by the devices below, the other three
  // stay idle and are removed with the logic nothing observes.
  logic [Devices-1:0]            in_valid;
  logic [Devices-1:0][Width-1:0] in_flit;
  logic [Devices-1:0]            in_crd;
  logic [Devices-1:0]            out_valid;
  logic [Devices-1:0][Width-1:0] out_flit;
  logic [Devices-1:0]            out_crd;

  always_comb begin
    dev_xp_req = '0;
    dev_xp_rsp = '0;
    dev_xp_snp = '0;
    dev_xp_dat = '0;
    dev_xp_req_crd = '0;
    dev_xp_rsp_crd = '0;
    dev_xp_snp_crd = '0;
    dev_xp_dat_crd = '0;
    for (int unsigned d = 0; d < Devices; d++) begin
      case (Channel)
        0: begin
          dev_xp_req[d/4][d%4] = {in_valid[d], ReqFlitWidth'(in_flit[d])};
          dev_xp_req_crd[d/4][d%4] = out_crd[d];
          in_crd[d] = xp_dev_req_crd[d/4][d%4];
          out_valid[d] = xp_dev_req[d/4][d%4].valid;
          out_flit[d] = Width'(xp_dev_req[d/4][d%4].flit);
        end
        1: begin
          dev_xp_rsp[d/4][d%4] = {in_valid[d], RspFlitWidth'(in_flit[d])};
          dev_xp_rsp_crd[d/4][d%4] = out_crd[d];
          in_crd[d] = xp_dev_rsp_crd[d/4][d%4];
          out_valid[d] = xp_dev_rsp[d/4][d%4].valid;
          out_flit[d] = Width'(xp_dev_rsp[d/4][d%4].flit);
        end
        2: begin
          dev_xp_snp[d/4][d%4] = {in_valid[d], SnpFlitWidth'(in_flit[d])};
          dev_xp_snp_crd[d/4][d%4] = out_crd[d];
          in_crd[d] = xp_dev_snp_crd[d/4][d%4];
          out_valid[d] = xp_dev_snp[d/4][d%4].valid;
          out_flit[d] = Width'(xp_dev_snp[d/4][d%4].flit);
        end
        default: begin
          dev_xp_dat[d/4][d%4] = {in_valid[d], DatFlitWidth'(in_flit[d])};
          dev_xp_dat_crd[d/4][d%4] = out_crd[d];
          in_crd[d] = xp_dev_dat_crd[d/4][d%4];
          out_valid[d] = xp_dev_dat[d/4][d%4].valid;
          out_flit[d] = Width'(xp_dev_dat[d/4][d%4].flit);
        end
      endcase
    end
  end

  // SENDERS
  // Each present device starts without credits, counts the pulses it gets and
  // sends only while it holds one.
  logic [Devices-1:0][CreditWidth-1:0] sender_credits_q;

  for (genvar d = 0; d < Devices; d++) begin : g_sender
    assign in_valid[d] = DevPresent[d/4][d%4] && send_wanted[d] && sender_credits_q[d] != '0;
    assign in_flit[d]  = send_flit[d];

    always_ff @(posedge clk) begin
      if (!rst_n) sender_credits_q[d] <= '0;
      else
        sender_credits_q[d] <= sender_credits_q[d] + CreditWidth'(in_crd[d])
          - CreditWidth'(in_valid[d]);
    end
  end

  // RECEIVERS
  // Each present device owes its depth in credits after reset, frees a place
  // only while it holds a flit and grants one credit per freed place. A live
  // receiver frees and grants at once.
  logic [Devices-1:0][CreditWidth-1:0] rx_owed_q;
  logic [Devices-1:0][CreditWidth-1:0] rx_occupancy_q;
  logic [Devices-1:0]                  rx_free;

  for (genvar d = 0; d < Devices; d++) begin : g_receiver
    if (DevPresent[d/4][d%4]) begin : g_present
      assign rx_free[d] = (free_wanted[d] || Live) && (rx_occupancy_q[d] != '0 || out_valid[d]);
      assign out_crd[d] = (grant_wanted[d] || Live) && rx_owed_q[d] != '0;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          rx_owed_q[d] <= CreditWidth'(RxDepth);
          rx_occupancy_q[d] <= '0;
        end else begin
          rx_owed_q[d] <= rx_owed_q[d] + CreditWidth'(rx_free[d]) - CreditWidth'(out_crd[d]);
          rx_occupancy_q[d] <= rx_occupancy_q[d] + CreditWidth'(out_valid[d])
              - CreditWidth'(rx_free[d]);
        end
      end
    end else begin : g_absent
      assign rx_free[d] = 1'b0;
      assign out_crd[d] = 1'b0;
      assign rx_owed_q[d] = '0;
      assign rx_occupancy_q[d] = '0;
    end
  end

  // DESTINATION MODEL
  // XY routing ends at the device port that tgt_id names. A target outside the
  // mesh or at an absent port is not delivered anywhere.
  function automatic logic [Devices-1:0] expected_port(node_id_fields_t target);
    logic [Devices-1:0] port = '0;
    if (32'(target.x) < Dim && 32'(target.y) < Dim
        && DevPresent[32'(target.y) * Dim + 32'(target.x)][target.port])
      port[(32'(target.y)*Dim+32'(target.x))*4+32'(target.port)] = 1'b1;
    return port;
  endfunction

  // EXPECTED FLIT
  // A DAT flit leaves with every granule that holds a bad data byte poisoned,
  // good data parity and its header parity as good or as bad as it came. The
  // change is the same after one crosspoint as after three.
  function automatic logic [Width-1:0] expected_flit(logic [Width-1:0] flit);
    logic [Width-1:0] expected = flit;
    if (Channel == 3) begin
      dat_flit_t dat_in;
      dat_flit_t dat_out;
      byte_en_t  byte_bad;
      dat_in   = dat_flit_t'(flit);
      dat_out  = dat_in;
      byte_bad = data_byte_parity(dat_in.data) ^ dat_in.data_par;
      for (int unsigned g = 0; g < GranulesPerBeat; g++) begin
        if (byte_bad[g*8+:8] != '0) dat_out.poison[g] = 1'b1;
      end
      dat_out.data_par = data_byte_parity(dat_in.data);
      dat_out.hdr_par = dat_in.hdr_par ^ dat_hdr_parity(dat_in) ^ dat_hdr_parity(dat_out);
      expected = Width'(dat_out);
    end
    expected[AgeLsb+:AgeWidth] = '0;
    return expected;
  endfunction

  function automatic logic [Width-1:0] without_age(logic [Width-1:0] flit);
    logic [Width-1:0] masked = flit;
    masked[AgeLsb+:AgeWidth] = '0;
    return masked;
  endfunction

  // TRACKED FLITS
  // The devices mark at most one flit with each mark. The second is sent after
  // the first, from the same device and to the same target, and every other
  // flit is unmarked.
  logic [Devices-1:0] first_enters;
  logic [Devices-1:0] second_enters;
  logic [Devices-1:0] first_leaves;
  logic [Devices-1:0] second_leaves;

  for (genvar d = 0; d < Devices; d++) begin : g_marks
    assign first_enters[d]  = in_valid[d] && in_flit[d][FirstMark];
    assign second_enters[d] = in_valid[d] && in_flit[d][SecondMark];
    assign first_leaves[d]  = out_valid[d] && out_flit[d][FirstMark];
    assign second_leaves[d] = out_valid[d] && out_flit[d][SecondMark];
  end

  logic                   first_seen_q;
  logic                   first_done_q;
  logic [DeviceWidth-1:0] first_source_q;
  logic [NodeIdWidth-1:0] first_target_q;
  logic [      Width-1:0] first_flit_q;  // as it must leave, age aside
  logic [    Devices-1:0] first_port_q;
  logic [  WaitWidth-1:0] first_wait_q;
  logic                   second_seen_q;
  logic                   second_done_q;
  logic [      Width-1:0] second_flit_q;
  logic [DeviceWidth-1:0] entry_device;

  always_comb begin
    entry_device = '0;
    for (int unsigned d = 0; d < Devices; d++) begin
      if (in_valid[d] && (in_flit[d][FirstMark] || in_flit[d][SecondMark]))
        entry_device = DeviceWidth'(d);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_seen_q  <= 1'b0;
      first_done_q  <= 1'b0;
      first_wait_q  <= '0;
      second_seen_q <= 1'b0;
      second_done_q <= 1'b0;
    end else begin
      if (first_enters != '0) begin
        first_seen_q   <= 1'b1;
        first_source_q <= entry_device;
        first_target_q <= in_flit[entry_device][TgtLsb+:NodeIdWidth];
        first_flit_q   <= expected_flit(in_flit[entry_device]);
        first_port_q   <= expected_port(in_flit[entry_device][TgtLsb+:NodeIdWidth]);
      end
      if (first_leaves != '0) first_done_q <= 1'b1;
      if (first_seen_q && !first_done_q && first_wait_q != '1) first_wait_q <= first_wait_q + 1'b1;

      if (second_enters != '0) begin
        second_seen_q <= 1'b1;
        second_flit_q <= expected_flit(in_flit[entry_device]);
      end
      if (second_leaves != '0) second_done_q <= 1'b1;
    end
  end

  for (genvar d = 0; d < Devices; d++) begin : g_mark_rules
    always_comb begin
      if (rst_n) begin
        assume (!(in_valid[d] && in_flit[d][FirstMark] && in_flit[d][SecondMark]));
        assume (!(first_enters[d] && first_seen_q));
        assume (!(second_enters[d] && (second_seen_q || !first_seen_q)));
        assume (!(second_enters[d] && 32'(first_source_q) != d));
        assume (!(second_enters[d] && in_flit[d][TgtLsb+:NodeIdWidth] != first_target_q));
      end
    end
  end

  always_comb begin
    if (rst_n) assume ($countones(first_enters | second_enters) <= 1);
  end

  // BACKGROUND TRAFFIC
  // Unmarked flits carry only a target and an age, every other field zero.
  // The crosspoints route on the target and arbitrate on the age, so this
  // keeps every route and conflict and leaves the solver far fewer bits.
  localparam logic [Width-1:0] BackgroundBits = {
    1'b0, {AgeWidth{1'b1}}, {QosWidth{1'b0}}, {NodeIdWidth{1'b1}}, TgtLsb'(0)
  };

  for (genvar d = 0; d < Devices; d++) begin : g_background
    always_comb begin
      if (rst_n && in_valid[d] && !in_flit[d][FirstMark] && !in_flit[d][SecondMark])
        assume ((in_flit[d] & ~BackgroundBits) == '0);
    end
  end

  // TRACKING
  // Nothing is duplicated, misrouted, altered or reordered.
  for (genvar d = 0; d < Devices; d++) begin : g_tracking
    always_comb begin
      if (rst_n) begin
        a_first_after_entry : assert (!first_leaves[d] || first_seen_q);
        a_first_once : assert (!first_leaves[d] || !first_done_q);
        a_first_target : assert (!first_leaves[d] || first_port_q[d]);
        a_first_unchanged : assert (!first_leaves[d] || without_age(out_flit[d]) == first_flit_q);
        a_second_after_entry : assert (!second_leaves[d] || second_seen_q);
        a_second_once : assert (!second_leaves[d] || !second_done_q);
        a_second_target : assert (!second_leaves[d] || first_port_q[d]);
        a_second_unchanged :
        assert (!second_leaves[d] || without_age(out_flit[d]) == second_flit_q);
        a_second_in_order : assert (!second_leaves[d] || first_done_q);
      end
    end
  end

  // DELIVERY
  // With live receivers a deliverable tracked flit reaches its port within the
  // bound, so nothing is lost.
  if (Check == CheckDelivery) begin : g_delivery
    always_comb begin
      if (rst_n) begin
        a_first_delivered :
        assert (!(first_seen_q && !first_done_q && first_port_q != '0
            && 32'(first_wait_q) >= DeliveryBound));
      end
    end
  end

  // REACH
  // The tracking proofs constrain the devices, so these covers show that
  // tracked flits do cross the mesh.
  logic first_far;
  assign first_far = first_source_q[DeviceWidth-1:2] == 2'd0 && first_port_q[Devices-1:12] != '0;

  logic [Devices-1:0] first_aged_leaves;

  for (genvar d = 0; d < Devices; d++) begin : g_aged
    assign first_aged_leaves[d] = first_leaves[d] && out_flit[d][AgeLsb+:AgeWidth] != '0;
  end

  if (Check == CheckReach) begin : g_reach
    always_comb begin
      if (rst_n) begin
        c_first_leaves : cover (first_leaves != '0);
        c_first_crosses : cover (first_leaves != '0 && first_far);
        c_second_leaves : cover (second_leaves != '0);
        c_first_aged : cover (first_aged_leaves != '0);
      end
    end
  end

endmodule
