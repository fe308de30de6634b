// AXI4 memory model with latency, reordering, error responses and the failed-write contract.
module mem_axi_model
  import lse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  axi_ax_t aw,
    input  logic    awvalid,
    output logic    awready,
    input  axi_w_t  w,
    input  logic    wvalid,
    output logic    wready,
    output axi_b_t  b,
    output logic    bvalid,
    input  logic    bready,
    input  axi_ax_t ar,
    input  logic    arvalid,
    output logic    arready,
    output axi_r_t  r,
    output logic    rvalid,
    input  logic    rready,

    input int unsigned latency,
    input int unsigned jitter,
    input int unsigned ready_percent,  // chance of each READY being high
    input bit          reorder,

    output int unsigned read_error_beats,
    output int unsigned write_errors
);

  // LINE CONTENTS
  // Lines never written hold a pattern made from their address.
  typedef struct {
    bit [511:0] data;
    bit [7:0]   poison;
    bit         failed;
  } line_t;

  line_t lines[line_addr_t];
  bit written[line_addr_t];

  function automatic line_t fetch(line_addr_t line);
    line_t value;
    if (lines.exists(line)) return lines[line];
    for (int i = 0; i < 16; i++) value.data[32*i+:32] = 32'(line) * 32'd2654435761 + 32'(i);
    value.poison = '0;
    value.failed = 1'b0;
    return value;
  endfunction

  // Lines with the top six line bits 3F fail every read. Bits 1:0 choose the
  // failing beats (both when zero) and bit 2 picks DECERR over SLVERR.
  function automatic bit [1:0] read_error_beats_of(line_addr_t line);
    if (line[LineAddrWidth-1-:6] != 6'h3F) return 2'b00;
    return (line[1:0] == 2'b00) ? 2'b11 : line[1:0];
  endfunction

  // Lines with the top six line bits 3E fail their first write.
  function automatic bit fails_first_write(line_addr_t line);
    return line[LineAddrWidth-1-:6] == 6'h3E;
  endfunction

  // READS
  typedef struct {
    bit [7:0]   id;
    line_addr_t line;
    line_t      value;
    longint     due;
    int         beat;
  } read_t;

  typedef struct {
    bit [7:0]   id;
    line_addr_t line;
    bit [1:0]   resp;
    longint     due;
  } write_t;

  read_t reads[$];
  axi_ax_t aw_queue[$];
  axi_w_t w_beats[$];
  write_t b_queue[$];
  longint cycle;

  function automatic int unsigned pick(int unsigned count);
    return reorder ? $urandom_range(count - 1, 0) : 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      aw_queue.delete();
      w_beats.delete();
      b_queue.delete();
      lines.delete();
      written.delete();
      cycle <= 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      read_error_beats <= 0;
      write_errors <= 0;
    end else begin
      cycle <= cycle + 1;

      // address and data acceptance
      if (arvalid && arready) begin
        read_t entry;
        entry.id = ar.id;
        entry.line = ar.addr[PaWidth-1:LineOffsetWidth];
        entry.value = fetch(entry.line);
        entry.due = cycle + longint'(latency) + longint'($urandom_range(jitter, 0));
        entry.beat = 0;
        reads.push_back(entry);
      end
      if (awvalid && awready) aw_queue.push_back(aw);
      if (wvalid && wready) w_beats.push_back(w);

      // a write takes effect when its address and both beats are in
      while (aw_queue.size() > 0 && w_beats.size() >= 2) begin
        axi_ax_t address;
        axi_w_t beat[2];
        line_addr_t line;
        line_t value;
        write_t done;
        address = aw_queue.pop_front();
        beat[0] = w_beats.pop_front();
        beat[1] = w_beats.pop_front();
        line = address.addr[PaWidth-1:LineOffsetWidth];
        value = fetch(line);
        done.id = address.id;
        done.line = line;
        done.due = cycle + longint'(latency) + longint'($urandom_range(jitter, 0));
        if (fails_first_write(line) && !written.exists(line)) begin
          done.resp = line[0] ? AxiRespDecErr : AxiRespSlvErr;
          value.failed = 1'b1;
          write_errors <= write_errors + 1;
        end else begin
          done.resp = AxiRespOkay;
          value.failed = 1'b0;
          for (int k = 0; k < 2; k++) begin
            for (int g = 0; g < GranulesPerBeat; g++) begin
              if (beat[k].strb[8*g+:8] != '0) value.poison[4*k+g] = beat[k].user[g];
            end
            for (int i = 0; i < ByteEnWidth; i++) begin
              if (beat[k].strb[i]) value.data[256*k+8*i+:8] = beat[k].data[8*i+:8];
            end
          end
        end
        written[line] = 1'b1;
        lines[line]   = value;
        b_queue.push_back(done);
      end

      // B channel
      if (!bvalid || bready) begin
        int ready_index[$];
        bvalid <= 1'b0;
        ready_index.delete();
        for (int i = 0; i < b_queue.size(); i++)
        if (b_queue[i].due <= cycle) ready_index.push_back(i);
        if (ready_index.size() > 0) begin
          int chosen;
          chosen = ready_index[pick(ready_index.size())];
          b.id   <= b_queue[chosen].id;
          b.resp <= b_queue[chosen].resp;
          bvalid <= 1'b1;
          b_queue.delete(chosen);
        end
      end

      // R channel: a beat per cycle, bursts of different IDs may interleave
      if (!rvalid || rready) begin
        int ready_index[$];
        rvalid <= 1'b0;
        ready_index.delete();
        for (int i = 0; i < reads.size(); i++) if (reads[i].due <= cycle) ready_index.push_back(i);
        if (ready_index.size() > 0) begin
          int chosen;
          bit [1:0] err_beats;
          bit [1:0] resp;
          chosen = ready_index[pick(ready_index.size())];
          err_beats = read_error_beats_of(reads[chosen].line);
          resp = AxiRespOkay;
          if (reads[chosen].value.failed) resp = AxiRespSlvErr;
          else if (err_beats[reads[chosen].beat])
            resp = reads[chosen].line[2] ? AxiRespDecErr : AxiRespSlvErr;
          if (resp != AxiRespOkay) read_error_beats <= read_error_beats + 1;
          r.id   <= reads[chosen].id;
          r.data <= reads[chosen].value.data[256*reads[chosen].beat+:256];
          r.user <= reads[chosen].value.poison[4*reads[chosen].beat+:4];
          r.resp <= resp;
          r.last <= (reads[chosen].beat == 1);
          rvalid <= 1'b1;
          if (reads[chosen].beat == 1) reads.delete(chosen);
          else reads[chosen].beat = 1;
        end
      end

      awready <= ($urandom_range(99, 0) < ready_percent);
      wready  <= ($urandom_range(99, 0) < ready_percent);
      arready <= ($urandom_range(99, 0) < ready_percent);
    end
  end

endmodule
