// Array error reports of the slice pipeline and the data array write-back queue.
module lse_hn_errors
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned ScSets = 1024,
    parameter int unsigned Clusters = 16,
    parameter int unsigned ScWays = lse_pkg::ScWays,
    parameter int unsigned SfWays = lse_pkg::SfWays,
    localparam int unsigned ScSetWidth = $clog2(ScSets),
    localparam int unsigned ScTagWidth = LineAddrWidth - ScSetWidth,
    localparam int unsigned TagCheckWidth = lse_secded_pkg::check_width(ScTagWidth + 2),
    localparam int unsigned SfTagCheckWidth = lse_secded_pkg::check_width(
        LineAddrWidth - $clog2(SfSets) + 3
    ),
    localparam int unsigned OwnerWidth = (Clusters > 1) ? $clog2(Clusters) : 1,
    localparam int unsigned SfVecCheckWidth = lse_secded_pkg::check_width(
        Clusters + OwnerWidth + 2
    ),
    localparam int unsigned DataCheckWidth = lse_secded_pkg::check_width(GranuleWidth + 1)
) (
    input logic clk,
    input logic rst_n,

    // lookup results at L+4
    input logic                                         lkp_valid,
    input line_addr_t                                   lkp_line,
    input logic       [ScWays-1:0]                      tag_single,
    input logic       [ScWays-1:0]                      tag_double,
    input logic       [ScWays-1:0][     ScTagWidth+1:0] tag_word,
    input logic       [ScWays-1:0][  TagCheckWidth-1:0] tag_syndrome,
    input logic       [SfWays-1:0]                      sf_tag_single,
    input logic       [SfWays-1:0]                      sf_tag_double,
    input logic       [SfWays-1:0]                      sf_vec_single,
    input logic       [SfWays-1:0]                      sf_vec_double,
    input logic       [SfWays-1:0][SfTagCheckWidth-1:0] sf_tag_syndrome,
    input logic       [SfWays-1:0][SfVecCheckWidth-1:0] sf_vec_syndrome,
    input logic       [SfWays-1:0]                      sf_lost_isolated,

    // data read results, R+3
    input logic data_valid,
    input logic data_keep,  // the read way still holds the line
    input line_addr_t data_line,
    input way_t data_way,
    input logic [LineWidth-1:0] data_res_line,
    input logic [LineGranules-1:0] data_res_poison,
    input logic [LineGranules-1:0] data_res_single,
    input logic [LineGranules-1:0] data_res_double,
    input logic [LineGranules-1:0][DataCheckWidth-1:0] data_res_syndrome,

    // write-back of corrected or poisoned lines, one per free write cycle
    input  logic                    dwb_allow,
    output logic                    dwb_pending,
    output logic                    dwb_valid,
    output logic [  ScSetWidth-1:0] dwb_set,
    output way_t                    dwb_way,
    output logic [   LineWidth-1:0] dwb_line,
    output logic [LineGranules-1:0] dwb_poison,
    output logic [             1:0] dwb_bank,

    // error events: cache tags, filter, cache data
    output err_event_t [2:0] events
);

  localparam int unsigned WbDepth = 4;

  // FIRST FAILING WORD
  // Flags come in at the layout width, with the ways a build lacks at zero.
  function automatic way_t first_way(wayvec_t flags);
    way_t way;
    way = '0;
    for (int w = $bits(wayvec_t) - 1; w >= 0; w--) if (flags[w]) way = way_t'(w);
    return way;
  endfunction

  function automatic pa_t line_pa(line_addr_t line);
    return {line, LineOffsetWidth'(0)};
  endfunction

  // CACHE TAGS
  // A tag word with a double-bit error is invalidated by the pipeline. The tag
  // array reads its dirty bit set when any of the three stored copies is set,
  // so only a line known clean is reported as contained.
  way_t       tag_way;
  logic       tag_any_double;
  logic       tag_may_dirty;
  err_event_t tag_event;

  always_comb begin
    tag_any_double = tag_double != '0;
    tag_way        = first_way(wayvec_t'(tag_any_double ? tag_double : tag_single));
    tag_may_dirty  = 1'b0;
    for (int w = 0; w < ScWays; w++) if (tag_double[w] && tag_word[w][1]) tag_may_dirty = 1'b1;

    tag_event = '0;
    tag_event.valid = lkp_valid && (tag_single != '0 || tag_any_double);
    tag_event.err_class  = !tag_any_double ? ERR_CORRECTED :
        tag_may_dirty ? ERR_UNCONTAINABLE : ERR_UNCORRECTED;
    tag_event.addr_valid = !tag_any_double;
    tag_event.addr = tag_any_double ? line_pa(line_addr_t'(lkp_line[ScSetWidth-1:0])) :
        line_pa({tag_word[tag_way][ScTagWidth+1:2], lkp_line[ScSetWidth-1:0]});
    tag_event.syndrome = {2'b0, tag_any_double, 1'b0, tag_way, 8'(tag_syndrome[tag_way])};
  end

  // FILTER
  // Either word of a way may fail. A tag-word double makes the way LOST and a
  // vector-word double leaves it rebuild pending.
  logic       [SfWays-1:0] sf_double;
  logic       [SfWays-1:0] sf_single;
  way_t                    sf_way;
  logic                    sf_vec_word;
  err_event_t              sf_event;

  // A LOST way that names an isolated owner has lost a line that no purge can
  // poison, because its address is gone.
  logic sf_lost;

  always_comb begin
    sf_double = sf_tag_double | sf_vec_double;
    sf_single = sf_tag_single | sf_vec_single;
    sf_lost = sf_lost_isolated != '0;
    sf_way = first_way(wayvec_t'(sf_double != '0 ? sf_double :
                                 sf_single != '0 ? sf_single : sf_lost_isolated));
    sf_vec_word = (sf_double != '0) ? !sf_tag_double[sf_way] :
        (sf_single != '0) && !sf_tag_single[sf_way];

    sf_event = '0;
    sf_event.valid = lkp_valid && (sf_double != '0 || sf_single != '0 || sf_lost);
    sf_event.err_class = sf_lost ? ERR_UNCONTAINABLE :
        (sf_double != '0) ? ERR_UNCORRECTED : ERR_CORRECTED;
    sf_event.addr_valid = 1'b0;
    sf_event.addr = line_pa(lkp_line);
    sf_event.syndrome = {
      1'b0,
      sf_lost,
      sf_double != '0,
      sf_vec_word,
      sf_way,
      sf_vec_word ? 8'(sf_vec_syndrome[sf_way]) : 8'(sf_tag_syndrome[sf_way])
    };
  end

  // CACHE DATA
  // A line with a single-bit error is written back corrected, and one with a
  // double-bit error is written back with the failing granules poisoned, so it
  // stays poisoned until it is fully rewritten.
  logic       [$clog2(LineGranules)-1:0] data_granule;
  logic                                  data_any_double;
  logic                                  data_any_single;
  err_event_t                            data_event;

  always_comb begin
    data_any_double = data_res_double != '0;
    data_any_single = data_res_single != '0;
    data_granule    = '0;
    for (int g = LineGranules - 1; g >= 0; g--) begin
      if (data_any_double ? data_res_double[g] : data_res_single[g]) data_granule = 3'(g);
    end

    data_event = '0;
    data_event.valid = data_valid && (data_any_single || data_any_double);
    data_event.err_class = data_any_double ? ERR_DEFERRED : ERR_CORRECTED;
    data_event.addr_valid = 1'b1;
    data_event.addr = line_pa(data_line);
    data_event.syndrome = {
      2'b0, data_any_double, 1'b0, 1'b0, data_granule, 8'(data_res_syndrome[data_granule])
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events[0] <= tag_event;
      events[1] <= sf_event;
      events[2] <= data_event;
    end
  end

  // DATA WRITE-BACK QUEUE
  // The pipeline holds every new pass while the queue is not empty, so a
  // queued line is never overtaken by a newer write of its way. Should the
  // queue be full, the line is not written back and the next read finds the
  // error again.
  typedef struct packed {
    logic [ScSetWidth-1:0]   set;
    way_t                    way;
    logic [LineWidth-1:0]    line;
    logic [LineGranules-1:0] poison;
  } dwb_t;

  dwb_t                         dwb_in;
  dwb_t                         dwb_head;
  logic                         dwb_head_valid;
  logic                         dwb_room;
  logic [$clog2(WbDepth+1)-1:0] dwb_count;

  assign dwb_in = '{
          set: data_line[ScSetWidth-1:0],
          way: data_way,
          line: data_res_line,
          poison: data_res_poison
      };

  lse_fifo #(
      .Width($bits(dwb_t)),
      .Depth(WbDepth)
  ) u_dwb_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(data_event.valid && data_keep),
      .wr_data (dwb_in),
      .wr_ready(dwb_room),
      .rd_valid(dwb_head_valid),
      .rd_data (dwb_head),
      .rd_ready(dwb_head_valid && dwb_allow),
      .count   (dwb_count)
  );

  logic unused;
  assign unused      = ^{dwb_room, dwb_count};

  assign dwb_pending = dwb_head_valid;
  assign dwb_valid   = dwb_head_valid && dwb_allow;
  assign dwb_set     = dwb_head.set;
  assign dwb_way     = dwb_head.way;
  assign dwb_line    = dwb_head.line;
  assign dwb_poison  = dwb_head.poison;
  assign dwb_bank    = dwb_head.set[1:0];

endmodule
