// Memory requests of the home slice.
module lse_hn_mem
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned Entries = 64,
    parameter int unsigned MemPorts = 6,
    parameter logic [MaxMemPorts-1:0][NodeIdWidth-1:0] MemIds = '0,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries,
    localparam int unsigned Slots = Entries + VbEntries,
    localparam int unsigned LimitWidth = 7
) (
    input logic clk,
    input logic rst_n,

    input logic [MaxMemPorts-1:0][LimitWidth-1:0] cfg_read_limit,
    input logic [MaxMemPorts-1:0][LimitWidth-1:0] cfg_write_limit,
    input cfg_req_t sam_cfg_req,
    output cfg_rsp_t sam_cfg_rsp,

    input action_t                    act,
    input entry_req_t [  Entries-1:0] entry_req,
    input line_addr_t [VbEntries-1:0] vb_line,
    input logic                       vb_write_valid,
    input vb_t                        vb_write_idx,
    input logic       [  Entries-1:0] fill_done,

    // CompDBIDResp from a memory port
    input logic     comp_valid,
    input slot_t    comp_slot,
    input node_id_t comp_src,
    input dbid_t    comp_dbid,

    output logic     mem_data_start,
    output slot_t    mem_data_slot,
    output node_id_t mem_data_target,
    output dbid_t    mem_data_dbid,

    output logic [Slots-1:0] busy,
    output logic [MaxMemPorts-1:0][LimitWidth-1:0] reads_out,
    output logic [MaxMemPorts-1:0][LimitWidth-1:0] writes_out,

    // REQ egress
    output logic      req_valid,
    output req_flit_t req_flit,
    input  logic      req_ready
);

  localparam int unsigned PortWidth = 3;
  localparam int unsigned JobStages = 3;  // pick register and the two map stages

  // JOBS
  logic       [Entries-1:0]                rd_todo_q;
  logic       [Entries-1:0]                rd_wait_q;
  logic       [  Slots-1:0]                wr_todo_q;
  logic       [  Slots-1:0]                wr_wait_q;
  logic       [  Slots-1:0]                picked_q;
  logic       [  Slots-1:0][PortWidth-1:0] port_q;

  // JOB CHOICE
  // Reads and writes have their own arbiters and take turns. Both request
  // vectors are registered with the job picked in the same cycle already
  // removed, so each arbiter starts from a flop.
  logic       [Entries-1:0]                rd_req_q;
  logic       [  Slots-1:0]                wr_req_q;
  logic       [Entries-1:0]                rd_grant;
  logic       [  Slots-1:0]                wr_grant;
  logic                                    rd_any;
  logic                                    wr_any;
  logic                                    write_turn_q;
  logic                                    pick_valid;
  logic                                    pick_write;
  slot_t                                   pick_slot;
  entry_t                                  rd_slot;
  slot_t                                   wr_slot;
  line_addr_t                              rd_line;
  line_addr_t                              wr_line;
  qos_t                                    rd_qos;
  qos_t                                    wr_qos;

  assign rd_any     = rd_req_q != '0;
  assign wr_any     = wr_req_q != '0;
  assign pick_valid = rd_any || wr_any;
  assign pick_write = wr_any && (!rd_any || write_turn_q);

  lse_arb_rr #(
      .Requesters(Entries)
  ) u_rd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rd_req_q),
      .grant  (rd_grant),
      .advance(pick_valid && !pick_write)
  );

  lse_arb_rr #(
      .Requesters(Slots)
  ) u_wr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (wr_req_q),
      .grant  (wr_grant),
      .advance(pick_write)
  );

  // The grants are one-hot, so the slot number, line and QoS are ORed over the
  // granted requester instead of being encoded and then looked up.
  always_comb begin
    rd_slot = '0;
    wr_slot = '0;
    rd_line = '0;
    wr_line = '0;
    rd_qos  = '0;
    wr_qos  = '0;
    for (int e = 0; e < Entries; e++) begin
      if (rd_grant[e]) begin
        rd_slot = rd_slot | entry_t'(e);
        rd_line = rd_line | entry_req[e].line;
        rd_qos  = rd_qos | entry_req[e].qos;
      end
      if (wr_grant[e]) begin
        wr_slot = wr_slot | slot_t'(e);
        wr_line = wr_line | entry_req[e].line;
        wr_qos  = wr_qos | entry_req[e].qos;
      end
    end
    for (int v = 0; v < VbEntries; v++) begin
      if (wr_grant[Entries+v]) begin
        wr_slot = wr_slot | slot_t'(Entries + v);
        wr_line = wr_line | vb_line[v];
      end
    end
    pick_slot = pick_write ? wr_slot : slot_t'(rd_slot);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_turn_q <= 1'b0;
    else if (pick_valid) write_turn_q <= !pick_write;
  end

  // ADDRESS MAP
  // The pick is registered before the map's two stages, so the stripe fold
  // starts from a flop and not from the arbiters.
  typedef struct packed {
    logic       valid;
    logic       write;
    slot_t      slot;
    line_addr_t line;
    qos_t       qos;
  } job_t;

  job_t                     job0;
  job_t     [JobStages-1:0] job_q;
  job_t                     job_last;
  logic                     sam_valid;
  node_id_t                 sam_target;
  logic     [PortWidth-1:0] sam_port;
  logic                     sam_port_valid;

  always_comb begin
    job0       = '0;
    job0.valid = pick_valid;
    job0.write = pick_write;
    job0.slot  = pick_slot;
    job0.line  = pick_write ? wr_line : rd_line;
    job0.qos   = pick_write ? wr_qos : rd_qos;
  end

  lse_hn_sam #(
      .MemPorts(MemPorts),
      .MemIds  (MemIds)
  ) u_sam (
      .clk              (clk),
      .rst_n            (rst_n),
      .hn_sam_cfg       (sam_cfg_req),
      .sam_hn_cfg       (sam_cfg_rsp),
      .hn_sam_valid     (job_q[0].valid),
      .hn_sam_addr      ({job_q[0].line, LineOffsetWidth'(0)}),
      .hn_sam_advance   (1'b1),
      .sam_hn_valid     (sam_valid),
      .sam_hn_target    (sam_target),
      .sam_hn_port      (sam_port),
      .sam_hn_port_valid(sam_port_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_q <= '0;
    else job_q <= {job_q[JobStages-2:0], job0};
  end

  assign job_last = job_q[JobStages-1];

  // LIMITS AND ISSUE
  // A job over its port's limit goes back to its todo bit and is picked again.
  logic [MaxMemPorts-1:0][LimitWidth-1:0] rd_count_q;
  logic [MaxMemPorts-1:0][LimitWidth-1:0] wr_count_q;
  logic                                   fits;
  logic                                   comp_wait;
  logic                                   issue;
  logic [  PortWidth-1:0]                 issue_port;

  assign issue_port = sam_port_valid ? sam_port : '0;
  assign comp_wait  = 32'(comp_slot) < Slots && wr_wait_q[comp_slot];

  // A read may take the place of a fill that lowers its port's count in the
  // same cycle, so the registered fill costs no cycle of the read loop.
  logic [MaxMemPorts-1:0] rd_fill_drop;
  logic [MaxMemPorts-1:0] rd_room;
  logic [MaxMemPorts-1:0] wr_room;

  always_comb begin
    for (int p = 0; p < MaxMemPorts; p++) begin
      rd_room[p] = (rd_count_q[p] < cfg_read_limit[p]) ||
          (rd_fill_drop[p] && rd_count_q[p] == cfg_read_limit[p]);
      wr_room[p] = wr_count_q[p] < cfg_write_limit[p];
    end
    fits = 1'b0;
    if (issue_port < PortWidth'(MaxMemPorts)) begin
      fits = job_last.write ? wr_room[issue_port] : rd_room[issue_port];
    end
  end
  assign issue = job_last.valid && sam_valid && fits && (!req_valid || req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_flit  <= '0;
    end else if (!req_valid || req_ready) begin
      req_valid <= issue;
      if (issue) begin
        req_flit                    <= '0;
        req_flit.qos                <= job_last.qos;
        req_flit.tgt_id             <= sam_target;
        req_flit.src_id             <= NodeId;
        req_flit.txn_id             <= txn_id_t'(job_last.slot);
        req_flit.opcode             <= job_last.write ? REQ_WRITE_NO_SNP_FULL : REQ_READ_NO_SNP;
        req_flit.addr               <= {job_last.line, LineOffsetWidth'(0)};
        req_flit.size               <= 3'd6;
        req_flit.mem_attr.cacheable <= 1'b1;
      end
    end
  end

  // STATE
  // The last fill beat comes late from the DAT queue, so it is registered
  // before its port count is lowered.
  logic   [Entries-1:0] fill_done_q;
  entry_t               fill_entry;
  logic                 fill_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_done_q <= '0;
    else fill_done_q <= fill_done;
  end

  always_comb begin
    fill_any   = 1'b0;
    fill_entry = '0;
    for (int e = 0; e < Entries; e++) begin
      if (fill_done_q[e]) begin
        fill_any   = 1'b1;
        fill_entry = entry_t'(e);
      end
    end
    for (int p = 0; p < MaxMemPorts; p++) begin
      rd_fill_drop[p] = fill_any && port_q[fill_entry] == PortWidth'(p);
    end
  end

  logic [Entries-1:0] rd_todo_d;
  logic [Entries-1:0] rd_wait_d;
  logic [  Slots-1:0] wr_todo_d;
  logic [  Slots-1:0] wr_wait_d;
  logic [  Slots-1:0] picked_d;

  always_comb begin
    rd_todo_d = rd_todo_q;
    rd_wait_d = rd_wait_q;
    wr_todo_d = wr_todo_q;
    wr_wait_d = wr_wait_q;
    picked_d  = picked_q;
    if (job_last.valid) begin
      picked_d[job_last.slot] = 1'b0;
      if (issue) begin
        if (job_last.write) begin
          wr_todo_d[job_last.slot] = 1'b0;
          wr_wait_d[job_last.slot] = 1'b1;
        end else begin
          rd_todo_d[entry_t'(job_last.slot)] = 1'b0;
          rd_wait_d[entry_t'(job_last.slot)] = 1'b1;
        end
      end
    end
    if (fill_any) rd_wait_d[fill_entry] = 1'b0;
    if (comp_valid) wr_wait_d[comp_slot] = 1'b0;
    if (act.valid && act.fill) rd_todo_d[act.entry] = 1'b1;
    if (act.valid && act.memwr) wr_todo_d[slot_t'(act.entry)] = 1'b1;
    if (vb_write_valid) wr_todo_d[slot_t'(Entries)+slot_t'(vb_write_idx)] = 1'b1;
  end

  logic [Slots-1:0] picked_next;

  always_comb begin
    picked_next = picked_d;
    if (pick_write) picked_next = picked_next | wr_grant;
    else if (pick_valid) picked_next = picked_next | Slots'(rd_grant);
  end

  // The pick of this cycle is masked with the grant vectors, which arrive
  // late, so only the last AND sits behind the arbiters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_todo_q  <= '0;
      rd_wait_q  <= '0;
      wr_todo_q  <= '0;
      wr_wait_q  <= '0;
      picked_q   <= '0;
      rd_req_q   <= '0;
      wr_req_q   <= '0;
      port_q     <= '0;
      rd_count_q <= '0;
      wr_count_q <= '0;
    end else begin
      rd_todo_q <= rd_todo_d;
      rd_wait_q <= rd_wait_d;
      wr_todo_q <= wr_todo_d;
      wr_wait_q <= wr_wait_d;
      picked_q  <= picked_next;
      rd_req_q  <= rd_todo_d & ~picked_next[Entries-1:0];
      wr_req_q  <= wr_todo_d & ~picked_next;
      if (issue) port_q[job_last.slot] <= issue_port;
      for (int p = 0; p < MaxMemPorts; p++) begin
        rd_count_q[p] <= rd_count_q[p]
            + LimitWidth'(issue && !job_last.write && issue_port == PortWidth'(p))
            - LimitWidth'(rd_fill_drop[p]);
        wr_count_q[p] <= wr_count_q[p]
            + LimitWidth'(issue && job_last.write && issue_port == PortWidth'(p))
            - LimitWidth'(comp_valid && comp_wait && (32'(comp_slot) < Slots &&
                          port_q[comp_slot] == PortWidth'(p)));
      end
    end
  end

  assign mem_data_start  = comp_valid && comp_wait;
  assign mem_data_slot   = comp_slot;
  assign mem_data_target = comp_src;
  assign mem_data_dbid   = comp_dbid;

  always_comb begin
    busy = wr_todo_q | wr_wait_q;
    for (int e = 0; e < Entries; e++) if (rd_todo_q[e] || rd_wait_q[e]) busy[e] = 1'b1;
  end

  assign reads_out  = rd_count_q;
  assign writes_out = wr_count_q;

endmodule
