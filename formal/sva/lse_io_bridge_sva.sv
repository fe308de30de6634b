// Simulation checker of the I/O bridge's one request per line and same-ID write order.
module lse_io_bridge_sva
  import lse_io_br_pkg::entry_info_t;
(
    input logic clk,
    input logic rst_n,

    input lse_pkg::req_chan_t ib_xp_req,
    input lse_pkg::rsp_chan_t xp_ib_rsp,
    input lse_pkg::dat_chan_t xp_ib_dat,
    input lse_pkg::dat_chan_t ib_xp_dat,

    // the port, AWID and burst of every entry, which no flit carries
    input entry_info_t [lse_io_br_pkg::ReadEntries+lse_io_br_pkg::WriteEntries-1:0] info
);
  import lse_pkg::*;

  localparam int unsigned Txns = lse_io_br_pkg::ReadEntries + lse_io_br_pkg::WriteEntries;

  typedef logic [NodeIdWidth+DbidWidth-1:0] dbid_key_t;
  typedef logic [lse_io_br_pkg::PortWidth+AxiIdWidth-1:0] stream_t;

  typedef struct {
    logic       held;
    logic       write;
    line_addr_t line;
    stream_t    stream;
    logic [lse_io_br_pkg::BurstTagWidth-1:0] burst;
    logic       comp;
    logic [1:0] beats;
  } txn_t;

  txn_t   txns       [Txns];
  int     dbid_owner [dbid_key_t];
  logic [lse_io_br_pkg::BurstTagWidth-1:0] last_burst[stream_t];
  longint sends_checked = 0;
  longint lines_met = 0;
  longint bursts_followed = 0;
  line_addr_t used_lines[line_addr_t];

  logic   line_bad;
  logic   order_bad;

  function automatic void finish(int t);
    txns[t].held = 1'b0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (txns[t]) txns[t].held = 1'b0;
      dbid_owner.delete();
      last_burst.delete();
      line_bad  <= 1'b0;
      order_bad <= 1'b0;
    end else begin
      automatic logic line_fail = 1'b0;
      automatic logic order_fail = 1'b0;

      // completions: both CompData beats in, or Comp and both data beats out
      if (xp_ib_dat.valid && xp_ib_dat.flit.opcode == DAT_COMP_DATA &&
          32'(xp_ib_dat.flit.txn_id) < Txns) begin
        automatic int t = int'(xp_ib_dat.flit.txn_id);
        if (txns[t].held && !txns[t].write) begin
          txns[t].beats[xp_ib_dat.flit.data_id] = 1'b1;
          if (txns[t].beats == 2'b11) finish(t);
        end
      end
      if (xp_ib_rsp.valid && 32'(xp_ib_rsp.flit.txn_id) < Txns) begin
        automatic int t = int'(xp_ib_rsp.flit.txn_id);
        if (txns[t].held && txns[t].write) begin
          if (xp_ib_rsp.flit.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP})
            dbid_owner[{xp_ib_rsp.flit.src_id, xp_ib_rsp.flit.dbid}] = t;
          if (xp_ib_rsp.flit.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) txns[t].comp = 1'b1;
          if (txns[t].comp && txns[t].beats == 2'b11) finish(t);
        end
      end
      if (ib_xp_dat.valid) begin
        automatic dbid_key_t k = {ib_xp_dat.flit.tgt_id, DbidWidth'(ib_xp_dat.flit.txn_id)};
        if (dbid_owner.exists(k)) begin
          automatic int t = dbid_owner[k];
          txns[t].beats[ib_xp_dat.flit.data_id] = 1'b1;
          if (txns[t].beats == 2'b11) dbid_owner.delete(k);
          if (txns[t].comp && txns[t].beats == 2'b11) finish(t);
        end
      end

      // a first REQ flit holds its line until the request is complete
      if (ib_xp_req.valid && ib_xp_req.flit.allow_retry && 32'(ib_xp_req.flit.txn_id) < Txns) begin
        automatic int t = int'(ib_xp_req.flit.txn_id);
        automatic txn_t n;
        n.held   = 1'b1;
        n.write  = t >= lse_io_br_pkg::ReadEntries;
        n.line   = ib_xp_req.flit.addr[PaWidth-1:LineOffsetWidth];
        n.stream = {info[t].port, info[t].id};
        n.burst  = info[t].burst;
        n.comp   = 1'b0;
        n.beats  = '0;
        foreach (txns[u]) begin
          if (txns[u].held && txns[u].line == n.line) line_fail = 1'b1;
          // two bursts of one port and AWID never have writes in flight together
          if (n.write && txns[u].held && txns[u].write && txns[u].stream == n.stream &&
              txns[u].burst != n.burst)
            order_fail = 1'b1;
        end
        if (n.write) begin
          if (last_burst.exists(n.stream) && last_burst[n.stream] != n.burst) bursts_followed++;
          last_burst[n.stream] = n.burst;
        end
        if (used_lines.exists(n.line)) lines_met++;
        used_lines[n.line] = n.line;
        txns[t] = n;
        sends_checked++;
      end

      line_bad  <= line_fail;
      order_bad <= order_fail;
    end
  end

  // PROPERTIES
  a_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_bad);
  a_same_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad);

  final
    $display(
        "lse_io_bridge_sva %m: %0d requests checked, %0d to a line used before, %0d writes of a later burst of one ID",
        sends_checked,
        lines_met,
        bursts_followed
    );

endmodule
