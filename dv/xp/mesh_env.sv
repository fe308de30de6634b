module mesh_env #(
    parameter lse_pkg::build_e Build = lse_pkg::BUILD_SMALL,
    parameter int unsigned RandomCycles = 3000
) (
    input  logic clk,
    output logic done
);
  import lse_pkg::*;
  import xp_tb_pkg::*;

  localparam int unsigned Dim = mesh_dim(Build);
  localparam int unsigned Xps = Dim * Dim;
  localparam int unsigned Nodes = 4 * Xps;
  localparam int unsigned SinkDepth = 8;
  localparam int unsigned Depth = 4;
  localparam int unsigned FlowFlits = 32;

  function automatic logic [15:0][3:0] present_map();
    logic [15:0][3:0] map = '0;
    for (int unsigned i = 0; i < Xps; i++) begin
      for (int unsigned p = 0; p < 4; p++) map[i][p] = dev_type(Build, i, p) != NODE_NONE;
    end
    return map;
  endfunction

  localparam logic [15:0][3:0] DevPresent = present_map();

  logic rst_n;
  int   passes;
  int   fails;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      fails++;
      if (fails <= 20) $display("FAIL mesh %0dx%0d: %s", Dim, Dim, what);
    end
  endtask

  // TESTBENCH SIDE OF THE DEVICE PORTS
  vec_t                     src_flit       [Channels][Nodes];
  logic                     src_valid      [Channels][Nodes];
  logic                     sink_crd       [Channels][Nodes];
  vec_t                     out_flit       [Channels][Nodes];
  logic                     out_valid      [Channels][Nodes];
  logic                     in_crd         [Channels][Nodes];

  cfg_flit_t                ring_in_q;
  cfg_flit_t                ring_out;
  cfg_req_t  [Xps-1:0][3:0] xp_dev_cfg;
  cfg_rsp_t  [Xps-1:0][3:0] dev_xp_cfg_q;
  ras_irq_t  [Xps-1:0]      xp_misc_irq;

  // DUT PORTS
  req_chan_t [Xps-1:0][3:0] dev_xp_req;
  req_chan_t [Xps-1:0][3:0] xp_dev_req;
  logic      [Xps-1:0][3:0] xp_dev_req_crd;
  logic      [Xps-1:0][3:0] dev_xp_req_crd;
  rsp_chan_t [Xps-1:0][3:0] dev_xp_rsp;
  rsp_chan_t [Xps-1:0][3:0] xp_dev_rsp;
  logic      [Xps-1:0][3:0] xp_dev_rsp_crd;
  logic      [Xps-1:0][3:0] dev_xp_rsp_crd;
  snp_chan_t [Xps-1:0][3:0] dev_xp_snp;
  snp_chan_t [Xps-1:0][3:0] xp_dev_snp;
  logic      [Xps-1:0][3:0] xp_dev_snp_crd;
  logic      [Xps-1:0][3:0] dev_xp_snp_crd;
  dat_chan_t [Xps-1:0][3:0] dev_xp_dat;
  dat_chan_t [Xps-1:0][3:0] xp_dev_dat;
  logic      [Xps-1:0][3:0] xp_dev_dat_crd;
  logic      [Xps-1:0][3:0] dev_xp_dat_crd;

  for (genvar n = 0; n < Nodes; n++) begin : g_node
    assign dev_xp_req[n/4][n%4] = {src_valid[0][n], src_flit[0][n][ReqFlitWidth-1:0]};
    assign in_crd[0][n] = xp_dev_req_crd[n/4][n%4];
    assign out_valid[0][n] = xp_dev_req[n/4][n%4].valid;
    assign out_flit[0][n] = vec_t'(xp_dev_req[n/4][n%4].flit);
    assign dev_xp_req_crd[n/4][n%4] = sink_crd[0][n];
    assign dev_xp_rsp[n/4][n%4] = {src_valid[1][n], src_flit[1][n][RspFlitWidth-1:0]};
    assign in_crd[1][n] = xp_dev_rsp_crd[n/4][n%4];
    assign out_valid[1][n] = xp_dev_rsp[n/4][n%4].valid;
    assign out_flit[1][n] = vec_t'(xp_dev_rsp[n/4][n%4].flit);
    assign dev_xp_rsp_crd[n/4][n%4] = sink_crd[1][n];
    assign dev_xp_snp[n/4][n%4] = {src_valid[2][n], src_flit[2][n][SnpFlitWidth-1:0]};
    assign in_crd[2][n] = xp_dev_snp_crd[n/4][n%4];
    assign out_valid[2][n] = xp_dev_snp[n/4][n%4].valid;
    assign out_flit[2][n] = vec_t'(xp_dev_snp[n/4][n%4].flit);
    assign dev_xp_snp_crd[n/4][n%4] = sink_crd[2][n];
    assign dev_xp_dat[n/4][n%4] = {src_valid[3][n], src_flit[3][n][DatFlitWidth-1:0]};
    assign in_crd[3][n] = xp_dev_dat_crd[n/4][n%4];
    assign out_valid[3][n] = xp_dev_dat[n/4][n%4].valid;
    assign out_flit[3][n] = vec_t'(xp_dev_dat[n/4][n%4].flit);
    assign dev_xp_dat_crd[n/4][n%4] = sink_crd[3][n];
  end

  lse_mesh #(
      .Dim(Dim),
      .DevPresent(DevPresent)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .dev_xp_req(dev_xp_req),
      .xp_dev_req_crd(xp_dev_req_crd),
      .xp_dev_req(xp_dev_req),
      .dev_xp_req_crd(dev_xp_req_crd),
      .dev_xp_rsp(dev_xp_rsp),
      .xp_dev_rsp_crd(xp_dev_rsp_crd),
      .xp_dev_rsp(xp_dev_rsp),
      .dev_xp_rsp_crd(dev_xp_rsp_crd),
      .dev_xp_snp(dev_xp_snp),
      .xp_dev_snp_crd(xp_dev_snp_crd),
      .xp_dev_snp(xp_dev_snp),
      .dev_xp_snp_crd(dev_xp_snp_crd),
      .dev_xp_dat(dev_xp_dat),
      .xp_dev_dat_crd(xp_dev_dat_crd),
      .xp_dev_dat(xp_dev_dat),
      .dev_xp_dat_crd(dev_xp_dat_crd),
      .mn_mesh_cfg(ring_in_q),
      .mesh_mn_cfg(ring_out),
      .xp_dev_cfg(xp_dev_cfg),
      .dev_xp_cfg(dev_xp_cfg_q),
      .xp_misc_irq(xp_misc_irq)
  );

  // NODES
  function automatic bit node_present(int n);
    return DevPresent[n/4][n%4];
  endfunction

  function automatic node_id_t node_id(int n);
    return make_node_id((n / 4) % Dim, (n / 4) / Dim, n % 4);
  endfunction

  function automatic int node_index(node_id_t id);
    return (int'(id[4:3]) * Dim + int'(id[6:5])) * 4 + int'(id[2:1]);
  endfunction

  // TRAFFIC CONTROL
  bit   traffic_on;
  bit   flow_on;
  int   flow_chan;
  int   flow_in;
  int   flow_out;
  int   flow_left;
  int   flow_first;
  int   flow_last;
  int   flow_sent;
  int   flow_arrivals;
  int   send_rate       [Channels] [   Nodes];
  int   crd_rate        [Channels] [   Nodes];
  int   present_nodes   [       $];

  // MODEL STATE
  int   cycle;
  int   src_credits     [Channels] [   Nodes];
  int   sink_outstanding[Channels] [   Nodes];
  int   sink_pending    [Channels] [   Nodes];
  vec_t expect_q        [int]      [       $];  // key: flow_key(channel, source, target)
  int   in_flight;
  int   forwarded       [     Xps] [Channels];
  int   bound_errors;

  function automatic int flow_key(int c, int src, int dst);
    return (c * Nodes + src) * Nodes + dst;
  endfunction

  task automatic count_path(input int c, input int src, input int dst);
    int x = (src / 4) % Dim;
    int y = (src / 4) / Dim;
    int tx = (dst / 4) % Dim;
    int ty = (dst / 4) / Dim;
    forwarded[y*Dim+x][c]++;
    while (x != tx) begin
      x += (tx > x) ? 1 : -1;
      forwarded[y*Dim+x][c]++;
    end
    while (y != ty) begin
      y += (ty > y) ? 1 : -1;
      forwarded[y*Dim+x][c]++;
    end
  endtask

  task automatic make_flit(input int c, input int src, input int dst, input bit flow,
                           output vec_t flit);
    flit = mask_width(c, random_vec());
    flit[age_lsb(c)+:AgeWidth] = flow ? '0 : AgeWidth'($urandom_range(3));
    flit[tgt_lsb(c)+:NodeIdWidth] = node_id(dst);
    flit[src_lsb(c)+:NodeIdWidth] = node_id(src);
    flit = seal(c, flit);
    expect_q[flow_key(c, src, dst)].push_back(flit);
    in_flight++;
    count_path(c, src, dst);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        for (int n = 0; n < Nodes; n++) begin
          src_valid[c][n] <= 1'b0;
          sink_crd[c][n]  <= 1'b0;
        end
      end
    end else begin
      cycle++;
      for (int c = 0; c < Channels; c++) begin
        for (int n = 0; n < Nodes; n++) begin
          automatic int   pending_before = sink_pending[c][n];
          automatic bit   send = 1'b0;
          automatic vec_t flit;
          automatic int   dst;

          // device sink
          if (out_valid[c][n]) begin
            automatic vec_t got = out_flit[c][n];
            automatic int   src = node_index(get_src(c, got));
            if (!node_present(n) || sink_outstanding[c][n] == 0) begin
              bound_errors++;
              check(0, $sformatf("ch%0d node %0d: flit without credit", c, n));
            end
            sink_outstanding[c][n]--;
            sink_pending[c][n]++;
            if (get_tgt(c, got) != node_id(n)) begin
              check(0, $sformatf("ch%0d node %0d: flit for %h", c, n, get_tgt(c, got)));
            end else if (!expect_q.exists(
                    flow_key(c, src, n)
                ) || expect_q[flow_key(
                    c, src, n
                )].size() == 0) begin
              check(0, $sformatf("ch%0d %0d->%0d: unexpected flit", c, src, n));
            end else begin
              automatic vec_t want = expect_q[flow_key(c, src, n)].pop_front();
              in_flight--;
              check(clear_age(c, got) == clear_age(c, want) && get_age(c, got) >= get_age(c, want),
                    $sformatf("ch%0d %0d->%0d: flit differs", c, src, n));
            end
            if (flow_on && c == flow_chan && n == flow_out) begin
              if (flow_arrivals == 0) flow_first = cycle;
              flow_last = cycle;
              flow_arrivals++;
            end
          end

          // device credit return
          if (node_present(n) && pending_before > 0 && $urandom_range(99) < crd_rate[c][n]) begin
            sink_crd[c][n] <= 1'b1;
            sink_pending[c][n]--;
            sink_outstanding[c][n]++;
          end else begin
            sink_crd[c][n] <= 1'b0;
          end

          // device source
          if (node_present(n) && src_credits[c][n] > 0) begin
            if (flow_on) send = c == flow_chan && n == flow_in && flow_left > 0;
            else if (traffic_on) send = $urandom_range(99) < send_rate[c][n];
          end
          if (send) begin
            dst = flow_on ? flow_out : present_nodes[$urandom_range(present_nodes.size()-1)];
            make_flit(c, n, dst, flow_on, flit);
            src_valid[c][n] <= 1'b1;
            src_flit[c][n]  <= flit;
            src_credits[c][n]--;
            if (flow_on) begin
              if (flow_left == FlowFlits) flow_sent = cycle;
              flow_left--;
            end
          end else begin
            src_valid[c][n] <= 1'b0;
          end
          if (in_crd[c][n]) src_credits[c][n]++;
          if (src_credits[c][n] > Depth) begin
            bound_errors++;
            check(0, $sformatf("ch%0d node %0d: %0d credits", c, n, src_credits[c][n]));
          end
        end
      end
    end
  end

  // DEVICE PAGES
  int dev_wait[Nodes];
  cfg_req_t dev_req[Nodes];

  function automatic logic [31:0] dev_answer(int n, cfg_req_t request);
    return {4'hd, 3'd0, request.write, 6'd0, request.offset, dev_page(node_id(n))};
  endfunction

  always @(posedge clk) begin
    for (int n = 0; n < Nodes; n++) begin
      dev_xp_cfg_q[n/4][n%4] <= '0;
      if (!rst_n) begin
        dev_wait[n] = 0;
      end else if (dev_wait[n] > 0) begin
        dev_wait[n]--;
        if (dev_wait[n] == 0)
          dev_xp_cfg_q[n/4][n%4] <= '{valid: 1'b1, err: 1'b0, rdata: dev_answer(n, dev_req[n])};
      end
      if (rst_n && xp_dev_cfg[n/4][n%4].valid) begin
        if (!node_present(n)) check(0, $sformatf("request to absent device %0d", n));
        dev_req[n]  = xp_dev_cfg[n/4][n%4];
        dev_wait[n] = 1 + $urandom_range(3);
      end
    end
  end

  // RING ACCESS
  task automatic ring_read(input logic [7:0] page, input logic [9:0] offset,
                           output logic [31:0] data, output bit ok);
    cfg_flit_t request = '0;
    int latency = 0;
    request.valid  = 1'b1;
    request.page   = page;
    request.offset = offset;
    request.strb   = '1;
    @(posedge clk);
    ring_in_q <= request;
    @(posedge clk);
    ring_in_q <= '0;
    while (!ring_out.valid && latency < 300) begin
      @(posedge clk);
      latency++;
    end
    ok = ring_out.valid && ring_out.is_rsp && !ring_out.err && ring_out.page == page &&
        ring_out.offset == offset;
    data = ring_out.data;
  endtask

  // PHASES
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_rates(input int send_low, input int send_high, input int crd_low,
                           input int crd_high);
    for (int c = 0; c < Channels; c++) begin
      for (int n = 0; n < Nodes; n++) begin
        send_rate[c][n] = $urandom_range(send_high, send_low);
        crd_rate[c][n]  = $urandom_range(crd_high, crd_low);
      end
    end
  endtask

  // A flow from corner to corner sees every hop at full rate, and its first flit
  // shows the unloaded latency of two cycles per crosspoint.
  task automatic run_flow(input int c, input int in_node, input int out_node);
    int hops = 2 * (Dim - 1) + 1;
    flow_chan = c;
    flow_in = in_node;
    flow_out = out_node;
    flow_left = FlowFlits;
    flow_arrivals = 0;
    flow_on = 1'b1;
    for (int wait_count = 0; wait_count < 500 && flow_arrivals < FlowFlits; wait_count++)
      @(posedge clk);
    flow_on = 1'b0;
    check(flow_arrivals == FlowFlits && flow_last - flow_first == FlowFlits - 1, $sformatf(
          "ch%0d flow %0d->%0d: %0d flits in %0d cycles",
          c,
          in_node,
          out_node,
          flow_arrivals,
          flow_last - flow_first + 1
          ));
    check(flow_first - flow_sent == 2 * hops + 1, $sformatf(
          "ch%0d flow latency %0d cycles over %0d crosspoints", c, flow_first - flow_sent, hops));
    wait_cycles(20);
  endtask

  task automatic check_pages();
    logic [31:0] data;
    bit ok;
    for (int i = 0; i < Xps; i++) begin
      int children = 0;
      int ports = 0;
      for (int p = 0; p < 4; p++) if (dev_type(Build, i, p) != NODE_NONE) ports++;

      ring_read(xp_page(i), 10'h000, data, ok);
      check(ok && data[3:0] == NODE_XP && data[14:8] == node_id(4 * i), $sformatf(
            "xp %0d node info %h", i, data));
      ring_read(xp_page(i), 10'h001, data, ok);
      check(ok && data == 32'(ports), $sformatf("xp %0d child count %0d, want %0d", i, data, ports
            ));
      for (int p = 0; p < 4; p++) begin
        if (node_present(4 * i + p)) begin
          ring_read(xp_page(i), 10'h002 + 10'(children), data, ok);
          check(ok && data[7:0] == dev_page(node_id(4 * i + p)), $sformatf("xp %0d child %0d", i, p
                ));
          children++;
          ring_read(dev_page(node_id(4 * i + p)), 10'h155, data, ok);
          check(ok && data == dev_answer(
                4 * i + p, '{valid: 1'b1, write: 1'b0, offset: 10'h155, strb: '1, wdata: '0}),
                $sformatf("device page of node %0d: %h", 4 * i + p, data));
        end
      end
      for (int c = 0; c < Channels; c++) begin
        ring_read(xp_page(i), 10'h044 + 10'(c), data, ok);
        check(ok && data == 32'(forwarded[i][c]), $sformatf(
              "xp %0d ch%0d sent %0d, want %0d", i, c, data, forwarded[i][c]));
      end
      for (int k = 0; k < 3; k++) begin
        ring_read(xp_page(i), 10'h040 + 10'(k), data, ok);
        check(ok && data == 0, $sformatf("xp %0d error counter %0d is %0d", i, k, data));
      end
      check(xp_misc_irq[i] == '0, $sformatf("xp %0d raised an interrupt", i));
    end
  endtask

  // SEQUENCE
  initial begin
    done = 1'b0;
    passes = 0;
    fails = 0;
    cycle = 0;
    in_flight = 0;
    bound_errors = 0;
    traffic_on = 1'b0;
    flow_on = 1'b0;
    ring_in_q = '0;
    for (int n = 0; n < Nodes; n++) if (node_present(n)) present_nodes.push_back(n);
    for (int c = 0; c < Channels; c++) begin
      for (int n = 0; n < Nodes; n++) begin
        src_credits[c][n] = 0;
        sink_outstanding[c][n] = 0;
        sink_pending[c][n] = node_present(n) ? SinkDepth : 0;
      end
    end
    for (int i = 0; i < Xps; i++) for (int c = 0; c < Channels; c++) forwarded[i][c] = 0;
    set_rates(0, 0, 100, 100);
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(10);

    // corner to corner flows at full rate, both ways
    set_rates(100, 100, 100, 100);
    for (int c = 0; c < Channels; c++) begin
      run_flow(c, 0, 4 * (Xps - 1));
      run_flow(c, 4 * (Xps - 1), 0);
    end

    traffic_on = 1'b1;
    for (int elapsed = 0; elapsed < RandomCycles; elapsed += 250) begin
      set_rates(5, 60, 5, 100);
      wait_cycles(250);
    end
    traffic_on = 1'b0;

    set_rates(0, 0, 100, 100);
    for (int wait_count = 0; wait_count < 3000 && in_flight != 0; wait_count++) @(posedge clk);
    wait_cycles(20);
    check(in_flight == 0, $sformatf("%0d flits lost or stuck", in_flight));
    check(bound_errors == 0, "credit bounds");

    check_pages();
    done = 1'b1;
  end

endmodule
