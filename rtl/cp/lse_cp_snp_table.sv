// Snoop part of the owed-response table, indexed by the snoop ID seen by the cluster.
module lse_cp_snp_table
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter int unsigned Entries    = 32,
    parameter int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    input cp_time_t now,
    input cp_time_t timeout,
    input logic     isolated,

    // snoop sent to the cluster
    output logic alloc_ready,
    output logic [IndexWidth-1:0] alloc_index,
    input logic alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input snp_flit_t alloc_snoop,  // only the fields a proxy answer needs are kept
    /* verilator lint_on UNUSEDSIGNAL */

    // SnpResp and SnpRespFwded from the cluster
    input  logic                      rsp_valid,
    input  logic     [IndexWidth-1:0] rsp_index,
    input  logic                      rsp_forwarded,
    input  resp_e                     rsp_fwd_state,
    output node_id_t                  rsp_lookup_home,
    output txn_id_t                   rsp_lookup_txn,

    // SnpRespData beats from the cluster
    input  logic                      data_valid,
    input  logic     [IndexWidth-1:0] data_index,
    input  logic                      data_data_id,
    input  dat_op_e                   data_opcode,
    input  resp_e                     data_resp,
    input  resp_e                     data_fwd_state,
    output node_id_t                  data_lookup_home,
    output txn_id_t                   data_lookup_txn,

    // CompData beats forwarded to the requester
    input  logic                      fwd_valid,
    input  logic     [IndexWidth-1:0] fwd_index,
    input  logic                      fwd_data_id,
    input  resp_e                     fwd_resp,
    output node_id_t                  fwd_lookup_home,
    output txn_id_t                   fwd_lookup_txn,
    output node_id_t                  fwd_lookup_nid,
    output txn_id_t                   fwd_lookup_fwd_txn,

    // proxy answers while isolated
    output logic     proxy_rsp_valid,
    output node_id_t proxy_rsp_home,
    output txn_id_t  proxy_rsp_txn,
    output qos_t     proxy_rsp_qos,
    output logic     proxy_rsp_forwarded,
    output resp_e    proxy_rsp_fwd_state,
    input  logic     proxy_rsp_sent,

    output logic     proxy_data_valid,
    output logic     proxy_data_to_home,
    output logic     proxy_data_data_id,
    output dat_op_e  proxy_data_opcode,
    output resp_e    proxy_data_resp,
    output node_id_t proxy_data_home,
    output txn_id_t  proxy_data_txn,
    output node_id_t proxy_data_fwd_nid,
    output txn_id_t  proxy_data_fwd_txn,
    output qos_t     proxy_data_qos,
    input  logic     proxy_data_sent,

    output logic [IndexWidth:0] busy_count,
    output logic                empty,
    output logic                expired
);

  typedef struct packed {
    logic       busy;
    node_id_t   home;
    txn_id_t    home_txn;
    qos_t       qos;
    node_id_t   fwd_nid;
    txn_id_t    fwd_txn;
    logic       rsp_done;
    logic [1:0] rsp_beats;
    dat_op_e    rsp_opcode;
    resp_e      rsp_resp;
    logic       forwarded;
    logic [1:0] fwd_beats;
    resp_e      fwd_resp;
    logic       armed;
    cp_time_t   deadline;
  } entry_t;

  entry_t [Entries-1:0] entry_q;
  entry_t [Entries-1:0] entry_d;
  logic [Entries-1:0] done;
  logic [Entries-1:0] free_mask;
  logic [Entries-1:0] rsp_need;
  logic [Entries-1:0] data_need;
  logic [Entries-1:0] late;

  logic alloc_ready_q;
  logic [IndexWidth-1:0] alloc_index_q;
  logic proxy_rsp_valid_q;
  logic [IndexWidth-1:0] proxy_rsp_index_q;
  logic proxy_data_valid_q;
  logic [IndexWidth-1:0] proxy_data_index_q;

  // The helpers and the proxy view take whole entries and read only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic home_beat_missing(entry_t e);
    return e.rsp_beats != 2'b00 && e.rsp_beats != 2'b11;
  endfunction

  function automatic logic fwd_beat_missing(entry_t e);
    return (e.forwarded || e.fwd_beats != 2'b00) && e.fwd_beats != 2'b11;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ENTRY UPDATE
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_d[i] = entry_q[i];
      if (done[i]) entry_d[i] = '0;

      if (alloc_valid && alloc_index == IndexWidth'(i)) begin
        entry_d[i] = '0;
        entry_d[i].busy = 1'b1;
        entry_d[i].home = alloc_snoop.src_id;
        entry_d[i].home_txn = alloc_snoop.txn_id;
        entry_d[i].qos = alloc_snoop.qos;
        entry_d[i].fwd_nid = alloc_snoop.fwd_nid;
        entry_d[i].fwd_txn = alloc_snoop.fwd_txn_id;
        entry_d[i].armed = timeout != '0;
        entry_d[i].deadline = now + timeout;
      end

      if ((rsp_valid && rsp_index == IndexWidth'(i)) ||
          (proxy_rsp_sent && proxy_rsp_index_q == IndexWidth'(i))) begin
        entry_d[i].rsp_done = 1'b1;
      end
      if (rsp_valid && rsp_index == IndexWidth'(i) && rsp_forwarded) begin
        entry_d[i].forwarded = 1'b1;
        if (entry_q[i].fwd_beats == 2'b00) entry_d[i].fwd_resp = rsp_fwd_state;
      end
      if (proxy_rsp_sent && proxy_rsp_index_q == IndexWidth'(i) && proxy_rsp_forwarded) begin
        entry_d[i].forwarded = 1'b1;
      end

      if (data_valid && data_index == IndexWidth'(i)) begin
        entry_d[i].rsp_beats[data_data_id] = 1'b1;
        entry_d[i].rsp_opcode = data_opcode;
        entry_d[i].rsp_resp = data_resp;
        if (entry_q[i].rsp_beats[!data_data_id]) entry_d[i].rsp_done = 1'b1;
        if (data_opcode == DAT_SNP_RESP_DATA_FWDED) begin
          entry_d[i].forwarded = 1'b1;
          if (entry_q[i].fwd_beats == 2'b00) entry_d[i].fwd_resp = data_fwd_state;
        end
      end

      if (fwd_valid && fwd_index == IndexWidth'(i)) begin
        entry_d[i].fwd_beats[fwd_data_id] = 1'b1;
        entry_d[i].fwd_resp = fwd_resp;
      end

      if (proxy_data_sent && proxy_data_index_q == IndexWidth'(i)) begin
        if (proxy_data_to_home) begin
          entry_d[i].rsp_beats[proxy_data_data_id] = 1'b1;
          entry_d[i].rsp_done = 1'b1;
        end else begin
          entry_d[i].fwd_beats[proxy_data_data_id] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // STATUS VECTORS
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      done[i] = entry_q[i].busy && entry_q[i].rsp_done &&
          (!entry_q[i].forwarded || entry_q[i].fwd_beats == 2'b11);
      late[i] = entry_q[i].busy && entry_q[i].armed && (entry_q[i].deadline == now);
      free_mask[i] = !entry_q[i].busy && !(alloc_valid && alloc_index == IndexWidth'(i));
      rsp_need[i] = isolated && entry_q[i].busy && !entry_q[i].rsp_done &&
          entry_q[i].rsp_beats == 2'b00 && !(proxy_rsp_sent && proxy_rsp_index_q == IndexWidth'(i));
      data_need[i] = isolated && entry_q[i].busy &&
          (home_beat_missing(entry_q[i]) || fwd_beat_missing(entry_q[i])) &&
          !(proxy_data_sent && proxy_data_index_q == IndexWidth'(i));
    end
  end

  function automatic logic [IndexWidth-1:0] first_set(logic [Entries-1:0] vector);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int i = Entries - 1; i >= 0; i--) if (vector[i]) index = IndexWidth'(i);
    return index;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ready_q <= 1'b0;
      alloc_index_q <= '0;
      proxy_rsp_valid_q <= 1'b0;
      proxy_rsp_index_q <= '0;
      proxy_data_valid_q <= 1'b0;
      proxy_data_index_q <= '0;
      expired <= 1'b0;
    end else begin
      alloc_ready_q <= |free_mask;
      alloc_index_q <= first_set(free_mask);
      proxy_rsp_valid_q <= |rsp_need;
      proxy_rsp_index_q <= first_set(rsp_need);
      proxy_data_valid_q <= |data_need;
      proxy_data_index_q <= first_set(data_need);
      expired <= |late;
    end
  end

  assign alloc_ready = alloc_ready_q;
  assign alloc_index = alloc_index_q;

  // READ PORTS
  assign rsp_lookup_home = entry_q[rsp_index].home;
  assign rsp_lookup_txn = entry_q[rsp_index].home_txn;
  assign data_lookup_home = entry_q[data_index].home;
  assign data_lookup_txn = entry_q[data_index].home_txn;
  assign fwd_lookup_home = entry_q[fwd_index].home;
  assign fwd_lookup_txn = entry_q[fwd_index].home_txn;
  assign fwd_lookup_nid = entry_q[fwd_index].fwd_nid;
  assign fwd_lookup_fwd_txn = entry_q[fwd_index].fwd_txn;

  // PROXY
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t proxy_rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t proxy_data_entry;

  assign proxy_rsp_entry = entry_q[proxy_rsp_index_q];
  assign proxy_data_entry = entry_q[proxy_data_index_q];

  assign proxy_rsp_valid = proxy_rsp_valid_q && isolated && proxy_rsp_entry.busy &&
      !proxy_rsp_entry.rsp_done && proxy_rsp_entry.rsp_beats == 2'b00;
  assign proxy_rsp_home = proxy_rsp_entry.home;
  assign proxy_rsp_txn = proxy_rsp_entry.home_txn;
  assign proxy_rsp_qos = proxy_rsp_entry.qos;
  assign proxy_rsp_forwarded = proxy_rsp_entry.fwd_beats != 2'b00;
  assign proxy_rsp_fwd_state = proxy_rsp_entry.fwd_resp;

  // a half-sent snoop response is finished before the forwarded data
  logic proxy_data_fwd_missing;

  assign proxy_data_fwd_missing = fwd_beat_missing(proxy_data_entry);
  assign proxy_data_valid = proxy_data_valid_q && isolated && proxy_data_entry.busy &&
      (proxy_data_to_home || proxy_data_fwd_missing);
  assign proxy_data_to_home = home_beat_missing(proxy_data_entry);
  assign proxy_data_data_id = proxy_data_to_home ? proxy_data_entry.rsp_beats[0] :
      proxy_data_entry.fwd_beats[0];
  assign proxy_data_opcode = proxy_data_to_home ? proxy_data_entry.rsp_opcode : DAT_COMP_DATA;
  assign proxy_data_resp = proxy_data_to_home ? proxy_data_entry.rsp_resp :
      proxy_data_entry.fwd_resp;
  assign proxy_data_home = proxy_data_entry.home;
  assign proxy_data_txn = proxy_data_entry.home_txn;
  assign proxy_data_fwd_nid = proxy_data_entry.fwd_nid;
  assign proxy_data_fwd_txn = proxy_data_entry.fwd_txn;
  assign proxy_data_qos = proxy_data_entry.qos;

  // OCCUPANCY
  always_comb begin
    busy_count = '0;
    for (int i = 0; i < Entries; i++) busy_count = busy_count + (IndexWidth + 1)'(entry_q[i].busy);
  end

  assign empty = busy_count == '0;

endmodule
