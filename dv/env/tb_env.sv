// Self-test of the testbench models without the fabric.
module tb_env;
  timeunit 1ns; timeprecision 1ps;
  import lse_pkg::*;
  import lse_dv_pkg::*;

  logic clk = 0;
  always #5 clk = ~clk;
  always @(negedge clk) dv_cycle++;

  lse_axi_if axi (clk);

  lse_ref_model ref_model;
  lse_axi_mem_model mem;
  int unsigned self_passed = 0;
  int unsigned self_failed = 0;

  function automatic void expect_ok(bit ok, string what);
    if (ok) self_passed++;
    else begin
      self_failed++;
      $display("[%0d] FAIL %s", dv_cycle, what);
    end
  endfunction

  // Runs a step that must trip exactly the reference model's checks, and takes
  // the provoked failures back out of the totals.
  int unsigned failed_before;
  function automatic void arm();
    failed_before = lse_report::failed;
    lse_report::quiet = 1;
  endfunction

  function automatic void expect_caught(string what);
    bit caught = lse_report::failed > failed_before;
    lse_report::failed = failed_before;
    lse_report::quiet  = 0;
    expect_ok(caught, {"model misses: ", what});
  endfunction

  function automatic void expect_clean(string what);
    expect_ok(lse_report::failed == failed_before, {"model flags a legal case: ", what});
    lse_report::quiet = 0;
  endfunction

  // FLITS
  function automatic req_flit_t req(req_op_e op, int unsigned txn_id, dv_line_t line);
    req_flit_t flit = '0;
    flit.opcode = op;
    flit.src_id = cluster_node_id(BUILD_SMALL, 0);
    flit.txn_id = txn_id_t'(txn_id);
    flit.addr = line_to_pa(line);
    flit.allow_retry = 1;
    flit.exp_comp_ack = op_is_read(op) && op != REQ_READ_ONCE;
    return flit;
  endfunction

  function automatic dat_flit_t beat(int cluster, int unsigned txn_id, resp_e resp, bit data_id,
                                     dv_data_t line_value);
    dat_flit_t flit = '0;
    flit.opcode = DAT_COMP_DATA;
    flit.tgt_id = cluster_node_id(BUILD_SMALL, cluster);
    flit.src_id = slice_node_id(BUILD_SMALL, 0);
    flit.home_nid = slice_node_id(BUILD_SMALL, 0);
    flit.txn_id = txn_id_t'(txn_id);
    flit.resp = resp;
    flit.data_id = data_id;
    flit.comp_ack_req = 1;
    flit.data = line_value[256*data_id+:256];
    return flit;
  endfunction

  function automatic rsp_flit_t rsp(int cluster, rsp_op_e op, int unsigned txn_id, resp_e resp);
    rsp_flit_t flit = '0;
    flit.opcode = op;
    flit.tgt_id = cluster_node_id(BUILD_SMALL, cluster);
    flit.src_id = slice_node_id(BUILD_SMALL, 0);
    flit.txn_id = txn_id_t'(txn_id);
    flit.resp   = resp;
    return flit;
  endfunction

  task automatic read_line(int cluster, int unsigned txn_id, dv_line_t line, resp_e resp,
                           dv_data_t value, bit check_data);
    ref_model.observe_req(cluster, req(REQ_READ_SHARED, txn_id, line));
    ref_model.observe_dat(cluster, beat(cluster, txn_id, resp, 1, value));
    ref_model.observe_dat(cluster, beat(cluster, txn_id, resp, 0, value));
    if (check_data) ref_model.check_read(cluster, line, value, '0, dv_cycle, "read");
    ref_model.set_state(cluster, line, comp_resp_state(resp));
    ref_model.comp_ack_sent(cluster, txn_id);
  endtask

  // REFERENCE MODEL CASES
  task automatic ref_model_cases();
    dv_line_t line = 42'h100;
    dv_data_t stored;
    ref_model = new(BUILD_SMALL);

    arm();
    read_line(0, 1, line, RESP_UC, dv_initial_line(line), 1);
    expect_clean("ReadShared completes with UC and initial data");
    expect_ok(ref_model.txns.size() == 0, "read record closed after CompAck");

    arm();
    ref_model.observe_dat(0, beat(0, 1, RESP_UC, 0, dv_initial_line(line)));
    expect_caught("CompData after the request completed");

    arm();
    ref_model.observe_req(0, req(REQ_READ_UNIQUE, 2, line + 1));
    ref_model.observe_dat(0, beat(0, 2, RESP_SC, 0, dv_initial_line(line + 1)));
    expect_caught("ReadUnique completed in SC");
    ref_model.txns.delete();

    arm();
    ref_model.observe_req(0, req(REQ_READ_SHARED, 3, line + 2));
    ref_model.observe_dat(0, beat(0, 3, RESP_SC, 0, dv_initial_line(line + 2)));
    ref_model.observe_dat(0, beat(0, 3, RESP_SC, 0, dv_initial_line(line + 2)));
    expect_caught("one CompData beat twice");
    ref_model.txns.delete();

    arm();
    ref_model.set_state(1, line, CL_SC);
    expect_caught("SC taken while another cluster holds UC");

    arm();
    ref_model.set_state(1, line, CL_I);
    ref_model.set_state(0, line, CL_UD);
    stored = ~dv_initial_line(line);
    ref_model.store(0, line, stored);
    ref_model.set_state(0, line, CL_I);
    read_line(2, 4, line, RESP_SC, stored, 1);
    expect_clean("read returns the stored value");

    arm();
    ref_model.check_read(3, line, dv_initial_line(line), '0, dv_cycle, "stale read");
    expect_caught("read returns the value from before the store");

    arm();
    ref_model.check_read(3, line, stored, 8'h01, dv_cycle, "poisoned read");
    expect_caught("poison where none is possible");

    arm();
    ref_model.note_mem_poison(line, 8'h01);
    ref_model.check_read(3, line, stored, 8'h01, dv_cycle, "poisoned read");
    expect_clean("poison after memory returned it");

    arm();
    ref_model.observe_req(1, req(REQ_WRITE_UNIQUE_FULL, 5, line + 3));
    ref_model.observe_rsp(1, rsp(1, RSP_COMP, 5, RESP_I));
    ref_model.observe_rsp(1, rsp(1, RSP_COMP, 5, RESP_I));
    expect_caught("two Comps for one write");
    ref_model.txns.delete();

    arm();
    ref_model.observe_req(1, req(REQ_EVICT, 6, line + 4));
    ref_model.observe_rsp(1, rsp(1, RSP_COMP_DBID_RESP, 6, RESP_I));
    expect_caught("CompDBIDResp for an Evict");
    ref_model.txns.delete();

    arm();
    ref_model.observe_req(1, req(REQ_READ_CLEAN, 7, line + 5));
    ref_model.observe_rsp(1, rsp(1, RSP_RETRY_ACK, 7, RESP_I));
    begin
      req_flit_t again = req(REQ_READ_CLEAN, 7, line + 5);
      again.allow_retry = 0;
      ref_model.observe_req(1, again);
    end
    ref_model.observe_dat(1, beat(1, 7, RESP_UC, 0, dv_initial_line(line + 5)));
    ref_model.observe_dat(1, beat(1, 7, RESP_UC, 1, dv_initial_line(line + 5)));
    ref_model.comp_ack_sent(1, 7);
    expect_clean("retried ReadClean resent without AllowRetry and completed");

    arm();
    ref_model.observe_req(1, req(REQ_READ_CLEAN, 8, line + 6));
    ref_model.final_check(1);
    expect_caught("request left open at the end");
    ref_model.txns.delete();

    arm();
    ref_model.note_mem_write(line + 7, ~dv_initial_line(line + 7), '1, '0);
    expect_caught("memory written with a value the line never held");
  endtask

  // MEMORY MODEL CASES
  logic [1:0] last_rresp;
  logic [3:0] last_ruser;
  data_t last_data[2];
  longint unsigned read_cycles;

  task automatic axi_write(logic [7:0] id, dv_line_t line, dv_data_t value,
                           output logic [1:0] bresp);
    axi_ax_t aw = '0;
    aw.id = id;
    aw.addr = line_to_pa(line);
    aw.len = 1;
    aw.size = 5;
    aw.burst = AxiBurstIncr;
    axi.aw <= aw;
    axi.awvalid <= 1;
    do @(posedge clk); while (axi.awready !== 1'b1);
    axi.awvalid <= 0;
    for (int beat_index = 0; beat_index < 2; beat_index++) begin
      axi_w_t w = '0;
      w.data = value[256*beat_index+:256];
      w.strb = '1;
      w.last = beat_index == 1;
      axi.w <= w;
      axi.wvalid <= 1;
      do @(posedge clk); while (axi.wready !== 1'b1);
    end
    axi.wvalid <= 0;
    axi.bready <= 1;
    do @(posedge clk); while (axi.bvalid !== 1'b1);
    bresp = axi.b.resp;
    axi.bready <= 0;
  endtask

  task automatic axi_read(logic [7:0] id, dv_line_t line);
    axi_ax_t ar = '0;
    longint unsigned start = dv_cycle;
    ar.id = id;
    ar.addr = line_to_pa(line);
    ar.len = 1;
    ar.size = 5;
    ar.burst = AxiBurstIncr;
    axi.ar <= ar;
    axi.arvalid <= 1;
    do @(posedge clk); while (axi.arready !== 1'b1);
    axi.arvalid <= 0;
    axi.rready  <= 1;
    last_rresp = AxiRespOkay;
    last_ruser = '0;
    for (int beat_index = 0; beat_index < 2; beat_index++) begin
      do @(posedge clk); while (axi.rvalid !== 1'b1);
      last_data[beat_index] = axi.r.data;
      if (axi.r.resp != AxiRespOkay) last_rresp = axi.r.resp;
      last_ruser |= axi.r.user;
    end
    axi.rready <= 0;
    read_cycles = dv_cycle - start;
  endtask

  task automatic mem_cases();
    dv_line_t line = 42'h2000;
    dv_data_t value = ~dv_initial_line(line);
    logic [1:0] bresp;
    mem = new("mem", axi, null, 1);
    mem.jitter = 0;
    fork
      mem.run();
    join_none

    axi_read(3, line);
    expect_ok({last_data[1], last_data[0]} == dv_initial_line(line) && last_rresp == AxiRespOkay,
              "unwritten line reads its initial pattern");
    expect_ok(read_cycles >= 100 && read_cycles <= 110, $sformatf(
              "read latency %0d cycles, programmed 100", read_cycles));

    axi_write(1, line, value, bresp);
    axi_read(4, line);
    expect_ok(bresp == AxiRespOkay && {last_data[1], last_data[0]} == value,
              "line reads back what was written");

    mem.inject_read_poison(line, 8'h21);
    axi_read(5, line);
    expect_ok(last_ruser == 4'h3 && last_rresp == AxiRespOkay, "RUSER poison on request");

    mem.inject_write_error(line + 1, AxiRespSlvErr);
    axi_write(2, line + 1, value, bresp);
    axi_read(6, line + 1);
    expect_ok(bresp == AxiRespSlvErr && last_rresp == AxiRespSlvErr,
              "failed write makes the next read fail");
    axi_read(7, line + 1);
    expect_ok(last_rresp == AxiRespSlvErr, "and every read after it");
    axi_write(2, line + 1, value, bresp);
    axi_read(8, line + 1);
    expect_ok(bresp == AxiRespOkay && last_rresp == AxiRespOkay,
              "a good write clears the failed state");

    mem.inject_read_error(line + 2, AxiRespDecErr);
    axi_read(9, line + 2);
    expect_ok(last_rresp == AxiRespDecErr, "read error on request");

    // several IDs in flight come back in more than one order
    mem.jitter = 40;
    begin
      axi_ax_t ar = '0;
      int unsigned order[$];
      ar.len   = 1;
      ar.size  = 5;
      ar.burst = AxiBurstIncr;
      axi.rready <= 1;
      for (int i = 0; i < 16; i++) begin
        ar.id   = 8'(i);
        ar.addr = line_to_pa(line + 16 + i);
        axi.ar <= ar;
        axi.arvalid <= 1;
        do @(posedge clk); while (axi.arready !== 1'b1);
      end
      axi.arvalid <= 0;
      while (order.size() < 32) begin
        @(posedge clk);
        if (axi.rvalid === 1'b1) order.push_back(axi.r.id);
      end
      axi.rready <= 0;
      expect_ok(mem.reordered != 0, "responses reordered across IDs");
      for (int i = 0; i < 32; i += 2)
      expect_ok(order[i] == order[i+1], "beats of a burst stay together");
    end
  endtask

  initial begin
    axi.awvalid = 0;
    axi.wvalid = 0;
    axi.arvalid = 0;
    axi.bready = 0;
    axi.rready = 0;
    lse_dv_cov::inst = new();
    ref_model_cases();
    mem_cases();
    self_passed += lse_report::passed;
    self_failed += lse_report::failed;
    $display("%0d passed, %0d failed", self_passed, self_failed);
    if (self_failed != 0) $fatal(1);
    $finish;
  end

  initial begin
    repeat (20000) @(posedge clk);
    $display("watchdog: self-test did not finish");
    $display("%0d passed, %0d failed", self_passed, self_failed + 1);
    $fatal(1);
  end
endmodule
