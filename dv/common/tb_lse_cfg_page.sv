module tb;

  import lse_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  `include "tb_common.svh"

  localparam node_type_e NodeType = NODE_SLICE;
  localparam node_id_t NodeId = 7'h2a;
  localparam int unsigned Children = 3;
  localparam logic [29:0][7:0] ChildPages = {
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h00,
    8'h63,
    8'h52,
    8'h41
  };
  localparam int unsigned ErrSources = 3;

  // REGISTER OFFSETS (bytes)
  localparam int unsigned RegNodeInfo = 'h000;
  localparam int unsigned RegChildCount = 'h004;
  localparam int unsigned RegChildPage0 = 'h008;
  localparam int unsigned RegErrStatus = 'h080;
  localparam int unsigned RegErrAddrLow = 'h084;
  localparam int unsigned RegErrAddrHigh = 'h088;
  localparam int unsigned RegErrSyndrome = 'h08c;
  localparam int unsigned RegErrCeCount = 'h090;
  localparam int unsigned RegErrCeThreshold = 'h094;
  localparam int unsigned RegErrControl = 'h098;

  // DUT
  cfg_req_t xp_dev_cfg;
  cfg_rsp_t dev_xp_cfg;
  cfg_req_t page_unit_cfg;
  cfg_rsp_t unit_page_cfg;
  err_event_t [ErrSources-1:0] unit_page_err;
  ras_irq_t page_misc_irq;

  lse_cfg_page #(
      .NodeType(NodeType),
      .NodeId(NodeId),
      .Children(Children),
      .ChildPages(ChildPages),
      .ErrSources(ErrSources)
  ) u_cfg_page (
      .clk(clk),
      .rst_n(rst_n),
      .xp_dev_cfg(xp_dev_cfg),
      .dev_xp_cfg(dev_xp_cfg),
      .page_unit_cfg(page_unit_cfg),
      .unit_page_cfg(unit_page_cfg),
      .unit_page_err(unit_page_err),
      .page_misc_irq(page_misc_irq)
  );

  // RECORD MODEL
  typedef struct {
    bit valid;
    bit overflow;
    int unsigned err_class;
    bit addr_valid;
    longint unsigned addr;
    int unsigned syndrome;
    int unsigned source;
    int unsigned ce_count;
    int unsigned ce_threshold;
    bit ce_over;
    bit [2:0] irq_enable;
    bit held_deferred;
    bit held_uncorrected;
    bit held_uncontainable;
  } model_t;

  model_t model;

  function automatic model_t model_reset();
    model_t m;
    m.valid = 0;
    m.overflow = 0;
    m.err_class = 0;
    m.addr_valid = 0;
    m.addr = 0;
    m.syndrome = 0;
    m.source = 0;
    m.ce_count = 0;
    m.ce_threshold = 0;
    m.ce_over = 0;
    m.irq_enable = 3'b111;
    m.held_deferred = 0;
    m.held_uncorrected = 0;
    m.held_uncontainable = 0;
    return m;
  endfunction

  function automatic logic [31:0] model_read(int unsigned byte_offset);
    logic [31:0] value = '0;
    case (byte_offset)
      RegNodeInfo: value = {17'h0, NodeId, 4'h0, NodeType};
      RegChildCount: value = Children;
      RegErrStatus: begin
        value[0]   = model.valid;
        value[1]   = model.overflow;
        value[2]   = model.addr_valid;
        value[5:4] = model.err_class[1:0];
        value[8]   = model.ce_over;
        value[12]  = model.held_deferred;
        value[13]  = model.held_uncorrected;
        value[14]  = model.held_uncontainable;
      end
      RegErrAddrLow: value = model.addr[31:0];
      RegErrAddrHigh: value = {16'h0, model.addr[47:32]};
      RegErrSyndrome: value = {8'h0, 8'(model.source), 16'(model.syndrome)};
      RegErrCeCount: value = model.ce_count;
      RegErrCeThreshold: value = model.ce_threshold;
      RegErrControl: value = {29'h0, model.irq_enable};
      default: begin
        if (byte_offset >= RegChildPage0 && byte_offset < RegChildPage0 + 4 * Children)
          value = ChildPages[(byte_offset-RegChildPage0)/4];
      end
    endcase
    return value;
  endfunction

  function automatic int unsigned merge16(int unsigned old, logic [31:0] wdata, logic [3:0] strb);
    int unsigned result = old;
    if (strb[0]) result = (result & 'hff00) | (wdata & 'h00ff);
    if (strb[1]) result = (result & 'h00ff) | (wdata & 'hff00);
    return result;
  endfunction

  // One clock edge of the record, given this cycle's access and events.
  function automatic void model_step(logic write, int unsigned byte_offset, logic [3:0] strb,
                                     logic [31:0] wdata, err_event_t [ErrSources-1:0] events);
    int unsigned events_seen = 0;
    int unsigned corrected = 0;
    int top = -1;
    int unsigned top_source = 0;
    int unsigned count;

    if (write && byte_offset == RegErrStatus) begin
      if (strb[0] && wdata[0]) begin
        model.valid = 0;
        model.overflow = 0;
        model.err_class = 0;
        model.addr_valid = 0;
        model.addr = 0;
        model.syndrome = 0;
        model.source = 0;
        model.ce_over = 0;
        model.held_deferred = 0;
        model.held_uncorrected = 0;
        model.held_uncontainable = 0;
      end
      if (strb[0] && wdata[1]) model.overflow = 0;
      if (strb[1] && wdata[8]) model.ce_over = 0;
    end
    if (write && byte_offset == RegErrCeThreshold)
      model.ce_threshold = merge16(model.ce_threshold, wdata, strb);
    if (write && byte_offset == RegErrControl && strb[0]) model.irq_enable = wdata[2:0];
    count = model.ce_count;
    if (write && byte_offset == RegErrCeCount) count = merge16(count, wdata, strb);

    for (int i = 0; i < ErrSources; i++) begin
      if (events[i].valid) begin
        events_seen++;
        if (events[i].err_class == ERR_CORRECTED) corrected++;
        if (events[i].err_class == ERR_DEFERRED) model.held_deferred = 1;
        if (events[i].err_class == ERR_UNCORRECTED) model.held_uncorrected = 1;
        if (events[i].err_class == ERR_UNCONTAINABLE) model.held_uncontainable = 1;
        if (int'(events[i].err_class) > top) begin
          top = int'(events[i].err_class);
          top_source = i;
        end
      end
    end

    if (events_seen > 0) begin
      if (model.valid || events_seen > 1) model.overflow = 1;
      if (!model.valid || top > int'(model.err_class)) begin
        model.valid = 1;
        model.err_class = top;
        model.addr_valid = events[top_source].addr_valid;
        model.addr = events[top_source].addr;
        model.syndrome = events[top_source].syndrome;
        model.source = top_source;
      end
    end

    count += corrected;
    if (count > 'hffff) count = 'hffff;
    model.ce_count = count;
    if (corrected > 0 && model.ce_threshold != 0 && count >= model.ce_threshold) model.ce_over = 1;
  endfunction

  function automatic ras_irq_t model_irq();
    ras_irq_t irq;
    irq.fault = model.irq_enable[0] && (model.held_deferred || model.ce_over);
    irq.recovery = model.irq_enable[1] && model.held_uncorrected;
    irq.critical = model.irq_enable[2] && model.held_uncontainable;
    return irq;
  endfunction

  // CYCLE ENGINE
  // Inputs for the next edge are set in next_*; step() checks the outputs, applies
  // the inputs and advances one cycle.
  logic next_access;
  logic next_write;
  int unsigned next_offset;
  logic [3:0] next_strb;
  logic [31:0] next_wdata;
  err_event_t [ErrSources-1:0] next_events;

  logic response_due;
  logic [31:0] response_rdata;
  logic response_err;
  logic [31:0] last_rdata;
  logic unit_request_due;
  cfg_req_t unit_request;
  int unit_countdown;
  logic [31:0] unit_rdata;
  logic unit_err;
  logic busy;
  logic unit_seen;

  task automatic step();
    check(page_misc_irq == model_irq(), $sformatf(
          "irq %b, model %b (ce_over %b held %b%b%b count %0d threshold %0d)",
          page_misc_irq,
          model_irq(),
          model.ce_over,
          model.held_deferred,
          model.held_uncorrected,
          model.held_uncontainable,
          model.ce_count,
          model.ce_threshold
          ));
    if (response_due) begin
      check(
          dev_xp_cfg.valid && dev_xp_cfg.rdata == response_rdata && dev_xp_cfg.err == response_err,
          $sformatf(
          "response valid %b rdata %h err %b, expected %h %b",
          dev_xp_cfg.valid,
          dev_xp_cfg.rdata,
          dev_xp_cfg.err,
          response_rdata,
          response_err
          ));
      last_rdata = dev_xp_cfg.rdata;
      busy = 1'b0;
    end else begin
      check(!dev_xp_cfg.valid, "response without access");
    end
    if (unit_request_due) begin
      check(
          page_unit_cfg.valid && page_unit_cfg.write == unit_request.write &&
            page_unit_cfg.offset == unit_request.offset && page_unit_cfg.strb == unit_request.strb &&
            page_unit_cfg.wdata == unit_request.wdata,
          "unit request does not match the access");
    end else begin
      check(!page_unit_cfg.valid, "unit request without access");
    end
    unit_seen = page_unit_cfg.valid;
    response_due = 1'b0;
    unit_request_due = 1'b0;

    // unit answer
    unit_page_cfg = '0;
    if (unit_countdown > 0) begin
      unit_countdown--;
      if (unit_countdown == 0) begin
        unit_page_cfg.valid = 1'b1;
        unit_page_cfg.err = unit_err;
        unit_page_cfg.rdata = unit_rdata;
        response_due = 1'b1;
        response_rdata = unit_rdata;
        response_err = unit_err;
      end
    end
    if (unit_seen) begin
      unit_countdown = 1 + int'(rand32() % 4);
      unit_rdata = rand32();
      unit_err = chance(20);
    end

    // access
    xp_dev_cfg = '0;
    if (next_access) begin
      busy = 1'b1;
      xp_dev_cfg.valid = 1'b1;
      xp_dev_cfg.write = next_write;
      xp_dev_cfg.offset = CfgOffsetWidth'(next_offset >> 2);
      xp_dev_cfg.strb = next_strb;
      xp_dev_cfg.wdata = next_wdata;
      if (next_offset < 'h100) begin
        response_due   = 1'b1;
        response_rdata = next_write ? '0 : model_read(next_offset);
        response_err   = 1'b0;
      end else begin
        unit_request_due = 1'b1;
        unit_request = xp_dev_cfg;
      end
    end
    unit_page_err = next_events;
    model_step(next_access && next_write, next_offset, next_strb, next_wdata, next_events);

    next_access = 1'b0;
    next_events = '0;
    @(negedge clk);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic access (logic write, int unsigned byte_offset, logic [31:0] wdata,
                         logic [3:0] strb = 4'hf);
    next_access = 1'b1;
    next_write  = write;
    next_offset = byte_offset;
    next_wdata  = wdata;
    next_strb   = strb;
    step();
    while (busy) step();
  endtask

  task automatic read(int unsigned byte_offset, output logic [31:0] value);
    access (1'b0, byte_offset, '0);
    value = last_rdata;
  endtask

  function automatic err_event_t make_event(err_class_e err_class, longint unsigned addr,
                                            int unsigned syndrome);
    err_event_t event_value;
    event_value.valid = 1'b1;
    event_value.err_class = err_class;
    event_value.addr = pa_t'(addr);
    event_value.addr_valid = 1'b1;
    event_value.syndrome = 16'(syndrome);
    return event_value;
  endfunction

  task automatic raise(int unsigned source, err_event_t event_value);
    next_events[source] = event_value;
    step();
  endtask

  task automatic clear_record();
    access (1'b1, RegErrStatus, 32'h0000_0001);
  endtask

  // DIRECTED CASES
  // Each expected value below is written out from the register rules rather than
  // taken from the model, so the model itself is cross-checked.
  task automatic directed();
    logic [31:0] value;

    read(RegNodeInfo, value);
    check(value[3:0] == NODE_SLICE && value[14:8] == NodeId, "node information");
    read(RegChildCount, value);
    check(value == 3, "child count");
    read(RegChildPage0 + 4, value);
    check(value == 'h52, "child page 1");
    read(RegChildPage0 + 12, value);
    check(value == 0, "child page past the count");

    // first error kept, later one sets overflow
    raise(1, make_event(ERR_DEFERRED, 48'h1234_5678_9abc, 'h11));
    raise(0, make_event(ERR_CORRECTED, 48'h0000_0000_0040, 'h22));
    read(RegErrStatus, value);
    check(value[0] && value[1] && value[5:4] == ERR_DEFERRED && value[12],
          "deferred kept over corrected");
    read(RegErrAddrLow, value);
    check(value == 32'h5678_9abc, "address low");
    read(RegErrAddrHigh, value);
    check(value == 32'h1234, "address high");
    read(RegErrSyndrome, value);
    check(value == 32'h0001_0011, "syndrome and source");
    check(page_misc_irq.fault && !page_misc_irq.recovery && !page_misc_irq.critical,
          "deferred raises fault");

    // more severe class overwrites
    raise(2, make_event(ERR_UNCONTAINABLE, 48'h0000_dead_0000, 'h33));
    read(RegErrStatus, value);
    check(value[5:4] == ERR_UNCONTAINABLE && value[1], "uncontainable overwrites deferred");
    check(page_misc_irq.critical && page_misc_irq.fault, "critical held with fault");
    clear_record();
    read(RegErrStatus, value);
    check(value[14:0] == '0, "record cleared");
    check(page_misc_irq == '0, "interrupts cleared with the record");

    // uncorrected raises recovery only
    raise(0, make_event(ERR_UNCORRECTED, 48'h40, 'h1));
    check(!page_misc_irq.fault && page_misc_irq.recovery && !page_misc_irq.critical, "recovery");
    access (1'b1, RegErrControl, 32'h0000_0005);
    check(!page_misc_irq.recovery, "recovery masked");
    access (1'b1, RegErrControl, 32'h0000_0007);
    clear_record();

    // threshold crossing and saturation
    access (1'b1, RegErrCeCount, 32'h0);
    access (1'b1, RegErrCeThreshold, 32'd3);
    raise(0, make_event(ERR_CORRECTED, 48'h80, 'h5));
    raise(0, make_event(ERR_CORRECTED, 48'h80, 'h5));
    check(!page_misc_irq.fault, "fault before the threshold");
    raise(0, make_event(ERR_CORRECTED, 48'h80, 'h5));
    idle(1);
    check(page_misc_irq.fault, "fault at the threshold");
    read(RegErrCeCount, value);
    check(value == 3, "corrected count");
    access (1'b1, RegErrStatus, 32'h0000_0100);
    check(!page_misc_irq.fault, "threshold status cleared");
    access (1'b1, RegErrCeCount, 32'h0000_fffe);
    next_events[0] = make_event(ERR_CORRECTED, 48'h0, 'h0);
    next_events[1] = make_event(ERR_CORRECTED, 48'h0, 'h0);
    next_events[2] = make_event(ERR_CORRECTED, 48'h0, 'h0);
    step();
    read(RegErrCeCount, value);
    check(value == 32'h0000_ffff, "corrected count saturates");
    clear_record();
    access (1'b1, RegErrCeThreshold, 32'h0);
    access (1'b1, RegErrCeCount, 32'h0);

    // unit registers pass through
    access (1'b0, 'h100, '0);
    access (1'b1, 'hffc, 32'hcafe_f00d, 4'h3);
  endtask

  // RANDOM CASES
  function automatic int unsigned random_offset();
    int unsigned pick = rand32() % 100;
    if (pick < 45) return 'h080 + 4 * (rand32() % 8);
    if (pick < 60) return 4 * (rand32() % 32);
    if (pick < 70) return 'h0a0 + 4 * (rand32() % 24);
    return 'h100 + 4 * (rand32() % 960);
  endfunction

  function automatic logic [31:0] random_wdata(int unsigned byte_offset);
    case (byte_offset)
      RegErrStatus: return chance(30) ? 32'h1 : rand32();
      RegErrCeThreshold: return chance(80) ? rand32() % 24 : rand32();
      RegErrCeCount: return chance(50) ? 32'hfff0 + rand32() % 16 : rand32() % 8;
      RegErrControl: return rand32();
      default: return rand32();
    endcase
  endfunction

  task automatic random_traffic(int unsigned cycles, int unsigned event_percent);
    repeat (cycles) begin
      if (!busy && chance(40)) begin
        next_access = 1'b1;
        next_write  = chance(40);
        next_offset = random_offset();
        next_strb   = 4'(rand32());
        next_wdata  = random_wdata(next_offset);
      end
      if (chance(event_percent)) begin
        for (int i = 0; i < ErrSources; i++) begin
          if (chance(50)) begin
            next_events[i].valid = 1'b1;
            next_events[i].err_class = chance(60) ? ERR_CORRECTED : err_class_e'(rand32() % 4);
            next_events[i].addr = pa_t'({rand32(), rand32()});
            next_events[i].addr_valid = chance(80);
            next_events[i].syndrome = 16'(rand32());
          end
        end
      end
      step();
    end
  endtask

  initial begin
    seed_from_plusarg(61);
    xp_dev_cfg = '0;
    unit_page_cfg = '0;
    unit_page_err = '0;
    next_access = 1'b0;
    next_events = '0;
    response_due = 1'b0;
    unit_request_due = 1'b0;
    unit_countdown = 0;
    busy = 1'b0;
    model = model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    directed();
    random_traffic(20000, 10);
    random_traffic(5000, 60);

    // reset in mid-traffic, then an access in the first cycle after it
    random_traffic(37, 30);
    #2 rst_n = 1'b0;
    model = model_reset();
    response_due = 1'b0;
    unit_request_due = 1'b0;
    unit_countdown = 0;
    busy = 1'b0;
    xp_dev_cfg = '0;
    unit_page_cfg = '0;
    unit_page_err = '0;
    @(negedge clk);
    rst_n = 1'b1;
    directed();
    random_traffic(5000, 20);
    finish_test();
  end

  initial watchdog(60000);

endmodule
