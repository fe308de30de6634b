module xp_env #(
    parameter int unsigned X = 1,
    parameter int unsigned Y = 1,
    parameter int unsigned Dim = 4,
    parameter int unsigned DevPorts = 2,
    parameter logic [3:0] DevPresent = 4'b0011,
    parameter int unsigned RandomCycles = 4000
) (
    input  logic clk,
    output logic done
);
  import lse_pkg::*;
  import xp_tb_pkg::*;

  localparam int unsigned Ports = 4 + DevPorts;
  localparam int unsigned Depth = 4;
  localparam int unsigned MeshSinkDepth = 4;
  localparam int unsigned DevSinkDepth = 8;
  localparam int unsigned FlowFlits = 32;
  localparam int unsigned ErrSources = 4 * Ports;
  localparam logic [3:0][7:0] DevPages = {
    dev_page(make_node_id(X, Y, 3)),
    dev_page(make_node_id(X, Y, 2)),
    dev_page(make_node_id(X, Y, 1)),
    dev_page(make_node_id(X, Y, 0))
  };
  localparam logic [7:0] OwnPage = xp_page(Y * Dim + X);

  logic rst_n;
  int   passes;
  int   fails;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      if (fails <= 20) $display("FAIL xp(%0d,%0d): %s", X, Y, what);
    end
  endtask

  // TESTBENCH SIDE OF THE LINKS
  vec_t                     src_flit        [Channels][Ports];
  logic                     src_valid       [Channels][Ports];
  logic                     sink_crd        [Channels][Ports];
  vec_t                     out_flit        [Channels][Ports];
  logic                     out_valid       [Channels][Ports];
  logic                     in_crd          [Channels][Ports];

  cfg_flit_t                ring_in_q;
  cfg_flit_t                ring_out;
  cfg_req_t  [DevPorts-1:0] xp_dev_cfg;
  cfg_rsp_t  [DevPorts-1:0] dev_xp_cfg_q;
  ras_irq_t                 xp_misc_irq;

  // DUT PORTS
  req_chan_t [         3:0] mesh_xp_req;
  req_chan_t [         3:0] xp_mesh_req;
  logic      [         3:0] xp_mesh_req_crd;
  logic      [         3:0] mesh_xp_req_crd;
  req_chan_t [DevPorts-1:0] dev_xp_req;
  req_chan_t [DevPorts-1:0] xp_dev_req;
  logic      [DevPorts-1:0] xp_dev_req_crd;
  logic      [DevPorts-1:0] dev_xp_req_crd;
  rsp_chan_t [         3:0] mesh_xp_rsp;
  rsp_chan_t [         3:0] xp_mesh_rsp;
  logic      [         3:0] xp_mesh_rsp_crd;
  logic      [         3:0] mesh_xp_rsp_crd;
  rsp_chan_t [DevPorts-1:0] dev_xp_rsp;
  rsp_chan_t [DevPorts-1:0] xp_dev_rsp;
  logic      [DevPorts-1:0] xp_dev_rsp_crd;
  logic      [DevPorts-1:0] dev_xp_rsp_crd;
  snp_chan_t [         3:0] mesh_xp_snp;
  snp_chan_t [         3:0] xp_mesh_snp;
  logic      [         3:0] xp_mesh_snp_crd;
  logic      [         3:0] mesh_xp_snp_crd;
  snp_chan_t [DevPorts-1:0] dev_xp_snp;
  snp_chan_t [DevPorts-1:0] xp_dev_snp;
  logic      [DevPorts-1:0] xp_dev_snp_crd;
  logic      [DevPorts-1:0] dev_xp_snp_crd;
  dat_chan_t [         3:0] mesh_xp_dat;
  dat_chan_t [         3:0] xp_mesh_dat;
  logic      [         3:0] xp_mesh_dat_crd;
  logic      [         3:0] mesh_xp_dat_crd;
  dat_chan_t [DevPorts-1:0] dev_xp_dat;
  dat_chan_t [DevPorts-1:0] xp_dev_dat;
  logic      [DevPorts-1:0] xp_dev_dat_crd;
  logic      [DevPorts-1:0] dev_xp_dat_crd;

  for (genvar d = 0; d < 4; d++) begin : g_req_mesh
    assign mesh_xp_req[d] = {src_valid[0][d], src_flit[0][d][ReqFlitWidth-1:0]};
    assign in_crd[0][d] = xp_mesh_req_crd[d];
    assign out_valid[0][d] = xp_mesh_req[d].valid;
    assign out_flit[0][d] = vec_t'(xp_mesh_req[d].flit);
    assign mesh_xp_req_crd[d] = sink_crd[0][d];
  end

  for (genvar p = 0; p < DevPorts; p++) begin : g_req_dev
    assign dev_xp_req[p] = {src_valid[0][4+p], src_flit[0][4+p][ReqFlitWidth-1:0]};
    assign in_crd[0][4+p] = xp_dev_req_crd[p];
    assign out_valid[0][4+p] = xp_dev_req[p].valid;
    assign out_flit[0][4+p] = vec_t'(xp_dev_req[p].flit);
    assign dev_xp_req_crd[p] = sink_crd[0][4+p];
  end

  for (genvar d = 0; d < 4; d++) begin : g_rsp_mesh
    assign mesh_xp_rsp[d] = {src_valid[1][d], src_flit[1][d][RspFlitWidth-1:0]};
    assign in_crd[1][d] = xp_mesh_rsp_crd[d];
    assign out_valid[1][d] = xp_mesh_rsp[d].valid;
    assign out_flit[1][d] = vec_t'(xp_mesh_rsp[d].flit);
    assign mesh_xp_rsp_crd[d] = sink_crd[1][d];
  end

  for (genvar p = 0; p < DevPorts; p++) begin : g_rsp_dev
    assign dev_xp_rsp[p] = {src_valid[1][4+p], src_flit[1][4+p][RspFlitWidth-1:0]};
    assign in_crd[1][4+p] = xp_dev_rsp_crd[p];
    assign out_valid[1][4+p] = xp_dev_rsp[p].valid;
    assign out_flit[1][4+p] = vec_t'(xp_dev_rsp[p].flit);
    assign dev_xp_rsp_crd[p] = sink_crd[1][4+p];
  end

  for (genvar d = 0; d < 4; d++) begin : g_snp_mesh
    assign mesh_xp_snp[d] = {src_valid[2][d], src_flit[2][d][SnpFlitWidth-1:0]};
    assign in_crd[2][d] = xp_mesh_snp_crd[d];
    assign out_valid[2][d] = xp_mesh_snp[d].valid;
    assign out_flit[2][d] = vec_t'(xp_mesh_snp[d].flit);
    assign mesh_xp_snp_crd[d] = sink_crd[2][d];
  end

  for (genvar p = 0; p < DevPorts; p++) begin : g_snp_dev
    assign dev_xp_snp[p] = {src_valid[2][4+p], src_flit[2][4+p][SnpFlitWidth-1:0]};
    assign in_crd[2][4+p] = xp_dev_snp_crd[p];
    assign out_valid[2][4+p] = xp_dev_snp[p].valid;
    assign out_flit[2][4+p] = vec_t'(xp_dev_snp[p].flit);
    assign dev_xp_snp_crd[p] = sink_crd[2][4+p];
  end

  for (genvar d = 0; d < 4; d++) begin : g_dat_mesh
    assign mesh_xp_dat[d] = {src_valid[3][d], src_flit[3][d][DatFlitWidth-1:0]};
    assign in_crd[3][d] = xp_mesh_dat_crd[d];
    assign out_valid[3][d] = xp_mesh_dat[d].valid;
    assign out_flit[3][d] = vec_t'(xp_mesh_dat[d].flit);
    assign mesh_xp_dat_crd[d] = sink_crd[3][d];
  end

  for (genvar p = 0; p < DevPorts; p++) begin : g_dat_dev
    assign dev_xp_dat[p] = {src_valid[3][4+p], src_flit[3][4+p][DatFlitWidth-1:0]};
    assign in_crd[3][4+p] = xp_dev_dat_crd[p];
    assign out_valid[3][4+p] = xp_dev_dat[p].valid;
    assign out_flit[3][4+p] = vec_t'(xp_dev_dat[p].flit);
    assign dev_xp_dat_crd[p] = sink_crd[3][4+p];
  end

  lse_xp #(
      .X(X),
      .Y(Y),
      .Dim(Dim),
      .DevPorts(DevPorts),
      .DevPresent(DevPresent),
      .DevPages(DevPages)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .mesh_xp_req(mesh_xp_req),
      .xp_mesh_req_crd(xp_mesh_req_crd),
      .xp_mesh_req(xp_mesh_req),
      .mesh_xp_req_crd(mesh_xp_req_crd),
      .dev_xp_req(dev_xp_req),
      .xp_dev_req_crd(xp_dev_req_crd),
      .xp_dev_req(xp_dev_req),
      .dev_xp_req_crd(dev_xp_req_crd),
      .mesh_xp_rsp(mesh_xp_rsp),
      .xp_mesh_rsp_crd(xp_mesh_rsp_crd),
      .xp_mesh_rsp(xp_mesh_rsp),
      .mesh_xp_rsp_crd(mesh_xp_rsp_crd),
      .dev_xp_rsp(dev_xp_rsp),
      .xp_dev_rsp_crd(xp_dev_rsp_crd),
      .xp_dev_rsp(xp_dev_rsp),
      .dev_xp_rsp_crd(dev_xp_rsp_crd),
      .mesh_xp_snp(mesh_xp_snp),
      .xp_mesh_snp_crd(xp_mesh_snp_crd),
      .xp_mesh_snp(xp_mesh_snp),
      .mesh_xp_snp_crd(mesh_xp_snp_crd),
      .dev_xp_snp(dev_xp_snp),
      .xp_dev_snp_crd(xp_dev_snp_crd),
      .xp_dev_snp(xp_dev_snp),
      .dev_xp_snp_crd(dev_xp_snp_crd),
      .mesh_xp_dat(mesh_xp_dat),
      .xp_mesh_dat_crd(xp_mesh_dat_crd),
      .xp_mesh_dat(xp_mesh_dat),
      .mesh_xp_dat_crd(mesh_xp_dat_crd),
      .dev_xp_dat(dev_xp_dat),
      .xp_dev_dat_crd(xp_dev_dat_crd),
      .xp_dev_dat(xp_dev_dat),
      .dev_xp_dat_crd(dev_xp_dat_crd),
      .ring_xp_cfg(ring_in_q),
      .xp_ring_cfg(ring_out),
      .xp_dev_cfg(xp_dev_cfg),
      .dev_xp_cfg(dev_xp_cfg_q),
      .xp_misc_irq(xp_misc_irq)
  );

  // TRAFFIC CONTROL
  bit       traffic_on;
  bit       flow_on;
  int       flow_chan;
  int       flow_in;
  int       flow_out;
  node_id_t flow_tgt;
  int       flow_left;
  int       flow_first;
  int       flow_last;
  int       flow_arrivals;
  int       send_rate           [Channels] [Ports];
  int       crd_rate            [Channels] [Ports];
  int       header_permille;
  int       data_permille;
  int       unroutable_permille;

  // MODEL STATE
  int       cycle;
  int       src_credits         [Channels] [Ports];
  int       sink_outstanding    [Channels] [Ports];
  int       sink_pending        [Channels] [Ports];
  vec_t     expect_q            [Channels] [Ports] [Ports][$];
  int       in_flight;
  int       received            [Channels];
  int       header_injected;
  int       data_bad_flits;
  int       unroutable_flits;
  int       expect_uncontainable[Channels] [Ports];
  int       expect_deferred     [Channels] [Ports];
  int       seen_uncontainable  [Channels] [Ports];
  int       seen_deferred       [Channels] [Ports];
  int       bound_errors;
  node_id_t unroutable_targets  [       $];

  function automatic int sink_depth(int unsigned port);
    return (port < 4) ? MeshSinkDepth : DevSinkDepth;
  endfunction

  function automatic node_id_t pick_target();
    int unsigned x;
    int unsigned y;
    int unsigned port;
    if (unroutable_targets.size() != 0 && $urandom_range(999) < unroutable_permille)
      return unroutable_targets[$urandom_range(unroutable_targets.size()-1)];
    if ($urandom_range(99) < 40) begin
      x = X;
      y = Y;
    end else begin
      x = $urandom_range(Dim - 1);
      y = $urandom_range(Dim - 1);
    end
    do
    port = $urandom_range(3);
    while (!(x != X || y != Y || (port < DevPorts && DevPresent[port])));
    return make_node_id(x, y, port);
  endfunction

  task automatic clear_model();
    for (int c = 0; c < Channels; c++) begin
      received[c] = 0;
      for (int p = 0; p < Ports; p++) begin
        src_credits[c][p] = 0;
        sink_outstanding[c][p] = 0;
        sink_pending[c][p] = sink_depth(p);
        expect_uncontainable[c][p] = 0;
        expect_deferred[c][p] = 0;
        seen_uncontainable[c][p] = 0;
        seen_deferred[c][p] = 0;
        for (int o = 0; o < Ports; o++) expect_q[c][p][o].delete();
      end
    end
    in_flight = 0;
    header_injected = 0;
    data_bad_flits = 0;
    unroutable_flits = 0;
  endtask

  // FLIT SOURCE
  task automatic make_flit(input int c, input int p, input node_id_t tgt, input bit flow,
                           output vec_t flit);
    vec_t expected;
    bit   header_bad;
    logic data_bad;
    int   dst;
    int   position;

    flit = mask_width(c, random_vec());
    flit[age_lsb(c)+:AgeWidth] = flow ? '0 : AgeWidth'($urandom_range(7));
    flit[tgt_lsb(c)+:NodeIdWidth] = tgt;
    flit[src_lsb(c)+:NodeIdWidth] = NodeIdWidth'(p);
    flit = seal(c, flit);

    // Header faults avoid the target and source fields, which the scoreboard keys on.
    header_bad = !flow && $urandom_range(999) < header_permille;
    if (header_bad) begin
      do
      position = $urandom_range(chan_width(c) - 1, age_lsb(c) - prot_width(c));
      while (position >= src_lsb(
          c
      ) && position < tgt_lsb(
          c
      ) + NodeIdWidth || position >= age_lsb(
          c
      ) && position < age_lsb(
          c
      ) + AgeWidth);
      flit[position] = !flit[position];
      header_injected++;
    end

    if (c == ChanDat && !flow && $urandom_range(999) < data_permille) begin
      flit[$urandom_range(DataWidth+ByteEnWidth-1)] ^= 1'b1;
      if ($urandom_range(3) == 0) flit[$urandom_range(DataWidth-1)] ^= 1'b1;
    end

    expected = expect_after_input(c, flit, data_bad);
    if (data_bad) data_bad_flits++;
    dst = route(X, Y, Dim, DevPorts, DevPresent, tgt);

    if (dst < 0) begin
      unroutable_flits++;
    end else begin
      expect_q[c][p][dst].push_back(expected);
      in_flight++;
    end

    if (header_bad || dst < 0) expect_uncontainable[c][p]++;
    else if (data_bad) expect_deferred[c][p]++;
  endtask

  // PER-CYCLE DRIVERS AND SCOREBOARD
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        for (int p = 0; p < Ports; p++) begin
          src_valid[c][p] <= 1'b0;
          sink_crd[c][p]  <= 1'b0;
        end
      end
    end else begin
      cycle++;
      for (int c = 0; c < Channels; c++) begin
        for (int p = 0; p < Ports; p++) begin
          automatic int   pending_before = sink_pending[c][p];
          automatic bit   send = 1'b0;
          automatic vec_t flit;

          // sink: arrival
          if (out_valid[c][p]) begin
            automatic vec_t got = out_flit[c][p];
            automatic int   src = int'(get_src(c, got));
            if (sink_outstanding[c][p] == 0) begin
              bound_errors++;
              check(0, $sformatf("ch%0d out%0d: flit without credit", c, p));
            end
            sink_outstanding[c][p]--;
            sink_pending[c][p]++;
            if (src >= Ports) begin
              check(0, $sformatf("ch%0d out%0d: unknown source %0d", c, p, src));
            end else if (expect_q[c][src][p].size() == 0) begin
              check(0, $sformatf("ch%0d out%0d: unexpected flit from %0d", c, p, src));
            end else begin
              automatic vec_t want = expect_q[c][src][p].pop_front();
              in_flight--;
              received[c]++;
              check(clear_age(c, got) == clear_age(c, want) && get_age(c, got) >= get_age(c, want),
                    $sformatf(
                    "ch%0d in%0d out%0d: flit differs\n got  %h\n want %h", c, src, p, got, want));
            end
            if (flow_on && c == flow_chan && p == flow_out) begin
              if (flow_arrivals == 0) flow_first = cycle;
              flow_last = cycle;
              flow_arrivals++;
            end
          end

          // sink: credit return, never for a slot freed at this edge
          if (pending_before > 0 && $urandom_range(99) < crd_rate[c][p]) begin
            sink_crd[c][p] <= 1'b1;
            sink_pending[c][p]--;
            sink_outstanding[c][p]++;
          end else begin
            sink_crd[c][p] <= 1'b0;
          end

          // source: a credit is used from the edge after its pulse
          if (src_credits[c][p] > 0) begin
            if (flow_on) send = c == flow_chan && p == flow_in && flow_left > 0;
            else if (traffic_on) send = $urandom_range(99) < send_rate[c][p];
          end
          if (send) begin
            make_flit(c, p, flow_on ? flow_tgt : pick_target(), flow_on, flit);
            src_valid[c][p] <= 1'b1;
            src_flit[c][p]  <= flit;
            src_credits[c][p]--;
            if (flow_on) flow_left--;
          end else begin
            src_valid[c][p] <= 1'b0;
          end
          if (in_crd[c][p]) src_credits[c][p]++;
          if (src_credits[c][p] > Depth) begin
            bound_errors++;
            check(0, $sformatf("ch%0d in%0d: %0d credits", c, p, src_credits[c][p]));
          end
        end
      end
    end
  end

  // ERROR EVENT MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < ErrSources; i++) begin
        automatic err_event_t event_seen = u_dut.page_err[i];
        automatic int c = i / Ports;
        automatic int p = i % Ports;
        if (event_seen.valid) begin
          if (event_seen.syndrome[13:12] != 2'(c) || event_seen.syndrome[10:8] != 3'(p))
            check(0, $sformatf("event %0d: syndrome %h", i, event_seen.syndrome));
          // cause against class: data parity alone is deferred, the rest uncontainable
          case (event_seen.syndrome[15:14])
            2'd2:
            if (event_seen.err_class != ERR_DEFERRED)
              check(0, $sformatf(
                    "event %0d: data parity cause with class %0d", i, event_seen.err_class));
            2'd1, 2'd3:
            if (event_seen.err_class != ERR_UNCONTAINABLE)
              check(0, $sformatf(
                    "event %0d: cause %0d with class %0d",
                    i,
                    event_seen.syndrome[15:14],
                    event_seen.err_class
                    ));
            default:
            check(0, $sformatf("event %0d: no cause in syndrome %h", i, event_seen.syndrome));
          endcase
          if (event_seen.err_class == ERR_UNCONTAINABLE) seen_uncontainable[c][p]++;
          else if (event_seen.err_class == ERR_DEFERRED) seen_deferred[c][p]++;
          else check(0, $sformatf("event %0d: class %0d", i, event_seen.err_class));
        end
      end
    end
  end

  // DEVICE PAGES
  int dev_wait[DevPorts];
  cfg_req_t dev_req[DevPorts];

  function automatic logic [31:0] dev_answer(int p, cfg_req_t request);
    return {4'hd, 3'd0, request.write, 6'd0, request.offset, DevPages[p]};
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < DevPorts; p++) begin
      dev_xp_cfg_q[p] <= '0;
      if (!rst_n) begin
        dev_wait[p] = 0;
      end else if (dev_wait[p] > 0) begin
        dev_wait[p]--;
        if (dev_wait[p] == 0)
          dev_xp_cfg_q[p] <= '{valid: 1'b1, err: 1'b0, rdata: dev_answer(p, dev_req[p])};
      end
      if (rst_n && xp_dev_cfg[p].valid) begin
        dev_req[p]  = xp_dev_cfg[p];
        dev_wait[p] = 1 + $urandom_range(3);
      end
    end
  end

  // RING ACCESS
  task automatic ring_send(input cfg_flit_t flit, output cfg_flit_t answer, output int latency);
    @(posedge clk);
    ring_in_q <= flit;
    @(posedge clk);
    ring_in_q <= '0;
    latency = 1;
    answer  = '0;
    while (!ring_out.valid && latency < 100) begin
      @(posedge clk);
      latency++;
    end
    answer = ring_out;
  endtask

  task automatic ring_read(input logic [7:0] page, input logic [9:0] offset,
                           output logic [31:0] data, output bit ok);
    cfg_flit_t request = '0;
    cfg_flit_t answer;
    int latency;
    request.valid  = 1'b1;
    request.page   = page;
    request.offset = offset;
    request.strb   = '1;
    ring_send(request, answer, latency);
    ok = answer.valid && answer.is_rsp && !answer.err && answer.page == page &&
        answer.offset == offset;
    data = answer.data;
  endtask

  task automatic ring_write(input logic [7:0] page, input logic [9:0] offset,
                            input logic [31:0] data, output bit ok);
    cfg_flit_t request = '0;
    cfg_flit_t answer;
    int latency;
    request.valid  = 1'b1;
    request.write  = 1'b1;
    request.page   = page;
    request.offset = offset;
    request.strb   = '1;
    request.data   = data;
    ring_send(request, answer, latency);
    ok = answer.valid && answer.is_rsp && !answer.err && answer.page == page && answer.write;
  endtask

  // PHASES
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_rates(input int send_low, input int send_high, input int crd_low,
                           input int crd_high);
    for (int c = 0; c < Channels; c++) begin
      for (int p = 0; p < Ports; p++) begin
        send_rate[c][p] = $urandom_range(send_high, send_low);
        crd_rate[c][p]  = $urandom_range(crd_high, crd_low);
      end
    end
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    wait_cycles(3);
    clear_model();
    rst_n <= 1'b1;
    wait_cycles(2);
  endtask

  task automatic run_flow(input int c, input int in_port, input int out_port, input node_id_t tgt);
    flow_chan = c;
    flow_in = in_port;
    flow_out = out_port;
    flow_tgt = tgt;
    flow_left = FlowFlits;
    flow_arrivals = 0;
    flow_on = 1'b1;
    for (int wait_count = 0; wait_count < 400 && flow_arrivals < FlowFlits; wait_count++)
      @(posedge clk);
    flow_on = 1'b0;
    check(flow_arrivals == FlowFlits && flow_last - flow_first == FlowFlits - 1, $sformatf(
          "ch%0d flow %0d->%0d: %0d flits in %0d cycles",
          c,
          in_port,
          out_port,
          flow_arrivals,
          flow_last - flow_first + 1
          ));
    wait_cycles(10);
  endtask

  task automatic throughput_phase();
    set_rates(100, 100, 100, 100);
    for (int c = 0; c < Channels; c++) begin
      if (X + 1 < Dim) run_flow(c, 3, 1, make_node_id(X + 1, Y, 0));
      if (X > 0) run_flow(c, 1, 3, make_node_id(X - 1, Y, 0));
      if (Y + 1 < Dim) run_flow(c, 2, 0, make_node_id(X, Y + 1, 0));
      if (Y > 0) run_flow(c, 0, 2, make_node_id(X, Y - 1, 0));
      for (int p = 0; p < DevPorts; p++) begin
        if (DevPresent[p]) run_flow(c, 4 + (p + 1) % DevPorts, 4 + p, make_node_id(X, Y, p));
      end
    end
  endtask

  task automatic random_phase(input int cycles);
    traffic_on = 1'b1;
    for (int elapsed = 0; elapsed < cycles; elapsed += 250) begin
      set_rates(10, 100, 5, 100);
      wait_cycles(250);
    end
    traffic_on = 1'b0;
  endtask

  task automatic drain();
    set_rates(0, 0, 100, 100);
    for (int wait_count = 0; wait_count < 2000 && in_flight != 0; wait_count++) @(posedge clk);
    wait_cycles(20);
    check(in_flight == 0, $sformatf("%0d flits lost or stuck", in_flight));
    for (int c = 0; c < Channels; c++) begin
      for (int p = 0; p < Ports; p++) begin
        for (int o = 0; o < Ports; o++) begin
          if (expect_q[c][p][o].size() != 0)
            check(0, $sformatf(
                  "ch%0d %0d->%0d: %0d flits missing", c, p, o, expect_q[c][p][o].size()));
        end
      end
    end
  endtask

  task automatic check_errors();
    int total_uncontainable = 0;
    int total_deferred = 0;
    for (int c = 0; c < Channels; c++) begin
      for (int p = 0; p < Ports; p++) begin
        check(
            seen_uncontainable[c][p] == expect_uncontainable[c][p] &&
              seen_deferred[c][p] == expect_deferred[c][p],
            $sformatf(
            "ch%0d in%0d: events %0d/%0d, want %0d/%0d",
            c,
            p,
            seen_uncontainable[c][p],
            seen_deferred[c][p],
            expect_uncontainable[c][p],
            expect_deferred[c][p]
            ));
        total_uncontainable += expect_uncontainable[c][p];
        total_deferred += expect_deferred[c][p];
      end
    end
    check(total_uncontainable > 0 && total_deferred > 0, "no errors were injected");
    check(
        xp_misc_irq.critical == (total_uncontainable > 0) && xp_misc_irq.fault == (total_deferred > 0),
        $sformatf("irq %b", xp_misc_irq));
  endtask

  task automatic check_counters();
    logic [31:0] data;
    bit ok;
    ring_read(OwnPage, 10'h040, data, ok);
    check(ok && data == 32'(header_injected), $sformatf(
          "header errors %0d, want %0d", data, header_injected));
    ring_read(OwnPage, 10'h041, data, ok);
    check(ok && data == 32'(data_bad_flits), $sformatf(
          "data errors %0d, want %0d", data, data_bad_flits));
    ring_read(OwnPage, 10'h042, data, ok);
    check(ok && data == 32'(unroutable_flits), $sformatf(
          "unroutable %0d, want %0d", data, unroutable_flits));
    for (int c = 0; c < Channels; c++) begin
      ring_read(OwnPage, 10'h044 + 10'(c), data, ok);
      check(ok && data == 32'(received[c]), $sformatf(
            "ch%0d sent %0d, want %0d", c, data, received[c]));
    end
    ring_write(OwnPage, 10'h040, '0, ok);
    check(ok, "counter clear write");
    ring_read(OwnPage, 10'h040, data, ok);
    check(ok && data == '0, "header error count after clear");
    ring_read(OwnPage, 10'h0ff, data, ok);
    check(ok && data == '0, "unused unit offset reads zero");
  endtask

  task automatic check_pages();
    logic [31:0] data;
    bit ok;
    int children = 0;
    cfg_flit_t request;
    cfg_flit_t answer;
    int latency;

    ring_read(OwnPage, 10'h000, data, ok);
    check(ok && data[3:0] == NODE_XP && data[14:8] == make_node_id(X, Y, 0), $sformatf(
          "node info %h", data));
    for (int p = 0; p < DevPorts; p++) begin
      if (DevPresent[p]) begin
        ring_read(OwnPage, 10'h002 + 10'(children), data, ok);
        check(ok && data[7:0] == DevPages[p], $sformatf("child %0d page %h", children, data));
        children++;
      end
    end
    ring_read(OwnPage, 10'h001, data, ok);
    check(ok && data == 32'(children), $sformatf("child count %0d, want %0d", data, children));

    // device pages
    for (int p = 0; p < DevPorts; p++) begin
      request = '0;
      request.valid = 1'b1;
      request.page = DevPages[p];
      request.offset = 10'($urandom);
      request.write = 1'($urandom);
      request.strb = '1;
      request.data = $urandom;
      ring_send(request, answer, latency);
      if (DevPresent[p]) begin
        check(
            answer.valid && answer.is_rsp && !answer.err && answer.page == request.page &&
              answer.offset == request.offset && answer.write == request.write &&
              answer.data == dev_answer(
            p,
            '{valid: 1'b1, write: request.write, offset: request.offset, strb: '1, wdata: '0}
            ), $sformatf("device %0d page answer %h", p, answer));
      end else begin
        check(answer == request && latency == 2, $sformatf(
              "absent device %0d page %h latency %0d", p, answer, latency));
      end
    end

    // pages of others and responses pass in one stage
    request = '0;
    request.valid = 1'b1;
    request.page = 8'hff;
    request.offset = 10'h123;
    ring_send(request, answer, latency);
    check(answer == request && latency == 2, "foreign page passes");
    request.page   = OwnPage;
    request.is_rsp = 1'b1;
    request.data   = 32'h5a5a_0001;
    ring_send(request, answer, latency);
    check(answer == request && latency == 2, "response for own page passes");
  endtask

  // SEQUENCE
  initial begin
    done = 1'b0;
    passes = 0;
    fails = 0;
    cycle = 0;
    bound_errors = 0;
    traffic_on = 1'b0;
    flow_on = 1'b0;
    ring_in_q = '0;
    header_permille = 10;
    data_permille = 40;
    unroutable_permille = 15;
    for (int n = 0; n < 128; n += 2) begin
      if (route(X, Y, Dim, DevPorts, DevPresent, node_id_t'(n)) < 0)
        unroutable_targets.push_back(node_id_t'(n));
    end
    set_rates(0, 0, 100, 100);
    rst_n = 1'b0;
    clear_model();
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(10);

    throughput_phase();

    // random traffic, a reset in the middle of it, then random traffic again
    random_phase(RandomCycles / 2);
    apply_reset();
    random_phase(RandomCycles / 2);
    drain();
    check_errors();
    check_counters();
    check_pages();
    check(bound_errors == 0, "credit bounds");
    done = 1'b1;
  end

endmodule
