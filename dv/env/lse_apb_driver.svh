class lse_apb_driver;
  virtual lse_apb_if vif;
  int unsigned timeout = 20000;
  int unsigned accesses = 0;
  longint unsigned last_wait = 0;  // cycles PREADY was low in the latest access

  function new(virtual lse_apb_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  function logic [19:0] address(logic [7:0] page, int unsigned byte_offset);
    return {page, 10'(byte_offset >> 2), 2'b00};
  endfunction

  // Setup phase starts on the next rising edge, so a caller that has just seen
  // an edge presents the access in the cycle that follows it.
  task automatic access (bit write, logic [19:0] addr, logic [31:0] wdata, logic [3:0] strb,
                         output logic [31:0] rdata, output bit slverr, output bit timed_out);
    longint unsigned start;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : '0;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    start = dv_cycle;
    timed_out = 0;
    do begin
      @(posedge vif.clk);
      if (dv_cycle - start > timeout) begin
        timed_out = 1;
        break;
      end
    end while (vif.pready !== 1'b1);
    last_wait = dv_cycle - start;
    rdata = vif.prdata;
    slverr = vif.pslverr === 1'b1;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
    lse_report::check(!timed_out, $sformatf("APB access to %05h got no PREADY", addr));
    if (!timed_out && !write)
      lse_report::check(!$isunknown(rdata), $sformatf("APB read of %05h returned X", addr));
  endtask

  task automatic read(logic [7:0] page, int unsigned byte_offset, output logic [31:0] rdata,
                      output bit slverr);
    bit timed_out;
    access (0, address(page, byte_offset), '0, 4'h0, rdata, slverr, timed_out);
    if (timed_out) slverr = 1;
  endtask

  task automatic write(logic [7:0] page, int unsigned byte_offset, logic [31:0] wdata,
                       output bit slverr);
    logic [31:0] unused;
    bit timed_out;
    access (1, address(page, byte_offset), wdata, 4'hf, unused, slverr, timed_out);
    if (timed_out) slverr = 1;
  endtask
endclass
