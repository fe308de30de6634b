// Request part of the owed-response table, indexed by the fabric transaction ID.
module lse_cp_req_table
  import lse_pkg::*;
  import lse_cp_pkg::*;
#(
    parameter int unsigned Entries    = 64,
    parameter int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,

    input cp_time_t now,
    input cp_time_t timeout,
    input logic     isolated,

    // allocation at REQ commit
    output logic                        alloc_ready,
    output logic       [IndexWidth-1:0] alloc_index,
    input  logic                        alloc_valid,
    input  txn_id_t                     alloc_txn,
    input  req_class_t                  alloc_class,
    input  qos_t                        alloc_qos,
    input  logic                        alloc_exp_ack,

    // responses from the fabric
    input  logic                      rsp_update_valid,
    input  logic     [IndexWidth-1:0] rsp_update_index,
    input  rsp_op_e                   rsp_update_opcode,
    input  node_id_t                  rsp_update_home,
    input  dbid_t                     rsp_update_dbid,
    input  logic                      rsp_update_comp_ack,
    output txn_id_t                   rsp_lookup_txn,
    output logic                      rsp_lookup_exp_ack,

    input  logic                      dat_update_valid,
    input  logic     [IndexWidth-1:0] dat_update_index,
    input  logic                      dat_update_data_id,
    input  node_id_t                  dat_update_home,
    input  dbid_t                     dat_update_dbid,
    input  logic                      dat_update_comp_ack,
    output txn_id_t                   dat_lookup_txn,
    output logic                      dat_lookup_exp_ack,

    // CompAck and write data from the cluster
    input  logic                      ack_valid,
    input  logic     [IndexWidth-1:0] ack_index,
    output node_id_t                  ack_lookup_home,
    output dbid_t                     ack_lookup_dbid,

    input  logic                      write_valid,
    input  logic     [IndexWidth-1:0] write_index,
    input  logic                      write_data_id,
    input  logic                      write_with_ack,
    output node_id_t                  write_lookup_home,
    output dbid_t                     write_lookup_dbid,

    // proxy answers while isolated
    output logic     proxy_ack_valid,
    output node_id_t proxy_ack_home,
    output dbid_t    proxy_ack_dbid,
    output qos_t     proxy_ack_qos,
    input  logic     proxy_ack_sent,

    output logic     proxy_write_valid,
    output node_id_t proxy_write_home,
    output dbid_t    proxy_write_dbid,
    output qos_t     proxy_write_qos,
    output logic     proxy_write_copyback,
    output logic     proxy_write_data_id,
    input  logic     proxy_write_sent,

    // status
    output logic [IndexWidth:0] busy_count,
    output logic                empty,
    output logic                expired
);

  typedef struct packed {
    logic       busy;
    txn_id_t    cl_txn;
    req_class_t cls;
    qos_t       qos;
    logic       exp_ack;       // the request asked for a CompAck
    node_id_t   home;
    dbid_t      home_dbid;
    logic [1:0] data_beats;
    logic       comp_seen;
    logic       dbid_seen;
    logic       ack_owed;
    logic       ack_done;
    logic [1:0] write_beats;
    logic       receipt_seen;
    logic       retried;
    logic       armed;
    cp_time_t   deadline;
  } entry_t;

  entry_t [Entries-1:0] entry_q;
  entry_t [Entries-1:0] entry_d;
  logic [Entries-1:0] owed_now;
  logic [Entries-1:0] done;
  logic [Entries-1:0] free_mask;
  logic [Entries-1:0] free_rest;  // the same without the entry used this cycle
  logic [Entries-1:0] ack_need;
  logic [Entries-1:0] ack_rest;
  logic [Entries-1:0] write_need;
  logic [Entries-1:0] write_rest;
  logic [Entries-1:0] late;
  cp_time_t deadline_new;

  logic alloc_ready_q;
  logic [IndexWidth-1:0] alloc_index_q;
  logic proxy_ack_valid_q;
  logic [IndexWidth-1:0] proxy_ack_index_q;
  logic proxy_write_valid_q;
  logic [IndexWidth-1:0] proxy_write_index_q;

  // The helpers take a whole entry and read only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  // A CompAck is owed only once no CompData is half delivered. The second
  // beat of a forwarded CompData comes from the owner's port only after the
  // owner is isolated, and timing the CompAck from the first beat would
  // isolate the requester together with the owner.
  function automatic logic ack_pending(entry_t e);
    return e.busy && e.ack_owed && !e.ack_done && !(^e.data_beats);
  endfunction

  function automatic logic entry_owed(entry_t e);
    return ack_pending(e) || (e.busy && e.dbid_seen && e.write_beats != 2'b11);
  endfunction

  function automatic logic entry_done(entry_t e);
    logic data_ok;
    logic comp_ok;
    logic write_ok;
    logic ack_ok;
    logic receipt_ok;
    data_ok = !e.cls.expects_data || (e.data_beats == 2'b11);
    // CleanUnique may be completed by CompData instead of Comp
    comp_ok = !e.cls.expects_comp || e.comp_seen || (e.data_beats == 2'b11);
    write_ok = !e.cls.expects_dbid || (e.dbid_seen && e.write_beats == 2'b11);
    ack_ok = !e.ack_owed || e.ack_done;
    receipt_ok = !e.cls.expects_receipt || e.receipt_seen;
    return e.busy && (e.retried || (data_ok && comp_ok && write_ok && ack_ok && receipt_ok));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign deadline_new = now + timeout;

  // ENTRY UPDATE
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_d[i] = entry_q[i];
      if (done[i]) entry_d[i] = '0;

      if (alloc_valid && alloc_index == IndexWidth'(i)) begin
        entry_d[i] = '0;
        entry_d[i].busy = 1'b1;
        entry_d[i].cl_txn = alloc_txn;
        entry_d[i].cls = alloc_class;
        entry_d[i].qos = alloc_qos;
        entry_d[i].exp_ack = alloc_exp_ack;
      end

      if (rsp_update_valid && rsp_update_index == IndexWidth'(i) && entry_q[i].busy) begin
        case (rsp_update_opcode)
          RSP_COMP: entry_d[i].comp_seen = 1'b1;
          RSP_DBID_RESP: entry_d[i].dbid_seen = 1'b1;
          RSP_COMP_DBID_RESP: begin
            entry_d[i].comp_seen = 1'b1;
            entry_d[i].dbid_seen = 1'b1;
          end
          RSP_RETRY_ACK: entry_d[i].retried = 1'b1;
          RSP_READ_RECEIPT: entry_d[i].receipt_seen = 1'b1;
          default: ;
        endcase
        if (rsp_update_opcode inside {RSP_COMP, RSP_DBID_RESP, RSP_COMP_DBID_RESP}) begin
          entry_d[i].home = rsp_update_home;
          entry_d[i].home_dbid = rsp_update_dbid;
          if (rsp_update_comp_ack) entry_d[i].ack_owed = 1'b1;
          if (entry_q[i].exp_ack && rsp_update_opcode != RSP_DBID_RESP) begin
            entry_d[i].ack_owed = 1'b1;
          end
        end
      end

      if (dat_update_valid && dat_update_index == IndexWidth'(i) && entry_q[i].busy) begin
        entry_d[i].data_beats[dat_update_data_id] = 1'b1;
        if (!entry_q[i].dbid_seen) begin
          entry_d[i].home = dat_update_home;
          entry_d[i].home_dbid = dat_update_dbid;
        end
        if (dat_update_comp_ack || entry_q[i].exp_ack) entry_d[i].ack_owed = 1'b1;
      end

      if (ack_valid && ack_index == IndexWidth'(i)) entry_d[i].ack_done = 1'b1;
      if (proxy_ack_sent && proxy_ack_index_q == IndexWidth'(i)) entry_d[i].ack_done = 1'b1;

      if (write_valid && write_index == IndexWidth'(i)) begin
        entry_d[i].write_beats[write_data_id] = 1'b1;
        if (write_with_ack) entry_d[i].ack_done = 1'b1;
      end
      if (proxy_write_sent && proxy_write_index_q == IndexWidth'(i)) begin
        entry_d[i].write_beats[proxy_write_data_id] = 1'b1;
      end

      // timestamp each item as it becomes owed
      if (entry_owed(entry_d[i]) && !owed_now[i]) begin
        entry_d[i].armed = timeout != '0;
        entry_d[i].deadline = deadline_new;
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
      owed_now[i] = entry_owed(entry_q[i]);
      done[i] = entry_done(entry_q[i]);
      late[i] = owed_now[i] && entry_q[i].armed && (entry_q[i].deadline == now);
      free_mask[i] = !entry_q[i].busy;
      free_rest[i] = free_mask[i] && alloc_index != IndexWidth'(i);
      ack_need[i] = isolated && ack_pending(entry_q[i]);
      ack_rest[i] = ack_need[i] && proxy_ack_index_q != IndexWidth'(i);
      write_need[i] = isolated && entry_q[i].busy && entry_q[i].dbid_seen &&
          entry_q[i].write_beats != 2'b11;
      write_rest[i] = write_need[i] && proxy_write_index_q != IndexWidth'(i);
    end
  end

  function automatic logic [IndexWidth-1:0] first_set(logic [Entries-1:0] vector);
    logic [IndexWidth-1:0] index;
    index = '0;
    for (int i = Entries - 1; i >= 0; i--) if (vector[i]) index = IndexWidth'(i);
    return index;
  endfunction

  // Candidates are picked a cycle ahead, with the entry used this cycle masked
  // out. Both picks come from registers and the use only chooses between them,
  // because the use arrives late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ready_q <= 1'b0;
      alloc_index_q <= '0;
      proxy_ack_valid_q <= 1'b0;
      proxy_ack_index_q <= '0;
      proxy_write_valid_q <= 1'b0;
      proxy_write_index_q <= '0;
      expired <= 1'b0;
    end else begin
      alloc_ready_q <= alloc_valid ? |free_rest : |free_mask;
      alloc_index_q <= alloc_valid ? first_set(free_rest) : first_set(free_mask);
      proxy_ack_valid_q <= proxy_ack_sent ? |ack_rest : |ack_need;
      proxy_ack_index_q <= proxy_ack_sent ? first_set(ack_rest) : first_set(ack_need);
      proxy_write_valid_q <= proxy_write_sent ? |write_rest : |write_need;
      proxy_write_index_q <= proxy_write_sent ? first_set(write_rest) : first_set(write_need);
      expired <= |late;
    end
  end

  assign alloc_ready = alloc_ready_q;
  assign alloc_index = alloc_index_q;

  // READ PORTS
  assign rsp_lookup_txn = entry_q[rsp_update_index].cl_txn;
  assign dat_lookup_txn = entry_q[dat_update_index].cl_txn;
  assign rsp_lookup_exp_ack = entry_q[rsp_update_index].exp_ack;
  assign dat_lookup_exp_ack = entry_q[dat_update_index].exp_ack;
  assign ack_lookup_home = entry_q[ack_index].home;
  assign ack_lookup_dbid = entry_q[ack_index].home_dbid;
  assign write_lookup_home = entry_q[write_index].home;
  assign write_lookup_dbid = entry_q[write_index].home_dbid;

  // a candidate may have been answered by the cluster in the meantime
  assign proxy_ack_valid = proxy_ack_valid_q && isolated && ack_pending(entry_q[proxy_ack_index_q]);
  assign proxy_ack_home = entry_q[proxy_ack_index_q].home;
  assign proxy_ack_dbid = entry_q[proxy_ack_index_q].home_dbid;
  assign proxy_ack_qos = entry_q[proxy_ack_index_q].qos;

  assign proxy_write_valid = proxy_write_valid_q && isolated &&
      entry_q[proxy_write_index_q].dbid_seen && entry_q[proxy_write_index_q].write_beats != 2'b11;
  assign proxy_write_home = entry_q[proxy_write_index_q].home;
  assign proxy_write_dbid = entry_q[proxy_write_index_q].home_dbid;
  assign proxy_write_qos = entry_q[proxy_write_index_q].qos;
  assign proxy_write_copyback = entry_q[proxy_write_index_q].cls.copyback;
  assign proxy_write_data_id = entry_q[proxy_write_index_q].write_beats[0];

  // OCCUPANCY
  always_comb begin
    busy_count = '0;
    for (int i = 0; i < Entries; i++) busy_count = busy_count + (IndexWidth + 1)'(entry_q[i].busy);
  end

  assign empty = busy_count == '0;

endmodule
