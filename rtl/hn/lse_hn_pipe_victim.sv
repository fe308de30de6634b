// Victim choice of the system cache and the snoop filter.
module lse_hn_pipe_victim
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
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned SfSetWidth = $clog2(SfSets),
    localparam int unsigned SfTagWidth = LineAddrWidth - SfSetWidth,
    localparam int unsigned TagWordWidth = SfTagWidth + 3
) (
    input logic clk,
    input logic rst_n,

    // passes and the action at L+5
    input  logic                     issue_valid,
    input  line_addr_t               issue_line,
    input  pass_t                    l2,
    input  pass_t                    l3,
    input  wayvec_t                  l4_sf_excl,    // layout width, ways past SfWays at zero
    input  action_t                  act,
    input  entry_req_t [Entries-1:0] entry_req,
    input  cvec_t                    isolate,
    input  cfg_req_t                 part_cfg_req,
    output cfg_rsp_t                 part_cfg_rsp,
    output logic       [ ScWays-1:0] sc_allowed,
    output logic                     excl_pass,

    // system cache victim
    output logic                  sc_plru_done,
    input  logic [    ScWays-1:0] sc_early_valid,
    input  logic [    ScWays-1:0] sc_early_double,
    input  logic                  sc_vic_req_d,
    input  logic [    ScWays-1:0] sc_vic_excluded_d,
    input  logic [    ScWays-1:0] sc_vic_preferred_d,
    output way_t                  sc_vic_way,
    output way_t                  sc_vic_early,
    input  logic                  sc_touch_q,
    input  logic [ScSetWidth-1:0] sc_wb_set_q,
    input  way_t                  sc_wb_way,

    // filter victim
    output logic                                    sf_plru_done,
    input  logic [    SfWays-1:0][TagWordWidth-1:0] sf_res_tag_word,
    input  logic [    SfWays-1:0]                   sf_res_tag_double,
    input  logic [    SfWays-1:0]                   sf_res_vec_double,
    input  logic                                    sf_vic_req,
    input  logic [    SfWays-1:0]                   sf_vic_preferred,
    output logic                                    sf_vic_found,
    output way_t                                    sf_vic_way,
    input  logic                                    sf_touch_q,
    input  logic [SfSetWidth-1:0]                   sf_wb_set_q,
    input  way_t                                    sf_touch_way_q
);

  // WAY PARTITIONS AND EXCLUSIVE MONITOR
  logic [ScWays-1:0] sc_allowed_early;

  lse_hn_pipe_excl #(
      .Entries (Entries),
      .Clusters(Clusters),
      .ScWays  (ScWays)
  ) u_excl (
      .clk             (clk),
      .rst_n           (rst_n),
      .l2              (l2),
      .l3              (l3),
      .act             (act),
      .entry_req       (entry_req),
      .isolate         (isolate),
      .part_cfg_req    (part_cfg_req),
      .part_cfg_rsp    (part_cfg_rsp),
      .sc_allowed_early(sc_allowed_early),
      .sc_allowed      (sc_allowed),
      .excl_pass       (excl_pass)
  );

  lse_hn_plru #(
      .Sets(ScSets),
      .Ways(ScWays)
  ) u_sc_plru (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_done   (sc_plru_done),
      .rd_valid     (issue_valid),
      .rd_set       (issue_line[ScSetWidth-1:0]),
      .vic_req      (sc_vic_req_d),
      .vic_allowed  (sc_allowed),
      .vic_excluded (sc_vic_excluded_d),
      .vic_preferred(sc_vic_preferred_d),
      .vic_valid    (),
      .vic_found    (),
      .vic_way      (sc_vic_way),
      .vic_way_now  (),
      .pre_excluded (sc_early_double | ~sc_allowed_early),
      .pre_preferred(~sc_early_valid & ~sc_early_double),
      .pre_way_q    (sc_vic_early),
      .upd_valid    (sc_touch_q),
      .upd_set      (sc_wb_set_q),
      .upd_way      (sc_wb_way)
  );

  logic [SfWays-1:0] sf_vic_excluded;

  always_comb begin
    sf_vic_excluded = l4_sf_excl[SfWays-1:0] | sf_res_tag_double | sf_res_vec_double;
    for (int k = 0; k < SfWays; k++) begin
      if (sf_res_tag_word[k][1] || sf_res_tag_word[k][2]) sf_vic_excluded[k] = 1'b1;
    end
  end

  lse_hn_plru #(
      .Sets(SfSets),
      .Ways(SfWays)
  ) u_sf_plru (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_done   (sf_plru_done),
      .rd_valid     (issue_valid),
      .rd_set       (issue_line[SfSetWidth-1:0]),
      .vic_req      (sf_vic_req),
      .vic_allowed  ('1),
      .vic_excluded (sf_vic_excluded),
      .vic_preferred(sf_vic_preferred),
      .vic_valid    (),
      .vic_found    (sf_vic_found),
      .vic_way      (sf_vic_way),
      .vic_way_now  (),
      .pre_excluded ('0),
      .pre_preferred('0),
      .pre_way_q    (),
      .upd_valid    (sf_touch_q),
      .upd_set      (sf_wb_set_q),
      .upd_way      (sf_touch_way_q)
  );

  // The arrays take the set bits of the issued line.
  logic unused;
  assign unused = ^{issue_line, l4_sf_excl};

endmodule
