// AXI4 manager of the I/O home.
module lse_io_home_axi
  import lse_pkg::*;
  import lse_io_home_pkg::*;
#(
    parameter int unsigned Entries = 16,
    localparam int unsigned IndexWidth = $clog2(Entries),
    localparam int unsigned PtrWidth = IndexWidth + 1,
    localparam int unsigned SlotWidth = DataWidth + ByteEnWidth + GranulesPerBeat
) (
    input logic clk,
    input logic rst_n,
    input logic noc_ready,

    // new entries and entry state
    input logic                       admit_axi_alloc,
    input logic      [IndexWidth-1:0] admit_axi_index,
    input io_entry_t                  admit_axi_entry,
    input io_entry_t [   Entries-1:0] table_entry,
    input logic      [   Entries-1:0] table_data_ready,

    // write data slots
    output logic                 axi_table_rd_en,
    output logic [ IndexWidth:0] axi_table_rd_addr,
    input  logic [SlotWidth-1:0] table_axi_rd_data,

    // completions
    output logic                  axi_table_read_done,
    output logic [IndexWidth-1:0] axi_table_read_index,
    output logic                  axi_table_read_zero,
    output logic [           1:0] axi_table_read_err,
    output logic                  axi_table_write_done,
    output logic [IndexWidth-1:0] axi_table_write_index,
    output logic [           1:0] axi_table_write_err,

    // read beats towards DAT egress
    output logic                     axi_egress_beat_valid,
    output logic    [IndexWidth-1:0] axi_egress_beat_index,
    output logic                     axi_egress_beat_id,
    output data_t                    axi_egress_beat_data,
    output poison_t                  axi_egress_beat_poison,
    output logic    [           1:0] axi_egress_beat_err,
    input  logic                     egress_axi_beat_ready,

    // AXI4 manager
    output axi_ax_t ioh_per_aw,
    output logic    ioh_per_awvalid,
    input  logic    per_ioh_awready,
    output axi_w_t  ioh_per_w,
    output logic    ioh_per_wvalid,
    input  logic    per_ioh_wready,
    input  axi_b_t  per_ioh_b,
    input  logic    per_ioh_bvalid,
    output logic    ioh_per_bready,
    output axi_ax_t ioh_per_ar,
    output logic    ioh_per_arvalid,
    input  logic    per_ioh_arready,
    input  axi_r_t  per_ioh_r,
    input  logic    per_ioh_rvalid,
    output logic    ioh_per_rready,

    // status and events
    output logic [Regions-1:0][PtrWidth-1:0] axi_regs_pending,
    output logic [Regions-1:0][PtrWidth-1:0] axi_regs_issued,
    output logic [Regions-1:0]               axi_regs_writing,
    output logic                             axi_read_err,
    output logic                             axi_read_slverr,
    output logic                             axi_write_err,
    output logic                             axi_write_slverr,
    output pa_t                              axi_read_err_addr,
    output pa_t                              axi_write_err_addr,
    output logic                             axi_stray
);

  // REGION QUEUES
  // Each region keeps its entries in acceptance order. Entries from head to
  // issue are on AXI, all in one direction, and those from issue to tail wait.
  logic [Regions-1:0][Entries-1:0][IndexWidth-1:0] ring_q;
  logic [Regions-1:0][PtrWidth-1:0] head_q;
  logic [Regions-1:0][PtrWidth-1:0] issue_q;
  logic [Regions-1:0][PtrWidth-1:0] tail_q;
  logic [Regions-1:0] writing_q;
  logic [Regions-1:0] beat_q;  // second beat of a two-beat read is next

  logic [Regions-1:0][IndexWidth-1:0] candidate;
  logic [Regions-1:0][IndexWidth-1:0] oldest;
  logic [Regions-1:0] issue_ready;
  logic [Regions-1:0] issue_grant;
  logic issue_fire;
  logic [RegionWidth-1:0] issue_region;
  logic [IndexWidth-1:0] issue_index;
  io_entry_t issue_entry;
  logic ar_free;
  logic aw_free;
  logic w_job_ready;
  logic issue_enable_q;

  // Issue follows the fabric ready flag a cycle late. The flag comes from a
  // register at the top, and taken directly it came first on the issue path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_enable_q <= 1'b0;
    end else begin
      issue_enable_q <= noc_ready;
    end
  end

  // Every region reads its candidate's entry before the grant, and the grant
  // picks one of them with an AND-OR, so that no table read follows the grant.
  io_entry_t [Regions-1:0] candidate_entry;

  always_comb begin
    for (int unsigned r = 0; r < Regions; r++) begin
      logic is_write;
      logic idle;
      candidate[r] = ring_q[r][issue_q[r][IndexWidth-1:0]];
      oldest[r] = ring_q[r][head_q[r][IndexWidth-1:0]];
      candidate_entry[r] = table_entry[candidate[r]];
      is_write = candidate_entry[r].kind.is_write;
      idle = (issue_q[r] == head_q[r]);
      issue_ready[r] = issue_enable_q && (issue_q[r] != tail_q[r]) &&
          table_data_ready[candidate[r]] && (idle || (writing_q[r] == is_write)) &&
          (is_write ? (aw_free && w_job_ready) : ar_free);
    end
  end

  lse_arb_rr #(
      .Requesters(Regions)
  ) u_issue_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(issue_ready),
      .grant(issue_grant),
      .advance(issue_fire)
  );

  always_comb begin
    issue_region = '0;
    issue_index  = '0;
    issue_entry  = '0;
    for (int unsigned r = 0; r < Regions; r++) begin
      if (issue_grant[r]) begin
        issue_region |= RegionWidth'(r);
        issue_index |= candidate[r];
        issue_entry |= candidate_entry[r];
      end
    end
  end

  assign issue_fire = (issue_ready != '0);

  // RESPONSE ROUTING
  logic [RegionWidth-1:0] r_region;
  logic [RegionWidth-1:0] b_region;
  logic r_known;
  logic b_known;
  logic r_fire;
  logic b_fire;
  logic [IndexWidth-1:0] r_index;
  logic [IndexWidth-1:0] b_index;
  io_entry_t r_entry;
  logic r_single;
  logic r_last;

  assign r_region = per_ioh_r.id[RegionWidth-1:0];
  assign b_region = per_ioh_b.id[RegionWidth-1:0];
  assign r_known = (per_ioh_r.id < AxiIdWidth'(Regions)) &&
      (issue_q[r_region] != head_q[r_region]) && !writing_q[r_region];
  assign b_known = (per_ioh_b.id < AxiIdWidth'(Regions)) &&
      (issue_q[b_region] != head_q[b_region]) && writing_q[b_region];
  assign r_index = oldest[r_region];
  assign b_index = oldest[b_region];
  assign r_entry = table_entry[r_index];
  assign r_single = (r_entry.size < 3'd6);
  assign r_last = r_single || beat_q[r_region];

  assign ioh_per_rready = noc_ready && egress_axi_beat_ready;
  assign ioh_per_bready = noc_ready;
  assign r_fire = per_ioh_rvalid && ioh_per_rready;
  assign b_fire = per_ioh_bvalid && ioh_per_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      issue_q <= '0;
      tail_q <= '0;
      writing_q <= '0;
      beat_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Regions; r++) begin
        if (admit_axi_alloc && admit_axi_entry.kind.to_axi &&
            (admit_axi_entry.region == RegionWidth'(r))) begin
          tail_q[r] <= tail_q[r] + 1'b1;
        end
        if (issue_fire && (issue_region == RegionWidth'(r))) begin
          issue_q[r]   <= issue_q[r] + 1'b1;
          writing_q[r] <= issue_entry.kind.is_write;
        end
        if (r_fire && r_known && (r_region == RegionWidth'(r))) begin
          beat_q[r] <= !r_last;
          if (r_last) head_q[r] <= head_q[r] + 1'b1;
        end
        if (b_fire && b_known && (b_region == RegionWidth'(r))) begin
          head_q[r] <= head_q[r] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < Regions; r++) begin
      if (admit_axi_alloc && admit_axi_entry.kind.to_axi &&
          (admit_axi_entry.region == RegionWidth'(r))) begin
        ring_q[r][tail_q[r][IndexWidth-1:0]] <= admit_axi_index;
      end
    end
  end

  // READ BEATS
  assign axi_egress_beat_valid = per_ioh_rvalid && r_known && noc_ready;
  assign axi_egress_beat_index = r_index;
  assign axi_egress_beat_id = r_single ? r_entry.addr[5] : beat_q[r_region];
  assign axi_egress_beat_data = per_ioh_r.data;
  assign axi_egress_beat_poison = per_ioh_r.user;
  assign axi_egress_beat_err = axi_to_resp_err(per_ioh_r.resp);

  assign axi_table_read_done = r_fire && r_known && r_last;
  assign axi_table_read_index = r_index;
  assign axi_table_read_zero = r_single;
  assign axi_table_read_err = axi_to_resp_err(per_ioh_r.resp);
  assign axi_table_write_done = b_fire && b_known;
  assign axi_table_write_index = b_index;
  assign axi_table_write_err = axi_to_resp_err(per_ioh_b.resp);

  // ADDRESS CHANNELS
  // Each channel has an output register and one skid register behind it. A
  // request is issued only while the skid register is empty, so the issue
  // choice does not wait for the READY input. A stall costs one issue cycle.
  axi_ax_t issue_ax;
  logic ar_valid_q;
  logic aw_valid_q;
  logic ar_skid_valid_q;
  logic aw_skid_valid_q;
  axi_ax_t ar_q;
  axi_ax_t aw_q;
  axi_ax_t ar_skid_q;
  axi_ax_t aw_skid_q;
  logic ar_issue;
  logic aw_issue;
  logic ar_out_free;
  logic aw_out_free;

  always_comb begin
    logic two_beats;
    two_beats = (issue_entry.size >= 3'd6);
    issue_ax = '0;
    issue_ax.id = AxiIdWidth'(issue_region);
    issue_ax.addr = two_beats ? {issue_entry.addr[PaWidth-1:LineOffsetWidth],
                                 LineOffsetWidth'(0)} : issue_entry.addr;
    issue_ax.len = two_beats ? 8'd1 : 8'd0;
    issue_ax.size = two_beats ? 3'd5 : issue_entry.size;
    issue_ax.burst = AxiBurstIncr;
    issue_ax.lock = 1'b0;
    issue_ax.cache = 4'b0000;
    issue_ax.prot = 3'b010;
    issue_ax.qos = issue_entry.qos;
  end

  assign ar_free = !ar_skid_valid_q;
  assign aw_free = !aw_skid_valid_q;
  assign ar_issue = issue_fire && !issue_entry.kind.is_write;
  assign aw_issue = issue_fire && issue_entry.kind.is_write;
  assign ar_out_free = !ar_valid_q || per_ioh_arready;
  assign aw_out_free = !aw_valid_q || per_ioh_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      ar_skid_valid_q <= 1'b0;
      aw_skid_valid_q <= 1'b0;
    end else begin
      if (ar_out_free) ar_valid_q <= ar_skid_valid_q || ar_issue;
      if (aw_out_free) aw_valid_q <= aw_skid_valid_q || aw_issue;
      if (ar_out_free) ar_skid_valid_q <= 1'b0;
      else if (ar_issue) ar_skid_valid_q <= 1'b1;
      if (aw_out_free) aw_skid_valid_q <= 1'b0;
      else if (aw_issue) aw_skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_out_free && ar_skid_valid_q) ar_q <= ar_skid_q;
    else if (ar_out_free && ar_issue) ar_q <= issue_ax;
    if (aw_out_free && aw_skid_valid_q) aw_q <= aw_skid_q;
    else if (aw_out_free && aw_issue) aw_q <= issue_ax;
    if (!ar_out_free && ar_issue) ar_skid_q <= issue_ax;
    if (!aw_out_free && aw_issue) aw_skid_q <= issue_ax;
  end

  assign ioh_per_arvalid = ar_valid_q;
  assign ioh_per_ar = ar_q;
  assign ioh_per_awvalid = aw_valid_q;
  assign ioh_per_aw = aw_q;

  // WRITE DATA
  // One job per write, read from the entry slots one beat at a time. A beat
  // is read only when the W register is free by the time the data returns.
  typedef struct packed {
    logic [IndexWidth-1:0] index;
    logic                  two_beats;
    logic                  first_beat;
    byte_en_t              lanes;
  } w_job_t;

  w_job_t job_in;
  w_job_t job;
  logic job_valid;
  logic job_pop;
  logic [$clog2(Entries+1)-1:0] job_count;
  logic w_next_beat_q;
  logic rd_pending_q;
  logic rd_last_q;
  byte_en_t rd_lanes_q;
  logic w_valid_q;
  axi_w_t w_q;
  logic rd_fire;
  logic [SlotWidth-1:0] slot;

  // Each region's job is formed from its candidate before the grant, which
  // then picks one with an AND-OR, as for the entry itself.
  w_job_t [Regions-1:0] candidate_job;

  always_comb begin
    job_in = '0;
    for (int unsigned r = 0; r < Regions; r++) begin
      candidate_job[r].index = candidate[r];
      candidate_job[r].two_beats = (candidate_entry[r].size >= 3'd6);
      candidate_job[r].first_beat = candidate_entry[r].addr[5];
      candidate_job[r].lanes = candidate_job[r].two_beats ? '1 :
          container_lanes(candidate_entry[r].addr[4:0], candidate_entry[r].size);
      if (issue_grant[r]) job_in = job_in | candidate_job[r];
    end
  end

  lse_fifo #(
      .Width($bits(w_job_t)),
      .Depth(Entries)
  ) u_w_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(issue_fire && issue_entry.kind.is_write),
      .wr_data(job_in),
      .wr_ready(w_job_ready),
      .rd_valid(job_valid),
      .rd_data(job),
      .rd_ready(job_pop),
      .count(job_count)
  );

  assign rd_fire = job_valid && !rd_pending_q && (!w_valid_q || per_ioh_wready);
  assign job_pop = rd_fire && (!job.two_beats || w_next_beat_q);
  assign axi_table_rd_en = rd_fire;
  assign axi_table_rd_addr = {job.index, job.two_beats ? w_next_beat_q : job.first_beat};
  assign slot = table_axi_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_next_beat_q <= 1'b0;
      rd_pending_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      rd_pending_q <= rd_fire;
      if (rd_fire) w_next_beat_q <= job.two_beats && !w_next_beat_q;
      if (rd_pending_q) begin
        w_valid_q <= 1'b1;
      end else if (per_ioh_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      rd_last_q  <= !job.two_beats || w_next_beat_q;
      rd_lanes_q <= job.lanes;
    end
    if (rd_pending_q) begin
      w_q.data <= slot[DataWidth-1:0];
      w_q.strb <= slot[DataWidth+:ByteEnWidth] & rd_lanes_q;
      w_q.user <= slot[DataWidth+ByteEnWidth+:GranulesPerBeat];
      w_q.last <= rd_last_q;
    end
  end

  assign ioh_per_wvalid = w_valid_q;
  assign ioh_per_w = w_q;

  // STATUS
  always_comb begin
    for (int unsigned r = 0; r < Regions; r++) begin
      axi_regs_pending[r] = tail_q[r] - head_q[r];
      axi_regs_issued[r]  = issue_q[r] - head_q[r];
    end
  end

  assign axi_regs_writing = writing_q;

  // ERROR EVENTS
  assign axi_read_err = r_fire && r_known && (per_ioh_r.resp[1] == 1'b1);
  assign axi_read_slverr = r_fire && r_known && (per_ioh_r.resp == AxiRespSlvErr);
  assign axi_write_err = b_fire && b_known && (per_ioh_b.resp[1] == 1'b1);
  assign axi_write_slverr = b_fire && b_known && (per_ioh_b.resp == AxiRespSlvErr);
  assign axi_read_err_addr = r_entry.addr;
  assign axi_write_err_addr = table_entry[b_index].addr;
  assign axi_stray = (r_fire && !r_known) || (b_fire && !b_known) ||
      (r_fire && r_known && (per_ioh_r.last != r_last));

  // Only the kind, region and a few address bits of an entry are used here.
  logic unused_axi;
  assign unused_axi = ^{job_count, admit_axi_entry, issue_entry, r_entry};

endmodule
