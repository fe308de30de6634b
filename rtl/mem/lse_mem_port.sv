// Memory port that turns the homes' ReadNoSnp and WriteNoSnp requests into AXI4 accesses.
module lse_mem_port
  import lse_pkg::*;
#(
    parameter node_id_t NodeId = '0,
    parameter int unsigned ReadSlots = 64,
    parameter int unsigned WriteRequests = 48,
    parameter int unsigned WriteBuffers = 16,
    parameter int unsigned WriteSlots = 32,
    parameter int unsigned ReqDepth = 8,
    parameter int unsigned DatDepth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic noc_ready,

    // device port
    output req_chan_t mp_xp_req,
    input  logic      xp_mp_req_crd,
    input  req_chan_t xp_mp_req,
    output logic      mp_xp_req_crd,
    output rsp_chan_t mp_xp_rsp,
    input  logic      xp_mp_rsp_crd,
    input  rsp_chan_t xp_mp_rsp,
    output logic      mp_xp_rsp_crd,
    output snp_chan_t mp_xp_snp,
    input  logic      xp_mp_snp_crd,
    input  snp_chan_t xp_mp_snp,
    output logic      mp_xp_snp_crd,
    output dat_chan_t mp_xp_dat,
    input  logic      xp_mp_dat_crd,
    input  dat_chan_t xp_mp_dat,
    output logic      mp_xp_dat_crd,

    // configuration
    input  cfg_req_t xp_mp_cfg,
    output cfg_rsp_t mp_xp_cfg,
    output ras_irq_t mp_misc_irq,

    // AXI4 manager
    output axi_ax_t mp_mem_aw,
    output logic    mp_mem_awvalid,
    input  logic    mem_mp_awready,
    output axi_w_t  mp_mem_w,
    output logic    mp_mem_wvalid,
    input  logic    mem_mp_wready,
    input  axi_b_t  mem_mp_b,
    input  logic    mem_mp_bvalid,
    output logic    mp_mem_bready,
    output axi_ax_t mp_mem_ar,
    output logic    mp_mem_arvalid,
    input  logic    mem_mp_arready,
    input  axi_r_t  mem_mp_r,
    input  logic    mem_mp_rvalid,
    output logic    mp_mem_rready
);

  localparam int unsigned ReadIndexWidth = $clog2(ReadSlots);
  localparam int unsigned RequestIndexWidth = $clog2(WriteRequests);
  localparam int unsigned SlotIndexWidth = $clog2(WriteSlots);
  localparam int unsigned WaitIndexWidth =
      (RequestIndexWidth > SlotIndexWidth) ? RequestIndexWidth : SlotIndexWidth;

  // error sources of the page record
  localparam int unsigned ErrHeader = 0;
  localparam int unsigned ErrData = 1;
  localparam int unsigned ErrRead = 2;
  localparam int unsigned ErrWrite = 3;
  localparam int unsigned ErrProtocol = 4;
  localparam int unsigned ErrSources = 5;

  // UNUSED CHANNELS
  // The port only answers, so it sends no REQ or SNP and takes no RSP or SNP.
  assign mp_xp_req = '0;
  assign mp_xp_snp = '0;
  assign mp_xp_rsp_crd = 1'b0;
  assign mp_xp_snp_crd = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{xp_mp_req_crd, xp_mp_rsp, xp_mp_snp_crd, xp_mp_snp};

  // REQ INGRESS
  logic req_fifo_ready;
  logic req_fifo_valid;
  req_flit_t req_fifo_flit;
  logic req_fifo_pop;
  logic req_bypass;
  logic dec_free;
  logic [$clog2(ReqDepth+1)-1:0] req_fifo_count;

  lse_credit_grant #(
      .Depth(ReqDepth)
  ) u_req_grant (
      .clk(clk),
      .rst_n(rst_n),
      .grant_enable(noc_ready),
      .slot_freed(req_fifo_pop || req_bypass),
      .crd_pulse(mp_xp_req_crd)
  );

  lse_fifo #(
      .Width(ReqFlitWidth),
      .Depth(ReqDepth)
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(xp_mp_req.valid && !req_bypass),
      .wr_data(xp_mp_req.flit),
      .wr_ready(req_fifo_ready),
      .rd_valid(req_fifo_valid),
      .rd_data(req_fifo_flit),
      .rd_ready(req_fifo_pop),
      .count(req_fifo_count)
  );

  // DECODE REGISTER
  logic dec_valid_q;
  req_flit_t dec_q;
  logic dec_is_read;
  logic dec_is_write;
  logic dec_done;
  logic dec_hdr_bad;
  logic rd_dec_ready;
  logic wr_dec_ready;
  logic dec_rd_alloc;
  logic dec_wr_alloc;
  line_addr_t dec_line;

  assign dec_is_read = (dec_q.opcode == REQ_READ_NO_SNP);
  assign dec_is_write = (dec_q.opcode == REQ_WRITE_NO_SNP_FULL) ||
      (dec_q.opcode == REQ_WRITE_NO_SNP_PTL);
  assign dec_line = dec_q.addr[PaWidth-1:LineOffsetWidth];
  assign dec_rd_alloc = dec_valid_q && dec_is_read && rd_dec_ready;
  assign dec_wr_alloc = dec_valid_q && dec_is_write && wr_dec_ready;
  assign dec_done = dec_rd_alloc || dec_wr_alloc || (dec_valid_q && !dec_is_read && !dec_is_write);
  assign dec_free = !dec_valid_q || dec_done;
  assign req_fifo_pop = req_fifo_valid && dec_free;
  assign dec_hdr_bad = (dec_q.hdr_par != req_hdr_parity(dec_q));

  // A request that finds the queue empty and the decode register free goes
  // straight into the register. Its credit goes back at once, because it never
  // took a queue place.
  assign req_bypass = xp_mp_req.valid && !req_fifo_valid && dec_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else if (dec_free) begin
      dec_valid_q <= req_fifo_valid || xp_mp_req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fifo_pop) dec_q <= req_fifo_flit;
    else if (req_bypass) dec_q <= xp_mp_req.flit;
  end

  // DAT INGRESS
  // Every write beat lands in a staging buffer reserved before CompDBIDResp,
  // so a flit is taken in the cycle after it arrives.
  logic dat_valid_q;
  dat_flit_t dat_q;
  logic dat_hdr_bad;
  byte_en_t dat_byte_bad;
  poison_t dat_granule_bad;
  logic dat_opcode_ok;
  logic dat_cancel;
  logic wr_dat_unknown;

  lse_credit_grant #(
      .Depth(DatDepth)
  ) u_dat_grant (
      .clk(clk),
      .rst_n(rst_n),
      .grant_enable(noc_ready),
      .slot_freed(dat_valid_q),
      .crd_pulse(mp_xp_dat_crd)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_valid_q <= 1'b0;
    end else begin
      dat_valid_q <= xp_mp_dat.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xp_mp_dat.valid) dat_q <= xp_mp_dat.flit;
  end

  assign dat_hdr_bad  = (dat_q.hdr_par != dat_hdr_parity(dat_q));
  assign dat_byte_bad = data_byte_parity(dat_q.data) ^ dat_q.data_par;

  always_comb begin
    for (int g = 0; g < GranulesPerBeat; g++) begin
      dat_granule_bad[g] = |dat_byte_bad[8*g+:8];
    end
  end

  assign dat_cancel = (dat_q.opcode == DAT_WRITE_DATA_CANCEL);
  assign dat_opcode_ok = (dat_q.opcode == DAT_NON_COPY_BACK_WR_DATA) ||
      (dat_q.opcode == DAT_NCB_WR_DATA_COMP_ACK) || dat_cancel;

  // READ AND WRITE SIDES
  logic wr_dec_wait_valid;
  logic wr_dec_wait_slot;
  logic [WaitIndexWidth-1:0] wr_dec_wait_index;
  logic wr_haz_rename_valid;
  logic [RequestIndexWidth-1:0] wr_haz_rename_from;
  logic [SlotIndexWidth-1:0] wr_haz_rename_to;
  logic wr_haz_release_valid;
  logic [SlotIndexWidth-1:0] wr_haz_release_index;
  logic rd_err_valid;
  line_addr_t rd_err_line;
  logic wr_err_valid;
  line_addr_t wr_err_line;
  logic [ReadIndexWidth:0] rd_slots_used;
  logic [ReadIndexWidth:0] rd_axi_used;
  logic [RequestIndexWidth:0] wr_requests_used;
  logic [SlotIndexWidth:0] wr_slots_used;

  lse_mem_rd #(
      .NodeId(NodeId),
      .ReadSlots(ReadSlots),
      .RequestIndexWidth(RequestIndexWidth),
      .SlotIndexWidth(SlotIndexWidth),
      .WaitIndexWidth(WaitIndexWidth)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .noc_ready(noc_ready),
      .dec_rd_alloc(dec_rd_alloc),
      .dec_rd_line(dec_line),
      .dec_rd_home(dec_q.src_id),
      .dec_rd_txn_id(dec_q.txn_id),
      .dec_rd_qos(dec_q.qos),
      .dec_rd_wait_valid(wr_dec_wait_valid),
      .dec_rd_wait_slot(wr_dec_wait_slot),
      .dec_rd_wait_index(wr_dec_wait_index),
      .rd_dec_ready(rd_dec_ready),
      .wr_haz_rename_valid(wr_haz_rename_valid),
      .wr_haz_rename_from(wr_haz_rename_from),
      .wr_haz_rename_to(wr_haz_rename_to),
      .wr_haz_release_valid(wr_haz_release_valid),
      .wr_haz_release_index(wr_haz_release_index),
      .mp_mem_ar(mp_mem_ar),
      .mp_mem_arvalid(mp_mem_arvalid),
      .mem_mp_arready(mem_mp_arready),
      .mem_mp_r(mem_mp_r),
      .mem_mp_rvalid(mem_mp_rvalid),
      .mp_mem_rready(mp_mem_rready),
      .xp_mp_dat_crd(xp_mp_dat_crd),
      .mp_xp_dat(mp_xp_dat),
      .rd_err_valid(rd_err_valid),
      .rd_err_line(rd_err_line),
      .rd_slots_used(rd_slots_used),
      .rd_axi_used(rd_axi_used)
  );

  lse_mem_wr #(
      .NodeId(NodeId),
      .WriteRequests(WriteRequests),
      .WriteBuffers(WriteBuffers),
      .WriteSlots(WriteSlots)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .noc_ready(noc_ready),
      .dec_wr_line(dec_line),
      .wr_dec_wait_valid(wr_dec_wait_valid),
      .wr_dec_wait_slot(wr_dec_wait_slot),
      .wr_dec_wait_index(wr_dec_wait_index),
      .dec_wr_alloc(dec_wr_alloc),
      .dec_wr_home(dec_q.src_id),
      .dec_wr_txn_id(dec_q.txn_id),
      .dec_wr_qos(dec_q.qos),
      .dec_wr_partial(dec_q.opcode == REQ_WRITE_NO_SNP_PTL),
      .wr_dec_ready(wr_dec_ready),
      .dat_wr_valid(dat_valid_q && dat_opcode_ok),
      .dat_wr_dbid(dat_q.txn_id),
      .dat_wr_beat(dat_q.data_id),
      .dat_wr_cancel(dat_cancel),
      .dat_wr_data(dat_q.data),
      .dat_wr_byte_en(dat_q.byte_en),
      .dat_wr_poison(dat_q.poison | dat_granule_bad),
      .wr_dat_unknown(wr_dat_unknown),
      .wr_haz_rename_valid(wr_haz_rename_valid),
      .wr_haz_rename_from(wr_haz_rename_from),
      .wr_haz_rename_to(wr_haz_rename_to),
      .wr_haz_release_valid(wr_haz_release_valid),
      .wr_haz_release_index(wr_haz_release_index),
      .xp_mp_rsp_crd(xp_mp_rsp_crd),
      .mp_xp_rsp(mp_xp_rsp),
      .mp_mem_aw(mp_mem_aw),
      .mp_mem_awvalid(mp_mem_awvalid),
      .mem_mp_awready(mem_mp_awready),
      .mp_mem_w(mp_mem_w),
      .mp_mem_wvalid(mp_mem_wvalid),
      .mem_mp_wready(mem_mp_wready),
      .mem_mp_b(mem_mp_b),
      .mem_mp_bvalid(mem_mp_bvalid),
      .mp_mem_bready(mp_mem_bready),
      .wr_err_valid(wr_err_valid),
      .wr_err_line(wr_err_line),
      .wr_requests_used(wr_requests_used),
      .wr_slots_used(wr_slots_used)
  );

  // ERROR EVENTS
  logic req_hdr_err;
  logic req_protocol_err;
  logic dat_hdr_err;
  logic dat_data_err;
  logic dat_protocol_err;
  err_event_t [ErrSources-1:0] err_event_q;

  assign req_hdr_err = dec_done && dec_hdr_bad;
  assign req_protocol_err = dec_done && !dec_is_read && !dec_is_write;
  assign dat_hdr_err = dat_valid_q && dat_hdr_bad;
  assign dat_data_err = dat_valid_q && (dat_granule_bad != '0);
  assign dat_protocol_err = (dat_valid_q && !dat_opcode_ok) || wr_dat_unknown;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_event_q <= '0;
    end else begin
      err_event_q <= '0;
      err_event_q[ErrHeader].valid <= req_hdr_err || dat_hdr_err;
      err_event_q[ErrHeader].err_class <= ERR_UNCONTAINABLE;
      err_event_q[ErrHeader].addr <= dec_q.addr;
      err_event_q[ErrHeader].addr_valid <= req_hdr_err;
      err_event_q[ErrData].valid <= dat_data_err;
      err_event_q[ErrData].err_class <= ERR_DEFERRED;
      err_event_q[ErrRead].valid <= rd_err_valid;
      err_event_q[ErrRead].err_class <= ERR_DEFERRED;
      err_event_q[ErrRead].addr <= {rd_err_line, LineOffsetWidth'(0)};
      err_event_q[ErrRead].addr_valid <= 1'b1;
      err_event_q[ErrWrite].valid <= wr_err_valid;
      err_event_q[ErrWrite].err_class <= ERR_UNCORRECTED;
      err_event_q[ErrWrite].addr <= {wr_err_line, LineOffsetWidth'(0)};
      err_event_q[ErrWrite].addr_valid <= 1'b1;
      err_event_q[ErrProtocol].valid <= req_protocol_err || dat_protocol_err;
      err_event_q[ErrProtocol].err_class <= ERR_UNCONTAINABLE;
      err_event_q[ErrProtocol].addr <= dec_q.addr;
      err_event_q[ErrProtocol].addr_valid <= req_protocol_err;
    end
  end

  // CONFIGURATION PAGE
  cfg_req_t page_unit_cfg;
  cfg_rsp_t unit_page_cfg;
  logic unit_valid_q;
  logic [31:0] unit_rdata_q;

  lse_cfg_page #(
      .NodeType(NODE_MEM_PORT),
      .NodeId(NodeId),
      .ErrSources(ErrSources)
  ) u_page (
      .clk(clk),
      .rst_n(rst_n),
      .xp_dev_cfg(xp_mp_cfg),
      .dev_xp_cfg(mp_xp_cfg),
      .page_unit_cfg(page_unit_cfg),
      .unit_page_cfg(unit_page_cfg),
      .unit_page_err(err_event_q),
      .page_misc_irq(mp_misc_irq)
  );

  // UNIT REGISTERS (word offsets)
  localparam logic [CfgOffsetWidth-1:0] OffReadSlots = 10'h040;
  localparam logic [CfgOffsetWidth-1:0] OffReadsOnAxi = 10'h041;
  localparam logic [CfgOffsetWidth-1:0] OffWriteRequests = 10'h042;
  localparam logic [CfgOffsetWidth-1:0] OffWritesOnAxi = 10'h043;
  localparam logic [CfgOffsetWidth-1:0] OffReadErrors = 10'h044;
  localparam logic [CfgOffsetWidth-1:0] OffWriteErrors = 10'h045;
  localparam logic [CfgOffsetWidth-1:0] OffProtocolErrors = 10'h046;

  logic [31:0] read_errors_q;
  logic [31:0] write_errors_q;
  logic [31:0] protocol_errors_q;
  logic clear_read_errors;
  logic clear_write_errors;
  logic clear_protocol_errors;
  logic [31:0] unit_rdata;

  assign clear_read_errors = page_unit_cfg.valid && page_unit_cfg.write &&
      (page_unit_cfg.offset == OffReadErrors);
  assign clear_write_errors = page_unit_cfg.valid && page_unit_cfg.write &&
      (page_unit_cfg.offset == OffWriteErrors);
  assign clear_protocol_errors = page_unit_cfg.valid && page_unit_cfg.write &&
      (page_unit_cfg.offset == OffProtocolErrors);

  // Counters saturate, and a write of any value clears one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_errors_q <= '0;
      write_errors_q <= '0;
      protocol_errors_q <= '0;
    end else begin
      if (clear_read_errors) begin
        read_errors_q <= '0;
      end else if (err_event_q[ErrRead].valid && (read_errors_q != '1)) begin
        read_errors_q <= read_errors_q + 1'b1;
      end
      if (clear_write_errors) begin
        write_errors_q <= '0;
      end else if (err_event_q[ErrWrite].valid && (write_errors_q != '1)) begin
        write_errors_q <= write_errors_q + 1'b1;
      end
      if (clear_protocol_errors) begin
        protocol_errors_q <= '0;
      end else if ((err_event_q[ErrHeader].valid || err_event_q[ErrProtocol].valid) &&
                   (protocol_errors_q != '1)) begin
        protocol_errors_q <= protocol_errors_q + 1'b1;
      end
    end
  end

  always_comb begin
    unit_rdata = '0;
    case (page_unit_cfg.offset)
      OffReadSlots: unit_rdata = 32'(rd_slots_used);
      OffReadsOnAxi: unit_rdata = 32'(rd_axi_used);
      OffWriteRequests: unit_rdata = 32'(wr_requests_used);
      OffWritesOnAxi: unit_rdata = 32'(wr_slots_used);
      OffReadErrors: unit_rdata = read_errors_q;
      OffWriteErrors: unit_rdata = write_errors_q;
      OffProtocolErrors: unit_rdata = protocol_errors_q;
      default: unit_rdata = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_valid_q <= 1'b0;
    end else begin
      unit_valid_q <= page_unit_cfg.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (page_unit_cfg.valid) unit_rdata_q <= page_unit_cfg.write ? '0 : unit_rdata;
  end

  assign unit_page_cfg.valid = unit_valid_q;
  assign unit_page_cfg.err   = 1'b0;
  assign unit_page_cfg.rdata = unit_rdata_q;

  // The FIFO never refuses because credits bound what the XP sends.
  logic unused_status;
  assign unused_status = ^{req_fifo_ready, req_fifo_count, page_unit_cfg.strb, page_unit_cfg.wdata};

endmodule
