// Cache data side of the slice pipeline.
module lse_hn_pipe_data
  import lse_pkg::*;
  import lse_hn_pkg::*;
  import lse_hn_pipe_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned Clusters = 16,
    parameter int unsigned ScSets = 1024,
    parameter int unsigned SfSets = 2048,
    parameter int unsigned ScWays = lse_pkg::ScWays,
    parameter int unsigned SfWays = lse_pkg::SfWays,
    parameter int unsigned VbEntries = lse_hn_pkg::VbEntries,
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3,
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned VecWordWidth = Clusters + OwnerWidth + 2,
    localparam int unsigned SfTagCheckWidth = lse_secded_pkg::check_width(TagWordWidth),
    localparam int unsigned SfVecCheckWidth = lse_secded_pkg::check_width(VecWordWidth),
    localparam int unsigned ScTagWidth = LineAddrWidth - ScSetWidth,
    localparam int unsigned ScTagCheckWidth = lse_secded_pkg::check_width(ScTagWidth + 2),
    localparam int unsigned DataCheckWidth = lse_secded_pkg::check_width(GranuleWidth + 1)
) (
    input logic     clk,
    input logic     rst_n,
    input node_id_t node_id,

    // passes at L+3 and L+4
    input pass_t   l3,
    input pass_t   l4,
    input logic    walk_l4,
    input action_t act_d,
    input logic    pg_poison,

    // cache lookup and decision
    input logic [ScWays-1:0]                      sc_res_hit,
    input logic [ScWays-1:0][     ScTagWidth+1:0] sc_res_word,
    input logic [ScWays-1:0]                      sc_valid,
    input logic [ScWays-1:0]                      sc_dirty,
    input logic [ScWays-1:0]                      sc_res_single,
    input logic [ScWays-1:0]                      sc_res_double,
    input logic [ScWays-1:0][ScTagCheckWidth-1:0] sc_res_syndrome,
    input way_t                                   sc_hit_way_d,
    input logic                                   sc_vic_req_d,
    input logic                                   sc_evict_d,
    input logic                                   sc_data_wr_d,
    input way_t                                   sc_vic_early,
    input logic                                   sc_data_wr_q,

    // filter lookup errors
    input logic [SfWays-1:0]                      sf_res_tag_single,
    input logic [SfWays-1:0]                      sf_res_tag_double,
    input logic [SfWays-1:0]                      sf_res_vec_single,
    input logic [SfWays-1:0]                      sf_res_vec_double,
    input logic [SfWays-1:0][SfTagCheckWidth-1:0] sf_res_tag_syndrome,
    input logic [SfWays-1:0][SfVecCheckWidth-1:0] sf_res_vec_syndrome,
    input logic [SfWays-1:0]                      sf_lost_isolated,

    // victim buffer
    input  logic       [VbEntries-1:0] vb_valid,
    input  line_addr_t [VbEntries-1:0] vb_line,
    input  vb_t                        vb_alloc_idx,
    output logic                       evict_valid,
    output line_addr_t                 evict_line,
    output logic                       vb_alloc_next,  // the pass at L+4 takes an entry at L+5
    output logic                       vb_hit_q,

    // data array read and corrected write-back
    output logic                                              data_rd_en,
    output logic                                              data_rd,
    output way_t                                              data_rd_way,
    input  logic       [   LineWidth-1:0]                     data_res_line,
    input  logic       [LineGranules-1:0]                     data_res_poison,
    input  logic       [LineGranules-1:0]                     data_res_single,
    input  logic       [LineGranules-1:0]                     data_res_double,
    input  logic       [LineGranules-1:0][DataCheckWidth-1:0] data_res_syndrome,
    output logic                                              dwb_pending,
    output logic                                              dwb_valid,
    output logic       [  ScSetWidth-1:0]                     dwb_set,
    output way_t                                              dwb_way,
    output logic       [   LineWidth-1:0]                     dwb_line,
    output logic       [LineGranules-1:0]                     dwb_poison,
    output logic       [             7:5]                     dread_valid_q,
    output line_addr_t [             7:5]                     dread_line_q,
    output err_event_t [             2:0]                     arr_err,

    // slot read for installs
    output logic                                          slot_rd_valid,
    output slot_t                                         slot_rd_slot,
    input  logic  [BeatsPerLine-1:0][      DataWidth-1:0] slot_rd_data,
    input  logic  [BeatsPerLine-1:0][GranulesPerBeat-1:0] slot_rd_poison,
    output logic  [   LineWidth-1:0]                      slot_line_q,
    output logic  [LineGranules-1:0]                      slot_poison_q,

    // atomic result, L+8
    input logic                          atom_valid,
    input entry_t                        atom_entry,
    input logic                          atom_send,
    input entry_req_t                    atom_req,
    input logic       [   LineWidth-1:0] atom_line,
    input logic       [LineGranules-1:0] atom_line_poison,
    input logic       [   LineWidth-1:0] atom_old_line,
    input logic       [LineGranules-1:0] atom_old_poison,
    input resp_err_e                     atom_err,

    // hit data and line copy
    output logic                                              hit_room,
    output logic                                              hit_valid,
    output dat_flit_t                                         hit_flit,
    input  logic                                              hit_ready,
    output logic                                              copy_valid,
    output slot_t                                             copy_slot,
    output logic      [BeatsPerLine-1:0][      DataWidth-1:0] copy_data,
    output logic      [BeatsPerLine-1:0][GranulesPerBeat-1:0] copy_poison
);

  logic             dwb_allow;
  logic       [1:0] dwb_bank;
  logic       [7:5] dread_keep_q;
  way_t       [7:5] dread_way_q;
  logic             evict_d;  // an install that evicts a dirty way
  logic             evict_q;
  line_addr_t       evict_line_q;
  logic             vpoison_d;  // a victim pass that fills its victim buffer slot with poison
  logic             evict_read;  // the pseudo-LRU victim is read in case the decision evicts it

  // The line is read on every tag hit of a pass that may send it, and used
  // only if the decision says so.
  // The data array is not swept, so the scrubber reads only ways whose tag is
  // valid and readable.
  assign data_rd = l4.valid && ((sc_res_hit != '0 &&
      (l4.kind == PASS_DECIDE || l4.kind == PASS_COMPLETE)) ||
      (l4.kind == PASS_SCRUB && sc_valid[l4.vic_way] &&
       !sc_res_double[l4.vic_way]) || evict_d);
  assign data_rd_way = evict_read ? sc_vic_early :
      (l4.kind == PASS_SCRUB) ? l4.vic_way : sc_hit_way_d;

  // The array address and enable are taken from the tag lookup alone. A dirty
  // victim is read whenever an install could evict it, because the decision
  // comes too late in the cycle for the RAM pins. The read is dropped when the
  // decision does not evict, so it reports no error and takes no injection.
  assign evict_read = l4.valid && !walk_l4 && sc_evict_d && sc_res_hit == '0 &&
      sc_valid[sc_vic_early] && sc_dirty[sc_vic_early];
  assign data_rd_en = l4.valid && ((sc_res_hit != '0 &&
      (l4.kind == PASS_DECIDE || l4.kind == PASS_COMPLETE)) ||
      (l4.kind == PASS_SCRUB && sc_valid[l4.vic_way] &&
       !sc_res_double[l4.vic_way]) || evict_read);

  // DIRTY VICTIM, L+4
  // An install whose victim way is dirty reads that line in the cycle before
  // its own write and copies it into a victim buffer slot at L+7. The read is
  // never written back to the array, whose way now holds the new line.

  assign evict_d = evict_read && sc_vic_req_d && sc_data_wr_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_q      <= 1'b0;
      evict_line_q <= '0;
      vb_hit_q     <= 1'b0;
    end else begin
      evict_q <= evict_d;
      evict_line_q <= {sc_res_word[sc_vic_early][ScTagWidth+1:2], l4.req.line[ScSetWidth-1:0]};
      vb_hit_q <= 1'b0;
      for (int v = 0; v < VbEntries; v++) begin
        if (vb_valid[v] && vb_line[v] == l3.req.line) vb_hit_q <= 1'b1;
      end
    end
  end

  assign evict_valid = evict_q;
  assign vb_alloc_next = (l4.valid && !walk_l4 && act_d.vb_reserve) || evict_d;

  assign vpoison_d = l4.valid && l4.kind == PASS_VICTIM && l4.flag;
  assign evict_line = evict_line_q;

  // The line and keep flag of a read follow the early victim read, not the
  // decision. A victim read that the decision drops leaves no valid read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dread_valid_q <= '0;
      dread_keep_q  <= '0;
      dread_line_q  <= '0;
      dread_way_q   <= '0;
    end else begin
      dread_valid_q <= {dread_valid_q[6:5], data_rd};
      dread_keep_q <= {dread_keep_q[6:5], !evict_read};
      dread_line_q <= {
        dread_line_q[6:5],
        evict_read ?
          {sc_res_word[sc_vic_early][ScTagWidth+1:2], l4.req.line[ScSetWidth-1:0]} :
          l4.req.line
      };
      dread_way_q <= {dread_way_q[6:5], data_rd_way};
    end
  end


  // ARRAY ERRORS
  lse_hn_errors #(
      .ScSets  (ScSets),
      .Clusters(Clusters),
      .ScWays  (ScWays),
      .SfWays  (SfWays)
  ) u_errors (
      .clk              (clk),
      .rst_n            (rst_n),
      .lkp_valid        (l4.valid),
      .lkp_line         (l4.req.line),
      .tag_single       (sc_res_single),
      .tag_double       (sc_res_double),
      .tag_word         (sc_res_word),
      .tag_syndrome     (sc_res_syndrome),
      .sf_tag_single    (sf_res_tag_single),
      .sf_tag_double    (sf_res_tag_double),
      .sf_vec_single    (sf_res_vec_single),
      .sf_vec_double    (sf_res_vec_double),
      .sf_tag_syndrome  (sf_res_tag_syndrome),
      .sf_vec_syndrome  (sf_res_vec_syndrome),
      .sf_lost_isolated (sf_lost_isolated),
      .data_valid       (dread_valid_q[7]),
      .data_keep        (dread_keep_q[7]),
      .data_line        (dread_line_q[7]),
      .data_way         (dread_way_q[7]),
      .data_res_line    (data_res_line),
      .data_res_poison  (data_res_poison),
      .data_res_single  (data_res_single),
      .data_res_double  (data_res_double),
      .data_res_syndrome(data_res_syndrome),
      .dwb_allow        (dwb_allow),
      .dwb_pending      (dwb_pending),
      .dwb_valid        (dwb_valid),
      .dwb_set          (dwb_set),
      .dwb_way          (dwb_way),
      .dwb_line         (dwb_line),
      .dwb_poison       (dwb_poison),
      .dwb_bank         (dwb_bank),
      .events           (arr_err)
  );

  // The queued line takes the data write port when no install has it and the
  // pass in L+3 does not read that bank in the cycle the bank is written.
  assign dwb_allow = !sc_data_wr_q && !(l3.valid && l3.req.line[1:0] == dwb_bank);

  // SLOT READ FOR INSTALLS, L+3 AND L+4
  assign slot_rd_valid = l3.valid && (may_install(l3.kind) || l3.kind == PASS_ATOMIC);
  assign slot_rd_slot = slot_t'(l3.entry);

  always_ff @(posedge clk) begin
    slot_line_q   <= slot_rd_data;
    slot_poison_q <= slot_rd_poison;
  end

  // HIT DATA AND LINE COPY, L+5 TO L+7
  logic atom_send_d;

  assign atom_send_d = l4.valid && l4.kind == PASS_ATOMIC && l4.req.opcode != REQ_ATOMIC_STORE &&
      hit_room;

  lse_hn_pipe_out #(
      .Entries(Entries)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (node_id),
      .l4_valid        (l4.valid),
      .l4_entry        (l4.entry),
      .l4_req          (l4.req),
      .hit_send        (act_d.hit_send),
      .send_resp       (act_d.send_resp),
      .send_err        (act_d.send_err),
      .send_ack_req    (act_d.send_ack_req),
      .copy            (walk_l4 ? pg_poison : (act_d.copy || evict_d || vpoison_d)),
      .copy_all_poison (walk_l4 || act_d.poison || vpoison_d),
      .copy_to_vb      (vpoison_d),
      .copy_vb_idx     (l4.vb),
      .evict_q         (evict_q),
      .vb_alloc_idx    (vb_alloc_idx),
      .data_res_line   (data_res_line),
      .data_res_poison (data_res_poison),
      .atom_send_d     (atom_send_d),
      .atom_valid      (atom_valid),
      .atom_entry      (atom_entry),
      .atom_send       (atom_send),
      .atom_req        (atom_req),
      .atom_line       (atom_line),
      .atom_line_poison(atom_line_poison),
      .atom_old_line   (atom_old_line),
      .atom_old_poison (atom_old_poison),
      .atom_err        (atom_err),
      .hit_room        (hit_room),
      .hit_valid       (hit_valid),
      .hit_flit        (hit_flit),
      .hit_ready       (hit_ready),
      .copy_valid      (copy_valid),
      .copy_slot       (copy_slot),
      .copy_data       (copy_data),
      .copy_poison     (copy_poison)
  );

  // The data side gets whole passes and the whole action, and reads only its own fields.
  logic unused;
  assign unused = ^{l3, l4, act_d};

endmodule
