// Memory side of the home slice.
module lse_hn_mem_side
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter node_id_t               NodeId     = '0,
    parameter int unsigned            Entries    = lse_pkg::TrackerEntries,
    parameter int unsigned            MemPorts   = 6,
    parameter logic        [5:0][6:0] MemIds     = '0,
    parameter int unsigned            VbEntries  = lse_hn_pkg::VbEntries,
    parameter int unsigned            LimitWidth = 7,
    parameter int unsigned            Slots      = Entries + VbEntries
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // the channels decode the valid flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  rsp_chan_t                                          rsp_in_q,
    input  dat_chan_t                                          dat_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  poison_t                                            dat_par_poison,
    input  logic                                               rsp_mem_comp,
    input  logic                                               dat_fill_head,
    input  logic                                               dat_snoop_head,
    input  logic                                               dat_wrdata_head,
    input  slot_t                                              dat_slot,
    input  resp_e                                              dat_resp,
    input  logic                                               atom_wr_head,
    output logic                                               data_in_ready,
    output resp_e      [     Entries-1:0]                      entry_wb_state,
    input  line_addr_t [     Entries-1:0]                      victim_line,
    input  entry_req_t [     Entries-1:0]                      unit_req,
    input  logic                                               slot_rd_valid,
    input  slot_t                                              slot_rd_slot,
    output logic       [BeatsPerLine-1:0][      DataWidth-1:0] slot_rd_data,
    output logic       [BeatsPerLine-1:0][GranulesPerBeat-1:0] slot_rd_poison,
    input  logic                                               copy_valid,
    input  slot_t                                              copy_slot,
    input  logic       [BeatsPerLine-1:0][      DataWidth-1:0] copy_data,
    input  logic       [BeatsPerLine-1:0][GranulesPerBeat-1:0] copy_poison,
    input  action_t                                            act,
    output logic       [     Entries-1:0]                      fill_done,
    output logic       [     Entries-1:0]                      wrdata_done,
    output logic       [       Slots-1:0]                      data_busy,
    output logic       [       Slots-1:0]                      mem_busy,
    output logic                                               vb_avail,
    output vb_t                                                vb_alloc_idx,
    output logic       [   VbEntries-1:0]                      vb_valid,
    output line_addr_t [   VbEntries-1:0]                      vb_line,
    output logic       [   VbEntries-1:0]                      vb_free,
    input  logic                                               vb_write_valid,
    input  vb_t                                                vb_write_idx,
    input  logic                                               vb_cancel_valid,
    input  vb_t                                                vb_cancel_idx,
    input  logic       [ MaxMemPorts-1:0][     LimitWidth-1:0] read_limit,
    input  logic       [ MaxMemPorts-1:0][     LimitWidth-1:0] write_limit,
    output logic       [ MaxMemPorts-1:0][     LimitWidth-1:0] reads_out,
    output logic       [ MaxMemPorts-1:0][     LimitWidth-1:0] writes_out,
    output logic                                               dat_out_valid,
    output dat_flit_t                                          dat_out_flit,
    input  logic                                               dat_out_ready,
    output logic                                               req_out_valid,
    output req_flit_t                                          req_out_flit,
    input  logic                                               req_out_ready,
    input  logic                                               evict_valid,
    input  line_addr_t                                         evict_line,
    input  logic                                               vb_alloc_next,
    input  cfg_req_t                                           sam_cfg_req,
    output cfg_rsp_t                                           sam_cfg_rsp
);

  logic     mem_data_start;
  slot_t    mem_data_slot;
  node_id_t mem_data_target;
  dbid_t    mem_data_dbid;
  logic     vb_mem_write_valid;
  vb_t      vb_mem_write_idx;

  // DATA SLOTS
  lse_hn_data #(
      .NodeId   (NodeId),
      .Entries  (Entries),
      .VbEntries(VbEntries)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .act(act),
      .entry_req(unit_req),
      .in_valid(dat_fill_head || dat_snoop_head || (dat_wrdata_head && !atom_wr_head)),
      .in_ready(data_in_ready),
      .in_slot(dat_slot),
      .in_beat(dat_head.flit.data_id),
      .in_data(dat_head.flit.data),
      .in_byte_en(dat_head.flit.byte_en),
      .in_poison  (dat_head.flit.poison | dat_par_poison |
                   ((dat_fill_head && dat_head.flit.resp_err != RESP_ERR_OK) ? '1 : '0)),
      .in_err(dat_fill_head && dat_head.flit.resp_err != RESP_ERR_OK),
      .in_fill(dat_fill_head),
      .in_wrdata(dat_wrdata_head),
      .in_resp(dat_resp),
      .fill_done(fill_done),
      .wrdata_done(wrdata_done),
      .wb_state(entry_wb_state),
      .mem_data_start(mem_data_start),
      .mem_data_slot(mem_data_slot),
      .mem_data_target(mem_data_target),
      .mem_data_dbid(mem_data_dbid),
      .busy(data_busy),
      .copy_valid(copy_valid),
      .copy_slot(copy_slot),
      .copy_data(copy_data),
      .copy_poison(copy_poison),
      .slot_rd_valid(slot_rd_valid),
      .slot_rd_slot(slot_rd_slot),
      .slot_rd_data(slot_rd_data),
      .slot_rd_poison(slot_rd_poison),
      .dat_valid(dat_out_valid),
      .dat_flit(dat_out_flit),
      .dat_ready(dat_out_ready)
  );

  // MEMORY REQUESTS
  lse_hn_mem #(
      .NodeId   (NodeId),
      .Entries  (Entries),
      .MemPorts (MemPorts),
      .MemIds   (MemIds),
      .VbEntries(VbEntries)
  ) u_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_read_limit (read_limit),
      .cfg_write_limit(write_limit),
      .sam_cfg_req    (sam_cfg_req),
      .sam_cfg_rsp    (sam_cfg_rsp),
      .act            (act),
      .entry_req      (unit_req),
      .vb_line        (vb_line),
      .vb_write_valid (vb_mem_write_valid),
      .vb_write_idx   (vb_mem_write_idx),
      .fill_done      (fill_done),
      .comp_valid     (rsp_mem_comp),
      .comp_slot      (slot_t'(rsp_in_q.flit.txn_id)),
      .comp_src       (rsp_in_q.flit.src_id),
      .comp_dbid      (rsp_in_q.flit.dbid),
      .mem_data_start (mem_data_start),
      .mem_data_slot  (mem_data_slot),
      .mem_data_target(mem_data_target),
      .mem_data_dbid  (mem_data_dbid),
      .busy           (mem_busy),
      .reads_out      (reads_out),
      .writes_out     (writes_out),
      .req_valid      (req_out_valid),
      .req_flit       (req_out_flit),
      .req_ready      (req_out_ready)
  );

  // VICTIM BUFFER
  lse_hn_vb #(
      .Entries  (Entries),
      .VbEntries(VbEntries)
  ) u_vb (
      .clk            (clk),
      .rst_n          (rst_n),
      .act            (act),
      .victim_line    (victim_line),
      .write_valid    (vb_write_valid),
      .write_idx      (vb_write_idx),
      .evict_valid    (evict_valid),
      .evict_line     (evict_line),
      .alloc_next     (vb_alloc_next),
      .cancel_valid   (vb_cancel_valid),
      .cancel_idx     (vb_cancel_idx),
      .slot_busy      (data_busy[Slots-1:Entries] | mem_busy[Slots-1:Entries]),
      .avail          (vb_avail),
      .alloc_idx      (vb_alloc_idx),
      .valid          (vb_valid),
      .line           (vb_line),
      .free           (vb_free),
      .mem_write_valid(vb_mem_write_valid),
      .mem_write_idx  (vb_mem_write_idx)
  );

endmodule
