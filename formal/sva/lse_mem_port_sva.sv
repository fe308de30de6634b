// Simulation checker of the memory port's read-after-write and write-after-write order per line.
module lse_mem_port_sva (
    input logic clk,
    input logic rst_n,

    input lse_pkg::req_chan_t xp_mp_req,
    input lse_pkg::dat_chan_t mp_xp_dat,
    input lse_pkg::axi_ax_t   mp_mem_aw,
    input logic               mp_mem_awvalid,
    input logic               mem_mp_awready,
    input lse_pkg::axi_b_t    mem_mp_b,
    input logic               mem_mp_bvalid,
    input logic               mp_mem_bready,
    input lse_pkg::axi_ax_t   mp_mem_ar,
    input logic               mp_mem_arvalid,
    input logic               mem_mp_arready
);
  import lse_pkg::*;

  typedef logic [NodeIdWidth+TxnIdWidth-1:0] key_t;

  typedef struct {
    int   arrived;
    int   issued;
    int   done;
    int   reads;
    qos_t waiting_qos[$];
  } line_t;

  typedef struct {
    line_addr_t line;
    logic [1:0] beats;
  } read_t;

  line_t      lines     [line_addr_t];
  read_t      reads     [key_t];
  line_addr_t aw_line   [int];
  longint     writes_checked = 0;
  longint     reads_checked = 0;
  longint     reads_behind = 0;
  longint     writes_behind = 0;

  logic       axi_bad;
  logic       order_bad;
  logic       raw_bad;
  logic       home_bad;

  function automatic line_addr_t line_of(pa_t addr);
    return addr[PaWidth-1:LineOffsetWidth];
  endfunction

  function automatic void touch(line_addr_t line);
    line_t empty;
    if (!lines.exists(line)) lines[line] = empty;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines.delete();
      reads.delete();
      aw_line.delete();
      axi_bad   <= 1'b0;
      order_bad <= 1'b0;
      raw_bad   <= 1'b0;
      home_bad  <= 1'b0;
    end else begin
      automatic logic axi_fail = 1'b0;
      automatic logic order_fail = 1'b0;
      automatic logic raw_fail = 1'b0;
      automatic logic home_fail = 1'b0;
      automatic logic b_known = 1'b0;
      automatic line_addr_t b_line = '0;

      // the slot of a B may take a new AW in the same cycle
      if (mem_mp_bvalid && mp_mem_bready && aw_line.exists(int'(mem_mp_b.id))) begin
        b_known = 1'b1;
        b_line = aw_line[int'(mem_mp_b.id)];
        aw_line.delete(int'(mem_mp_b.id));
      end

      // AW: no other write of the line on AXI, and the oldest waiting write goes
      if (mp_mem_awvalid && mem_mp_awready) begin
        automatic line_addr_t line = line_of(mp_mem_aw.addr);
        touch(line);
        if (lines[line].issued != lines[line].done) axi_fail = 1'b1;
        if (lines[line].waiting_qos.size() == 0) order_fail = 1'b1;
        else if (lines[line].waiting_qos.pop_front() != mp_mem_aw.qos) order_fail = 1'b1;
        lines[line].issued++;
        aw_line[int'(mp_mem_aw.id)] = line;
        writes_checked++;
      end

      // AR: the home sends no write of a line while its read is out, so every
      // write of the line that has arrived is older than the read
      if (mp_mem_arvalid && mem_mp_arready) begin
        automatic line_addr_t line = line_of(mp_mem_ar.addr);
        touch(line);
        if (lines[line].done != lines[line].arrived) raw_fail = 1'b1;
        reads_checked++;
      end

      // a B counts from the next cycle on, so a request sent in the cycle of
      // the B it waits for fails
      if (b_known) lines[b_line].done++;

      // read completions
      if (mp_xp_dat.valid && mp_xp_dat.flit.opcode == DAT_COMP_DATA) begin
        automatic key_t k = {mp_xp_dat.flit.tgt_id, mp_xp_dat.flit.txn_id};
        if (reads.exists(k)) begin
          reads[k].beats[mp_xp_dat.flit.data_id] = 1'b1;
          if (reads[k].beats == 2'b11) begin
            lines[reads[k].line].reads--;
            reads.delete(k);
          end
        end
      end

      // arrivals
      if (xp_mp_req.valid) begin
        automatic line_addr_t line = line_of(xp_mp_req.flit.addr);
        automatic key_t k = {xp_mp_req.flit.src_id, xp_mp_req.flit.txn_id};
        touch(line);
        unique case (xp_mp_req.flit.opcode)
          REQ_READ_NO_SNP: begin
            automatic read_t r;
            r.line  = line;
            r.beats = '0;
            reads[k] = r;
            lines[line].reads++;
            if (lines[line].arrived != lines[line].done) reads_behind++;
          end
          REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL: begin
            if (lines[line].reads != 0) home_fail = 1'b1;
            if (lines[line].arrived != lines[line].done) writes_behind++;
            lines[line].arrived++;
            lines[line].waiting_qos.push_back(xp_mp_req.flit.qos);
          end
          default: ;
        endcase
      end

      axi_bad   <= axi_fail;
      order_bad <= order_fail;
      raw_bad   <= raw_fail;
      home_bad  <= home_fail;
    end
  end

  // PROPERTIES
  a_write_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !axi_bad);
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad);
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !raw_bad);
  // the home's rule that makes every arrived write older than an open read
  m_no_write_under_read :
  assume property (@(posedge clk) disable iff (!rst_n) !home_bad);

  final
    $display(
        "lse_mem_port_sva %m: %0d writes and %0d reads checked, %0d writes behind a write, %0d reads behind a write",
        writes_checked,
        reads_checked,
        writes_behind,
        reads_behind
    );

endmodule
