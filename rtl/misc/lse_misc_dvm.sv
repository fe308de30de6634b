// DVM table of the misc node.
module lse_misc_dvm #(
    parameter lse_pkg::node_id_t NodeId = '0,
    parameter int unsigned Clusters = 4,
    parameter logic [15:0][6:0] ClusterIds = '0,
    localparam int unsigned ClusterIndexWidth = 4,
    localparam int unsigned NonSyncEntries = 4,
    localparam int unsigned Entries = NonSyncEntries + 1,
    localparam int unsigned EntryIndexWidth = 3,
    localparam int unsigned OwedWidth = 7
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic               [         Clusters-1:0] cp_mn_in_domain,
    // DVMOp hand-off from REQ ingress
    input  logic                                       req_dvm_take,
    input  logic                                       req_dvm_pcrd_return,
    input  logic                                       req_dvm_sync,
    input  logic                                       req_dvm_allow_retry,
    input  logic               [ClusterIndexWidth-1:0] req_dvm_cluster,
    input  lse_pkg::req_flit_t                         req_dvm_flit,
    output logic                                       dvm_req_accept,
    output logic                                       dvm_req_retry,
    // snoop responses
    input  lse_pkg::rsp_chan_t                         xp_dvm_rsp,
    // egress
    output logic                                       dvm_egress_snp_valid,
    output lse_pkg::snp_flit_t                         dvm_egress_snp,
    input  logic                                       egress_dvm_snp_ready,
    output logic                                       dvm_egress_comp_valid,
    output lse_pkg::rsp_flit_t                         dvm_egress_comp,
    input  logic                                       egress_dvm_comp_ready,
    output logic                                       dvm_egress_grant_valid,
    output lse_pkg::rsp_flit_t                         dvm_egress_grant,
    input  logic                                       egress_dvm_grant_ready,
    // status
    output logic               [                 31:0] dvm_status,
    output logic                                       dvm_stat_done
);

  import lse_pkg::*;

  localparam int unsigned SyncEntry = NonSyncEntries;
  localparam int unsigned CreditTypes = 2;  // 0 non-sync, 1 Sync
  localparam int unsigned ReservedWidth = 3;

  typedef enum logic [1:0] {
    EntryIdle,
    EntryWait,
    EntryBroadcast,
    EntryComp
  } entry_state_e;

  typedef struct packed {
    node_id_t src_id;
    txn_id_t  txn_id;
    qos_t     qos;
    pa_t      addr;
  } entry_info_t;

  entry_state_e [Entries-1:0] state_q;
  entry_info_t [Entries-1:0] info_q;
  logic [Entries-1:0][Clusters-1:0] to_send_q;
  logic [Entries-1:0][Clusters-1:0] pending_q;
  logic [NonSyncEntries-1:0] sync_wait_q;

  logic [NonSyncEntries-1:0] nonsync_idle;
  logic [NonSyncEntries-1:0] nonsync_collecting;
  logic [NonSyncEntries-1:0] alloc_nonsync_onehot;
  logic [Entries-1:0] alloc;
  logic [Entries-1:0] start_broadcast;
  logic [Entries-1:0] collected;
  logic [2:0] nonsync_active;
  logic sync_active;

  logic [CreditTypes-1:0][ReservedWidth-1:0] reserved_q;
  logic [CreditTypes-1:0][Clusters-1:0][OwedWidth-1:0] owed_q;
  logic [CreditTypes-1:0][Clusters-1:0] owed_nonzero;
  logic [CreditTypes-1:0] owed_any;
  logic [CreditTypes-1:0] free_slot;
  logic take_type;
  logic return_type;
  logic retry;
  logic accept;
  logic accept_reserved;

  // Only the identity and payload of a DVMOp are kept.
  logic unused_flit;
  assign unused_flit = ^req_dvm_flit;

  // OCCUPANCY
  always_comb begin
    nonsync_active = '0;
    for (int unsigned e = 0; e < NonSyncEntries; e++) begin
      nonsync_idle[e] = (state_q[e] == EntryIdle);
      nonsync_collecting[e] = (state_q[e] == EntryBroadcast);
      nonsync_active = nonsync_active + 3'(state_q[e] != EntryIdle);
    end
  end

  assign sync_active  = (state_q[SyncEntry] != EntryIdle);

  // A slot is free for a new request when it is neither busy nor held for a
  // requester that was granted a protocol credit.
  assign free_slot[0] = (3'(nonsync_active) + reserved_q[0]) < 3'(NonSyncEntries);
  assign free_slot[1] = (3'(sync_active) + reserved_q[1]) < 3'd1;

  always_comb begin
    for (int unsigned t = 0; t < CreditTypes; t++) begin
      for (int unsigned c = 0; c < Clusters; c++) owed_nonzero[t][c] = (owed_q[t][c] != '0);
      owed_any[t] = |owed_nonzero[t];
    end
  end

  // ADMISSION
  // A new DVMOp is accepted only while nobody waits for a credit of its type,
  // so a retried requester cannot starve. One sent with a credit uses the
  // reservation made when the PCrdGrant left.
  assign take_type = req_dvm_sync;
  assign return_type = req_dvm_flit.pcrd_type[0];
  assign accept_reserved = !req_dvm_allow_retry && (reserved_q[take_type] != '0);
  assign accept = accept_reserved || (free_slot[take_type] && !owed_any[take_type]);
  assign retry = !accept && req_dvm_allow_retry;
  assign dvm_req_accept = accept;
  assign dvm_req_retry = retry;

  assign alloc_nonsync_onehot = nonsync_idle & (~nonsync_idle + 1'b1);

  always_comb begin
    alloc = '0;
    if (req_dvm_take && accept) begin
      if (req_dvm_sync) alloc[SyncEntry] = 1'b1;
      else alloc[NonSyncEntries-1:0] = alloc_nonsync_onehot;
    end
  end

  // ENTRY STATE
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      collected[e] = (state_q[e] == EntryBroadcast) && (to_send_q[e] == '0) && (pending_q[e] == '0);
    end
    start_broadcast = '0;
    start_broadcast[NonSyncEntries-1:0] = alloc[NonSyncEntries-1:0];
    start_broadcast[SyncEntry] = (state_q[SyncEntry] == EntryWait) && (sync_wait_q == '0);
  end

  logic [Entries-1:0] snoop_grant;
  logic [Entries-1:0] snoop_request;
  logic [Entries-1:0] comp_grant;
  logic [Entries-1:0] comp_request;
  logic [Clusters-1:0] send_vector;
  logic [Clusters-1:0] send_onehot;
  logic [EntryIndexWidth-1:0] snoop_entry;
  logic [ClusterIndexWidth-1:0] snoop_cluster;
  logic snoop_fire;
  logic comp_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {Entries{EntryIdle}};
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (alloc[e]) state_q[e] <= (e == SyncEntry) ? EntryWait : EntryBroadcast;
        else if (start_broadcast[e]) state_q[e] <= EntryBroadcast;
        else if (collected[e]) state_q[e] <= EntryComp;
        else if (comp_fire && comp_grant[e]) state_q[e] <= EntryIdle;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (alloc[e]) begin
        info_q[e].src_id <= req_dvm_flit.src_id;
        info_q[e].txn_id <= req_dvm_flit.txn_id;
        info_q[e].qos <= req_dvm_flit.qos;
        info_q[e].addr <= req_dvm_flit.addr;
      end
    end
  end

  // SYNC ORDERING
  // A Sync waits for every non-sync that was still collecting responses when
  // it arrived. Later non-syncs do not hold it back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_wait_q <= '0;
    end else if (alloc[SyncEntry]) begin
      sync_wait_q <= nonsync_collecting & ~collected[NonSyncEntries-1:0];
    end else begin
      sync_wait_q <= sync_wait_q & ~collected[NonSyncEntries-1:0];
    end
  end

  // SNOOP BROADCAST
  // The domain is sampled when an entry starts its broadcast. A cluster that
  // leaves later is answered by its port's proxy.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      snoop_request[e] = (state_q[e] == EntryBroadcast) && (to_send_q[e] != '0);
    end
  end

  lse_arb_rr #(
      .Requesters(Entries)
  ) u_snoop_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(snoop_request),
      .grant(snoop_grant),
      .advance(snoop_fire)
  );

  entry_info_t snoop_info;
  entry_info_t comp_info;
  logic unused_info;

  // A snoop carries the payload, a Comp the requester's identity.
  assign unused_info = ^{snoop_info.src_id, snoop_info.txn_id, comp_info.addr};

  always_comb begin
    send_vector = '0;
    snoop_entry = '0;
    snoop_info  = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (snoop_grant[e]) begin
        send_vector = to_send_q[e];
        snoop_entry = EntryIndexWidth'(e);
        snoop_info  = info_q[e];
      end
    end
    send_onehot   = send_vector & (~send_vector + 1'b1);
    snoop_cluster = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (send_onehot[c]) snoop_cluster = ClusterIndexWidth'(c);
    end
  end

  assign dvm_egress_snp_valid = |snoop_request;
  assign snoop_fire = dvm_egress_snp_valid && egress_dvm_snp_ready;

  always_comb begin
    dvm_egress_snp = '0;
    dvm_egress_snp.qos = snoop_info.qos;
    dvm_egress_snp.tgt_id = ClusterIds[snoop_cluster];
    dvm_egress_snp.src_id = NodeId;
    dvm_egress_snp.txn_id = txn_id_t'(snoop_entry);
    dvm_egress_snp.opcode = SNP_DVM_OP;
    dvm_egress_snp.addr = snoop_info.addr;
  end

  // RESPONSE COLLECTION
  // The response is decoded in one cycle and applied in the next.
  logic [ Entries-1:0] rsp_entry_onehot_q;
  logic [Clusters-1:0] rsp_cluster_onehot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_entry_onehot_q   <= '0;
      rsp_cluster_onehot_q <= '0;
    end else begin
      rsp_entry_onehot_q   <= '0;
      rsp_cluster_onehot_q <= '0;
      if (xp_dvm_rsp.valid && (xp_dvm_rsp.flit.opcode == RSP_SNP_RESP)) begin
        for (int unsigned e = 0; e < Entries; e++) begin
          rsp_entry_onehot_q[e] <= (xp_dvm_rsp.flit.txn_id == txn_id_t'(e));
        end
        for (int unsigned c = 0; c < Clusters; c++) begin
          rsp_cluster_onehot_q[c] <= (xp_dvm_rsp.flit.src_id == ClusterIds[c]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_send_q <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (start_broadcast[e]) begin
          to_send_q[e] <= cp_mn_in_domain;
          pending_q[e] <= cp_mn_in_domain;
        end else begin
          if (snoop_fire && snoop_grant[e]) to_send_q[e] <= to_send_q[e] & ~send_onehot;
          if (rsp_entry_onehot_q[e]) pending_q[e] <= pending_q[e] & ~rsp_cluster_onehot_q;
        end
      end
    end
  end

  // COMPLETION
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) comp_request[e] = (state_q[e] == EntryComp);
  end

  lse_arb_rr #(
      .Requesters(Entries)
  ) u_comp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(comp_request),
      .grant(comp_grant),
      .advance(comp_fire)
  );

  always_comb begin
    comp_info = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (comp_grant[e]) comp_info = info_q[e];
    end
  end

  assign dvm_egress_comp_valid = |comp_request;
  assign comp_fire = dvm_egress_comp_valid && egress_dvm_comp_ready;
  assign dvm_stat_done = comp_fire;

  always_comb begin
    dvm_egress_comp = '0;
    dvm_egress_comp.qos = comp_info.qos;
    dvm_egress_comp.tgt_id = comp_info.src_id;
    dvm_egress_comp.src_id = NodeId;
    dvm_egress_comp.txn_id = comp_info.txn_id;
    dvm_egress_comp.opcode = RSP_COMP;
    dvm_egress_comp.resp_err = RESP_ERR_OK;
    dvm_egress_comp.resp = RESP_I;
  end

  // PROTOCOL CREDITS
  // One PCrdGrant is prepared at a time. Preparing it reserves a slot, so the
  // reservation is in place before the grant reaches the requester.
  logic [CreditTypes-1:0][Clusters-1:0] grant_pick;
  logic [CreditTypes-1:0] grant_eligible;
  logic grant_valid_q;
  pcrd_type_t grant_type_q;
  node_id_t grant_tgt_q;
  logic grant_prepare;
  logic grant_prepare_type;
  logic [Clusters-1:0] grant_pick_onehot;
  logic grant_fire;
  logic [ClusterIndexWidth-1:0] grant_cluster;

  assign grant_eligible = free_slot & owed_any;

  for (genvar t = 0; t < CreditTypes; t++) begin : g_grant_arb
    lse_arb_rr #(
        .Requesters(Clusters)
    ) u_grant_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(owed_nonzero[t]),
        .grant(grant_pick[t]),
        .advance(grant_prepare && (grant_prepare_type == 1'(t)))
    );
  end

  // Sync credits go first because a Sync slot frees less often.
  assign grant_prepare = !grant_valid_q && (grant_eligible != '0);
  assign grant_prepare_type = grant_eligible[1];
  assign grant_pick_onehot = grant_pick[grant_prepare_type];

  always_comb begin
    grant_cluster = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      if (grant_pick_onehot[c]) grant_cluster = ClusterIndexWidth'(c);
    end
  end

  assign grant_fire = grant_valid_q && egress_dvm_grant_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_type_q  <= '0;
      grant_tgt_q   <= '0;
    end else if (grant_prepare) begin
      grant_valid_q <= 1'b1;
      grant_type_q  <= pcrd_type_t'(grant_prepare_type);
      grant_tgt_q   <= ClusterIds[grant_cluster];
    end else if (grant_fire) begin
      grant_valid_q <= 1'b0;
    end
  end

  assign dvm_egress_grant_valid = grant_valid_q;

  always_comb begin
    dvm_egress_grant = '0;
    dvm_egress_grant.tgt_id = grant_tgt_q;
    dvm_egress_grant.src_id = NodeId;
    dvm_egress_grant.opcode = RSP_PCRD_GRANT;
    dvm_egress_grant.pcrd_type = grant_type_q;
  end

  // OWED GRANTS AND RESERVATIONS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int unsigned t = 0; t < CreditTypes; t++) begin
        for (int unsigned c = 0; c < Clusters; c++) begin
          logic inc;
          logic dec;
          inc = req_dvm_take && retry && (take_type == 1'(t)) && (req_dvm_cluster == ClusterIndexWidth'(c));
          dec = grant_prepare && (grant_prepare_type == 1'(t)) && grant_pick[t][c];
          if (inc && !dec) owed_q[t][c] <= owed_q[t][c] + 1'b1;
          else if (dec && !inc) owed_q[t][c] <= owed_q[t][c] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned t = 0; t < CreditTypes; t++) begin
        logic inc;
        logic dec;
        inc = grant_prepare && (grant_prepare_type == 1'(t));
        dec = (reserved_q[t] != '0)
            && ((req_dvm_take && accept_reserved && (take_type == 1'(t)))
                || (req_dvm_pcrd_return && (return_type == 1'(t))));
        if (inc && !dec) reserved_q[t] <= reserved_q[t] + 1'b1;
        else if (dec && !inc) reserved_q[t] <= reserved_q[t] - 1'b1;
      end
    end
  end

  // STATUS
  assign dvm_status = {
    16'b0, 3'b0, reserved_q[1][0], 1'b0, reserved_q[0], 3'b0, sync_active, 1'b0, nonsync_active
  };

endmodule
