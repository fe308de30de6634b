// Test bodies of tb, included inside the module.

// ADDRESSES
// Cacheable lines used by the tests, and a window that no region or hash
// group maps, so it goes to the misc node.
localparam pa_t MemBase = 48'h0000_0010_0000;
localparam pa_t UnmappedBase = 48'h8000_0000_0000;
localparam pa_t UnmappedLimit = 48'h8000_000f_ffff;

// DVMOp payload in address bits [13:11]: 4 is a Sync, 0 a TLB invalidate
localparam dv_line_t DvmSyncLine = dv_line_t'(4) << 5;

function automatic dv_line_t mem_line(int unsigned index);
  return pa_to_line(MemBase) + dv_line_t'(index);
endfunction

// ENVIRONMENT
function automatic void build_env();
  ref_model = new(Build);
  ref_model.add_error_window(UnmappedBase, UnmappedLimit, RESP_ERR_NDERR);
  for (int i = 0; i < Clusters; i++) cluster[i] = new(i, Build, cl_vif[i], ref_model, seed);
  for (int i = 0; i < MemPorts; i++)
  mem[i] = new($sformatf("memory port %0d", i), mem_vif[i], ref_model, seed + 64'(i));
  per = new(per_if, seed + 99);
  for (int i = 0; i < IoPorts; i++) io[i] = new(i, io_vif[i], ref_model, seed + 64'(i));
  apb = new(apb_if);
  io_monitor = new(Build);
endfunction

task automatic start_models();
  apb.drive_idle();
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    fork
      cluster[index].run();
    join_none
  end
  for (int i = 0; i < MemPorts; i++) begin
    automatic int index = i;
    fork
      mem[index].run();
    join_none
  end
  fork
    per.run();
  join_none
  for (int i = 0; i < IoPorts; i++) begin
    automatic int index = i;
    fork
      io[index].run();
    join_none
  end
endtask

// Holds the fabric and every agent in reset, then waits for noc_ready.
task automatic fabric_reset(int unsigned cycles = 16, int unsigned ready_timeout = 6000);
  longint unsigned released;
  rst_n <= 1'b0;
  hold_models();
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  release_models();
  released = dv_cycle;
  while (noc_ready !== 1'b1 && dv_cycle - released < ready_timeout) @(posedge clk);
  lse_report::check(noc_ready === 1'b1, $sformatf(
                    "noc_ready did not rise within %0d cycles of reset", ready_timeout));
  lse_report::info($sformatf("noc_ready %0d cycles after reset release", dv_cycle - released));
endtask

// Agents are reset with the fabric.
function automatic void hold_models();
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].rst_n = 0;
    cluster[i].reset_state();
  end
  for (int i = 0; i < MemPorts; i++) begin
    mem[i].active = 0;
    mem[i].reset();
  end
  per.active = 0;
  per.reset();
  per.clear_fifos();
  for (int i = 0; i < IoPorts; i++) begin
    io[i].active = 0;
    io[i].reset();
  end
  if (io_monitor != null) io_monitor.reset();
endfunction

function automatic void release_models();
  for (int i = 0; i < Clusters; i++) cluster[i].rst_n = 1;
  for (int i = 0; i < MemPorts; i++) mem[i].active = 1;
  per.active = 1;
  for (int i = 0; i < IoPorts; i++) io[i].active = 1;
  if (io_monitor != null) io_monitor.release_hold();
endfunction

task automatic bring_up(bit [15:0] which = '1, bit domain = 1);
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    if (!which[index]) continue;
    fork
      begin
        cluster[index].link_up();
        if (domain) cluster[index].enter_domain();
      end
    join_none
  end
  wait fork;
endtask

task automatic wait_idle(int unsigned timeout = 100000);
  longint unsigned deadline = dv_cycle + timeout;
  bit busy = 1;
  while (busy && dv_cycle < deadline) begin
    @(posedge clk);
    busy = 0;
    for (int i = 0; i < Clusters; i++) if (!cluster[i].idle()) busy = 1;
  end
  lse_report::check(!busy, "clusters still busy at the end of the test");
endtask

task automatic run_random_all(int unsigned count, bit [15:0] which = '1,
                              int unsigned timeout = 300000);
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    if (!which[index]) continue;
    fork
      cluster[index].run_random(count, timeout);
    join_none
  end
  wait fork;
endtask

function automatic void shared_pool(int unsigned lines, int unsigned first = 0);
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].line_pool.delete();
    for (int l = 0; l < lines; l++) cluster[i].line_pool.push_back(mem_line(first + l));
  end
endfunction

function automatic void check_traffic(int unsigned min_requests);
  int unsigned issued = 0;
  int unsigned finished = 0;
  for (int i = 0; i < Clusters; i++) begin
    issued += cluster[i].issued;
    finished += cluster[i].finished;
  end
  lse_report::check(issued >= min_requests, $sformatf(
                    "only %0d requests issued, at least %0d expected", issued, min_requests));
  lse_report::check(finished == issued, $sformatf("%0d of %0d requests completed", finished, issued
                    ));
  lse_report::info($sformatf(
                   "%0d requests, %0d retried, %0d reads checked, %0d snoops",
                   issued,
                   ref_model.retries_seen,
                   ref_model.reads_checked,
                   total_snoops()
                   ));
endfunction

function automatic int unsigned total_snoops();
  int unsigned count = 0;
  for (int i = 0; i < Clusters; i++) count += cluster[i].snoops;
  return count;
endfunction

// one request from one cluster, waited for
task automatic do_req(int c, req_op_e op, dv_line_t line, output lse_cl_txn txn,
                      input int unsigned timeout = 20000);
  longint unsigned deadline = dv_cycle + timeout;
  txn = cluster[c].start(op, line);
  while (!txn.done && dv_cycle < deadline) @(posedge clk);
  lse_report::check(txn.done, $sformatf(
                    "cluster %0d %s line %0h did not complete", c, op.name(), line));
  // A lost request leaves its line busy, so the rest of a directed test would
  // only repeat the failure.
  if (!txn.done) end_of_test();
endtask

// DISCOVERY
// device kind and node ID expected behind each page, from the placement functions
function automatic void expected_children(logic [7:0] page, ref logic [7:0] children[$]);
  children.delete();
  if (page == CfgRootPage) begin
    for (int xp = 0; xp < num_xps(Build); xp++) children.push_back(xp_page(xp));
    return;
  end
  if (page >= CfgXpPageBase && page < CfgXpPageBase + num_xps(Build)) begin
    int unsigned xp = page - CfgXpPageBase;
    for (int port = 0; port < dev_ports(Build, xp); port++)
    if (dev_type(Build, xp, port) != NODE_NONE)
      children.push_back(dev_page(make_node_id(xp_x(Build, xp), xp_y(Build, xp), port)));
  end
endfunction

task automatic walk_page(logic [7:0] page, node_type_e kind, node_id_t id, ref int unsigned pages);
  logic [31:0] value;
  bit slverr;
  logic [7:0] expected[$];
  logic [7:0] found[$];
  apb.read(page, 'h000, value, slverr);
  lse_report::check(!slverr, $sformatf("page %02h: NODE_INFO read got PSLVERR", page));
  // The page description gives zero as the ID of a crosspoint, the crosspoint
  // description its port 0 node ID, so either is taken until that is settled.
  lse_report::check(
      value[3:0] == kind && (value[14:8] == id || (kind == NODE_XP && value[14:8] == make_node_id(
      xp_x(Build, page - CfgXpPageBase), xp_y(Build, page - CfgXpPageBase), 0))), $sformatf(
      "page %02h: NODE_INFO %08h, expected type %0d node %02h", page, value, kind, id));
  apb.read(page, 'h004, value, slverr);
  expected_children(page, expected);
  lse_report::check(!slverr && value[7:0] == expected.size(), $sformatf(
                    "page %02h: CHILD_COUNT %0d, expected %0d", page, value[7:0], expected.size()));
  for (int n = 0; n < value[7:0] && n < 30; n++) begin
    logic [31:0] child;
    apb.read(page, 'h008 + 4 * n, child, slverr);
    found.push_back(child[7:0]);
  end
  if (value[7:0] < 30) begin
    logic [31:0] beyond;
    apb.read(page, 'h008 + 4 * value[7:0], beyond, slverr);
    lse_report::check(beyond == 0, $sformatf(
                      "page %02h: CHILD_PAGE past the count reads %08h", page, beyond));
  end
  foreach (expected[i]) begin
    bit seen = 0;
    foreach (found[j]) if (found[j] == expected[i]) seen = 1;
    lse_report::check(seen, $sformatf("page %02h: child page %02h missing", page, expected[i]));
  end
  pages++;
  foreach (found[j]) begin
    logic [7:0] child = found[j];
    if (page == CfgRootPage) walk_page(child, NODE_XP, '0, pages);
    else begin
      node_id_t child_id = {child[5:0], 1'b0};
      node_type_e child_kind = dev_type(
          Build, child_id[4:3] * mesh_dim(Build) + child_id[6:5], child_id[2:1]
      );
      walk_page(child, child_kind, child_id, pages);
    end
  end
endtask

// TEST LIST
// Every test is started in a fork of its own, because Verilator then makes it
// a function of its own. Called directly, all tests were inlined into one
// coroutine of a million lines, which took the longest part of the build.
task automatic run_test(string name);
  case (name)
    "startup": fork test_startup(); join
    "discovery": fork test_discovery(); join
    "unmapped": fork test_unmapped(); join
    "link": fork test_link(); join
    "domain": fork test_domain(); join
    "coherent": fork test_coherent(); join
    "sharing": fork test_sharing(); join
    "evict_wb": fork test_evict_wb(); join
    "random": fork test_random(); join
    "retry": fork test_retry(); join
    "backpressure": fork test_backpressure(); join
    "reset_mid": fork test_reset_mid(); join
    "cluster_reset": fork test_cluster_reset(); join
    "cluster_reset_fault": fork test_cluster_reset_fault(); join
    "random_init": fork test_random_init(); join
    "snoop_wb_race": fork test_snoop_wb_race(); join
    "backinv_race": fork test_backinv_race(); join
    "retry_leave": fork test_retry_leave(); join
    "ce_victim": fork test_ce_victim(); join
    "dvm_sync": fork test_dvm_sync(); join
    "latency": fork test_latency(); join
    "throughput": fork test_throughput(); join
    "mem_errors": fork test_mem_errors(); join
    "iso_recovery": fork test_iso_recovery(); join
    "iso_stall": fork test_iso_stall(); join
    "iso_dct": fork test_iso_dct(); join
    "err_single": fork test_err_single(); join
    "err_double_data": fork test_err_double_data(); join
    "err_tag_clean": fork test_err_tag_clean(); join
    "err_tag_dirty": fork test_err_tag_dirty(); join
    "err_filter": fork test_err_filter(); join
    "err_hdr_parity": fork test_err_hdr_parity(); join
    "err_data_parity": fork test_err_data_parity(); join
    "err_inject": fork test_err_inject(); join
    "iso_rebuild": fork test_iso_rebuild(); join
    "atom_model": fork test_atom_model(); join
    "atom_checker": fork test_atom_checker(); join
    "atom_counters": fork test_atom_counters(); join
    "atom_cas_lock": fork test_atom_cas_lock(); join
    "excl_loop": fork test_excl_loop(); join
    "atom_store": fork test_atom_store(); join
    "atom_load": fork test_atom_load(); join
    "atom_swap": fork test_atom_swap(); join
    "atom_compare": fork test_atom_compare(); join
    "atom_illegal": fork test_atom_illegal(); join
    "atom_stash": fork test_atom_stash(); join
    "atom_partition": fork test_atom_partition(); join
    "atom_unmapped": fork test_atom_unmapped(); join
    "atom_lost": fork test_atom_lost(); join
    "atom_cancel": fork test_atom_cancel(); join
    "sf_set_pressure": fork test_sf_set_pressure(); join
    "grant_order": fork test_grant_order(); join
    "class_min": fork test_class_min(); join
    "plru_victim": fork test_plru_victim(); join
    "dvm_entries": fork test_dvm_entries(); join
    "mem_bandwidth": fork test_mem_bandwidth(); join
    "grant_pairs": fork test_grant_pairs(); join
    "copyback_lost_way": fork test_copyback_lost_way(); join
    "stash_pending_wb": fork test_stash_pending_wb(); join
    "pcrd_return_class": fork test_pcrd_return_class(); join
    default: begin
      bit found;
      run_io_test(name, found);
      if (!found) lse_report::fail($sformatf("no test named %s", name));
    end
  endcase
endtask

bit expect_idle_at_end = 1;

function automatic void end_of_test();
  ref_model.final_check(expect_idle_at_end);
  lse_report::final_line();
  if (lse_report::failed != 0) $fatal(1);
  $finish;
endfunction

// START-UP
// An APB access is started before noc_ready and must wait for it, and a
// second one is presented in the first cycle after noc_ready.
task automatic test_startup();
  logic [31:0] value;
  bit slverr;
  bit early_done = 0;
  longint unsigned early_end;
  rst_n <= 1'b0;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  release_models();
  repeat (8) @(posedge clk);
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].up_req   = 1;
    cluster[i].up_state = LINK_ACTIVATE;
  end
  fork
    begin
      apb.read(CfgRootPage, 'h000, value, slverr);
      early_done = 1;
      early_end  = dv_cycle;
      lse_report::check(!slverr && value[3:0] == NODE_ROOT, $sformatf(
                        "root NODE_INFO read during start-up gave %08h", value));
    end
  join_none
  while (noc_ready !== 1'b1 && dv_cycle < 8000) @(posedge clk);
  lse_report::check(noc_ready === 1'b1, "noc_ready did not rise within 8000 cycles");
  lse_report::info($sformatf("noc_ready at cycle %0d", dv_cycle));
  wait fork;
  lse_report::check(early_done && early_end >= ready_cycle,
                    "APB access started before noc_ready completed before it");

  // first cycle after noc_ready
  fabric_reset();
  apb.read(CfgRootPage, 'h000, value, slverr);
  lse_report::check(
      !slverr && value[3:0] == NODE_ROOT && apb.last_wait < 200, $sformatf(
      "APB access in the first cycle after noc_ready: %08h, %0d cycles", value, apb.last_wait));
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    fork
      cluster[index].link_up(200);
    join_none
  end
  wait fork;
  for (int i = 0; i < Clusters; i++)
    lse_report::check(
        cluster[i].up_credits[ChReq] != 0 && cluster[i].up_credits[ChRsp] != 0 &&
                      cluster[i].up_credits[ChDat] != 0,
        $sformatf("cluster %0d holds no credit on some channel after activation", i));
endtask

task automatic test_discovery();
  int unsigned pages = 0;
  logic [31:0] value;
  bit slverr;
  fabric_reset();
  walk_page(CfgRootPage, NODE_ROOT, '0, pages);
  lse_report::info($sformatf("discovery walked %0d pages", pages));
  lse_report::check(pages == 1 + num_xps(Build) + count_devices(), $sformatf(
                    "walked %0d pages", pages));
  apb.read(8'h3f, 'h000, value, slverr);
  lse_report::check(slverr, "read of a page nobody owns gave no PSLVERR");
  apb.read(dev_page(misc_node_id(Build)), 'h100 + 4 * 200, value, slverr);
  lse_report::check(!slverr, "unimplemented unit offset gave PSLVERR");
endtask

function automatic int unsigned count_devices();
  int unsigned count = 0;
  for (int xp = 0; xp < num_xps(Build); xp++)
  for (int port = 0; port < dev_ports(Build, xp); port++)
  if (dev_type(Build, xp, port) != NODE_NONE) count++;
  return count;
endfunction

// UNMAPPED ADDRESS
// The hashed group covers all addresses after reset. Its range is cut to
// 2^47 bytes on every cluster port, so UnmappedBase falls outside it.
task automatic test_unmapped();
  lse_cl_txn txn;
  fabric_reset();
  for (int c = 0; c < Clusters; c++) begin
    logic [7:0] page = dev_page(cluster_node_id(Build, c));
    logic [31:0] value;
    logic [31:0] expected = {1'b1, 13'b0, 2'(Build == BUILD_LARGE ? 3 : 1), 10'b0, 6'd48};
    bit slverr;
    apb.read(page, 'h200, value, slverr);
    lse_report::check(!slverr && value == expected, $sformatf(
                      "cluster %0d hash control resets to %08h, expected %08h", c, value, expected
                      ));
    apb.write(page, 'h200, {expected[31:6], 6'd47}, slverr);
    lse_report::check(!slverr, $sformatf("cluster %0d hash control write failed", c));
  end
  bring_up('1, 0);
  for (int c = 0; c < Clusters; c++) begin
    dv_line_t line = pa_to_line(UnmappedBase) + dv_line_t'(c * 3);
    do_req(c, REQ_READ_NO_SNP, line, txn);
    lse_report::check(txn.err == RESP_ERR_NDERR && txn.data == '0, $sformatf(
                      "cluster %0d ReadNoSnp unmapped: %s", c, txn.err.name()));
    do_req(c, REQ_READ_ONCE, line + 1, txn);
    lse_report::check(txn.err == RESP_ERR_NDERR, $sformatf(
                      "cluster %0d ReadOnce unmapped: %s", c, txn.err.name()));
    do_req(c, REQ_WRITE_NO_SNP_FULL, line + 2, txn);
    lse_report::check(txn.err == RESP_ERR_NDERR, $sformatf(
                      "cluster %0d WriteNoSnpFull unmapped: %s", c, txn.err.name()));
  end
endtask

// LINK ACTIVATION
task automatic test_link();
  logic [31:0] value;
  bit slverr;
  logic [7:0] page0 = dev_page(cluster_node_id(Build, 0));
  fabric_reset();
  bring_up('1, 0);
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < Clusters; i++) begin
      automatic int index = i;
      fork
        begin
          int unsigned held = cluster[index].up_credits[0] + cluster[index].up_credits[1] +
              cluster[index].up_credits[2];
          int unsigned returned = cluster[index].lcrd_returned[0] +
              cluster[index].lcrd_returned[1] + cluster[index].lcrd_returned[2];
          cluster[index].link_down_up();
          lse_report::check(
              cluster[index].lcrd_returned[0] + cluster[index].lcrd_returned[1] +
                            cluster[index].lcrd_returned[2] - returned >= held,
              $sformatf("cluster %0d returned fewer credits than it held", index));
          wait_down_stop(index);
          cluster[index].link_up();
        end
      join_none
    end
    wait fork;
  end

  // a cluster reset alone with both directions stopped is no fault
  cluster[0].link_down_up();
  wait_down_stop(0);
  cluster[0].reset_alone(20);
  cluster[0].link_up();
  lse_report::check(cluster[0].up_credits[ChReq] != 0,
                    "cluster 0 got no credits after a reset with the link stopped");
  apb.read(page0, 'h304, value, slverr);
  lse_report::check(!slverr && value[0] == 0, $sformatf("cluster 0 isolated (%08h)", value));

  // a reset with the link in run is a link fault, and only a clear reopens it
  cluster[0].reset_alone(20);
  apb.read(page0, 'h304, value, slverr);
  lse_report::check(value[0] && value[2] && value[3], $sformatf(
                    "reset with the link up: isolation register %08h", value));
  cluster[0].up_req   = 1;
  cluster[0].up_state = LINK_ACTIVATE;
  repeat (300) @(posedge clk);
  lse_report::check(cluster[0].up_state != LINK_RUN, "link reopened before the isolation clear");
  cluster[0].up_req   = 0;
  cluster[0].up_state = LINK_STOP;
  // The clear waits for every slice's filter purge, which walks the whole filter.
  do begin
    repeat (200) @(posedge clk);
    apb.read(page0, 'h304, value, slverr);
  end while (!value[7] && dv_cycle < max_cycles / 2);
  lse_report::check(value[7], $sformatf("isolation clear not allowed (%08h)", value));
  apb.write(page0, 'h304, 32'h8000_0000, slverr);
  apb.read(page0, 'h304, value, slverr);
  lse_report::check(value[0] == 0, $sformatf("isolation not cleared (%08h)", value));
  cluster[0].reset_state();
  cluster[0].link_up();
  lse_report::check(cluster[0].up_credits[ChReq] != 0, "cluster 0 got no credits after the clear");
endtask

// The port takes the down direction to stop once the up direction is stopped
// and nothing is owed.
task automatic wait_down_stop(int index, int unsigned timeout = 2000);
  longint unsigned deadline = dv_cycle + timeout;
  while (cluster[index].down_state != LINK_STOP && dv_cycle < deadline) @(posedge clk);
  lse_report::check(cluster[index].down_state == LINK_STOP, $sformatf(
                    "cluster %0d down direction still %s", index, cluster[index].down_state.name()
                    ));
endtask

// DOMAIN ENTRY AND EXIT
task automatic test_domain();
  lse_cl_txn txn;
  fabric_reset();
  bring_up('1, 0);
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < Clusters; i++) begin
      automatic int index = i;
      fork
        begin
          cluster[index].enter_domain();
          repeat (20) @(posedge clk);
          cluster[index].exit_domain();
        end
      join_none
    end
    wait fork;
  end

  // DVMOp from a cluster in the domain is broadcast to the others in it only
  cluster[1].enter_domain();
  cluster[2].enter_domain();
  do_req(1, REQ_DVM_OP, '0, txn);
  lse_report::check(txn.err == RESP_ERR_OK, "DVMOp did not complete OK");
  lse_report::check(cluster[2].snoops != 0, "cluster 2 in the domain got no SnpDVMOp");
  cluster[1].exit_domain();
  cluster[2].exit_domain();
endtask

// COHERENT TRAFFIC
task automatic test_coherent();
  lse_cl_txn txn;
  fabric_reset();
  bring_up();
  for (int c = 0; c < Clusters; c++) begin
    int next = (c + 1) % Clusters;
    for (int l = 0; l < 16; l++) begin
      dv_line_t line = mem_line(c * 64 + l * 5);
      do_req(c, REQ_READ_UNIQUE, line, txn);
      cluster[c].local_store(line);
      do_req(c, REQ_WRITE_BACK_FULL, line, txn);
      do_req(next, REQ_READ_SHARED, line, txn);
      do_req(next, REQ_EVICT, line, txn);
      do_req(c, REQ_WRITE_UNIQUE_FULL, line + 1, txn);
      do_req(next, REQ_READ_ONCE, line + 1, txn);
      do_req(c, REQ_WRITE_UNIQUE_PTL, line + 2, txn);
      do_req(next, REQ_READ_CLEAN, line + 2, txn);
      do_req(next, REQ_EVICT, line + 2, txn);
    end
  end
  check_traffic(Clusters * 16 * 9);
endtask

// SHARING AND OWNERSHIP
task automatic test_sharing();
  lse_cl_txn txn;
  fabric_reset();
  bring_up();
  for (int l = 0; l < 24; l++) begin
    dv_line_t line = mem_line(1000 + l * 7);
    int a = l % Clusters;
    int b = (l + 1) % Clusters;
    int c = (l + 2) % Clusters;
    int d = (l + 3) % Clusters;
    do_req(a, REQ_READ_UNIQUE, line, txn);
    cluster[a].local_store(line);
    do_req(b, REQ_READ_SHARED, line, txn);  // owner snooped or forwards
    cluster[b].local_load(line);
    if (Clusters > 2) do_req(c, REQ_READ_NOT_SHARED_DIRTY, line, txn);
    if (cluster[b].state_of(line) inside {CL_SC, CL_SD}) begin
      do_req(b, REQ_CLEAN_UNIQUE, line, txn);  // every other copy invalidated
      cluster[b].local_store(line);
    end
    if (Clusters > 3) do_req(d, REQ_READ_UNIQUE, line, txn);
    do_req(a, REQ_READ_CLEAN, line, txn);
    do_req(b, REQ_MAKE_UNIQUE, line + 1, txn);
    do_req(c, REQ_READ_SHARED, line + 1, txn);
    do_req(a, REQ_CLEAN_SHARED, line + 1, txn);
  end
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    fork
      cluster[index].flush();
    join_none
  end
  wait fork;
  check_traffic(24 * 8);
  lse_report::check(total_snoops() != 0, "no snoop was seen");
endtask

// EVICTIONS AND WRITEBACKS
task automatic test_evict_wb();
  lse_cl_txn txn;
  fabric_reset();
  bring_up();
  for (int l = 0; l < 48; l++) begin
    dv_line_t line = mem_line(2000 + l);
    int owner = l % Clusters;
    int reader = (l + 1) % Clusters;
    do_req(owner, REQ_READ_UNIQUE, line, txn);
    if (l % 3 != 0) cluster[owner].local_store(line);
    case (l % 4)
      0: do_req(owner, REQ_WRITE_BACK_FULL, line, txn);
      1: do_req(owner, REQ_WRITE_CLEAN_FULL, line, txn);
      2: do_req(owner, REQ_WRITE_BACK_FULL, line, txn);
      default:
      if (cluster[owner].state_of(line) == CL_UC) do_req(owner, REQ_WRITE_EVICT_FULL, line, txn);
      else do_req(owner, REQ_WRITE_BACK_FULL, line, txn);
    endcase
    do_req(reader, REQ_READ_SHARED, line, txn);
    do_req(reader, cluster[reader].state_of(line
           ) inside {CL_UD, CL_SD} ? REQ_WRITE_BACK_FULL : REQ_EVICT, line, txn);
    if (cluster[owner].state_of(line) != CL_I) do_req(owner, REQ_EVICT, line, txn);
  end
  check_traffic(48 * 3);
endtask

// RANDOM TRAFFIC
task automatic test_random();
  fabric_reset();
  bring_up();
  shared_pool(48);
  run_random_all(Build == BUILD_LARGE ? 300 : 600);
  check_traffic(Clusters * 100);
endtask

// RETRIES UNDER LOAD
// Enough reads in flight from every cluster to overrun the trackers.
task automatic test_retry();
  fabric_reset();
  bring_up();
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].line_pool.delete();
    for (int l = 0; l < 512; l++) cluster[i].line_pool.push_back(mem_line(4096 * (i + 1) + l));
    cluster[i].max_outstanding = 64;
    cluster[i].issue_pct = 100;
    cluster[i].local_op_pct = 0;
    cluster[i].reads_only = 1;
  end
  run_random_all(800);
  check_traffic(Clusters * 800);
  lse_report::info($sformatf("%0d RetryAcks", ref_model.retries_seen));
  lse_report::check(ref_model.retries_seen != 0, "no request was retried under full load");
endtask

// BACKPRESSURE ON EVERY PORT
task automatic test_backpressure();
  fabric_reset();
  bring_up();
  shared_pool(32);
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].credit_hold_pct = 60;
    cluster[i].consume_stall_pct = 50;
    cluster[i].send_stall_pct = 30;
    cluster[i].snoop_delay_max = 40;
  end
  for (int i = 0; i < MemPorts; i++) begin
    mem[i].ready_pct = 25;
    mem[i].latency = 60;
    mem[i].jitter = 120;
  end
  run_random_all(250);
  check_traffic(Clusters * 100);
endtask

// FABRIC RESET IN MID-TRAFFIC
task automatic test_reset_mid();
  dv_data_t memory[dv_line_t];
  logic [31:0] value;
  bit slverr;
  fabric_reset();
  bring_up();
  shared_pool(32);
  fork
    run_random_all(100000);
  join_none
  repeat (1500) @(posedge clk);
  for (int i = 0; i < Clusters; i++) cluster[i].stop = 1;
  @(posedge clk);
  rst_n <= 1'b0;
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].rst_n = 0;
    cluster[i].reset_state();
  end
  for (int i = 0; i < MemPorts; i++) begin
    mem[i].reset();
    foreach (mem[i].mem[line]) memory[line] = mem[i].mem[line];
  end
  ref_model.restart(memory);
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].issued   = 0;
    cluster[i].finished = 0;
  end
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  release_models();
  for (int i = 0; i < Clusters; i++) cluster[i].rst_n = 1;
  while (noc_ready !== 1'b1 && dv_cycle < max_cycles) @(posedge clk);
  apb.read(CfgRootPage, 'h000, value, slverr);
  lse_report::check(!slverr && value[3:0] == NODE_ROOT,
                    "APB access in the first cycle after the mid-traffic reset");
  bring_up();
  run_random_all(200);
  check_traffic(Clusters * 50);
endtask

// CLUSTER RESET IN MID-TRAFFIC
// Cluster 1 leaves cleanly while the others keep their random traffic going.
// It drains, flushes, exits the domain and stops its link before its reset,
// so the reset is no link fault. Its link request and a queued ReadOnce go
// out at the first chance after the reset.
task automatic test_cluster_reset();
  localparam int Leaving = 1;
  logic [7:0] page = dev_page(cluster_node_id(Build, Leaving));
  logic [31:0] value;
  bit slverr;
  lse_cl_txn first;
  longint unsigned deadline;
  longint unsigned released = 0;
  longint unsigned acked = 0;
  bit request_at_release = 0;
  int unsigned others_open = 0;
  int unsigned others_done;
  fabric_reset();
  bring_up();
  shared_pool(32);
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    fork
      cluster[index].run_random(100000);
    join_none
  end
  repeat (1500) @(posedge clk);

  // clean departure
  cluster[Leaving].stop = 1;
  deadline = dv_cycle + 20000;
  while (cluster[Leaving].outstanding() != 0 && dv_cycle < deadline) @(posedge clk);
  cluster[Leaving].flush();
  cluster[Leaving].exit_domain();
  cluster[Leaving].link_down_up();
  wait_down_stop(Leaving);

  // pins seen at the end of the reset
  fork
    begin
      while (cl_noc_rst_n[Leaving] !== 1'b0) @(posedge clk);
      while (cl_noc_rst_n[Leaving] !== 1'b1) @(posedge clk);
      released = dv_cycle;
      request_at_release = cl_noc_up_active_req[Leaving] === 1'b1;
      while (noc_cl_up_active_ack[Leaving] !== 1'b1 && dv_cycle < released + 5000)
        @(posedge clk);
      if (noc_cl_up_active_ack[Leaving] === 1'b1) acked = dv_cycle;
    end
  join_none

  // reset alone, then straight back
  for (int i = 0; i < Clusters; i++) if (i != Leaving) others_open += cluster[i].outstanding();
  others_done = others_finished(Leaving);
  cluster[Leaving].reset_alone(20);
  first = cluster[Leaving].start(REQ_READ_ONCE, mem_line(5));
  cluster[Leaving].link_up();
  cluster[Leaving].enter_domain();
  cluster[Leaving].wait_done(first);
  lse_report::info($sformatf(
                   "cluster %0d reset ended at cycle %0d, ack at %0d, ReadOnce sent at %0d, %0d open elsewhere",
                   Leaving, released, acked, first.issue, others_open));
  lse_report::check(others_open != 0, "the other clusters had nothing open at the reset");
  lse_report::check(others_finished(Leaving) > others_done,
                    "the other clusters completed nothing during the reset");
  lse_report::check(released != 0 && request_at_release, $sformatf(
                    "cluster %0d link request not presented in the first cycle after its reset",
                    Leaving));
  lse_report::check(acked != 0 && first.issue == acked, $sformatf(
                    "ReadOnce sent at cycle %0d, not in the first cycle of run (%0d)", first.issue,
                    acked));
  lse_report::check(first.err == RESP_ERR_OK, $sformatf(
                    "ReadOnce after the cluster reset: %s", first.err.name()));
  apb.read(page, 'h304, value, slverr);
  lse_report::check(!slverr && value[0] == 0, $sformatf(
                    "cluster %0d isolated by a clean reset (%08h)", Leaving, value));

  // back in the traffic, then every cluster drains
  cluster[Leaving].run_random(200);
  for (int i = 0; i < Clusters; i++) cluster[i].stop = 1;
  wait fork;
  wait_idle();
  check_traffic(Clusters * 50);
endtask

function automatic int unsigned others_finished(int skip);
  int unsigned count = 0;
  for (int i = 0; i < Clusters; i++) if (i != skip) count += cluster[i].finished;
  return count;
endfunction

// RANDOM INITIAL STATE
// Run with the simulator's two-state random start on the DUT. The checks are
// the ordinary start-up and a short coherent run.
task automatic test_random_init();
  fabric_reset();
  bring_up();
  shared_pool(16);
  run_random_all(100);
  check_traffic(Clusters * 50);
endtask

// MEMORY ERRORS
// A read error poisons the line, and a failed write makes later reads fail.
task automatic test_mem_errors();
  lse_cl_txn txn;
  fabric_reset();
  bring_up();
  for (int l = 0; l < 8; l++) begin
    dv_line_t line = mem_line(6000 + l);
    for (int i = 0; i < MemPorts; i++) mem[i].inject_read_error(line, AxiRespSlvErr);
    do_req(l % Clusters, REQ_READ_SHARED, line, txn);
    lse_report::check(txn.poison != 0 || txn.err == RESP_ERR_DERR, $sformatf(
                      "line %0h read after SLVERR came back clean", line));
  end
  for (int l = 0; l < 8; l++) begin
    dv_line_t line = mem_line(6100 + l);
    for (int i = 0; i < MemPorts; i++) mem[i].inject_read_poison(line, 8'h81);
    do_req(l % Clusters, REQ_READ_ONCE, line, txn);
    lse_report::check(txn.poison == 8'h81, $sformatf(
                      "line %0h RUSER poison %02h delivered as %02h", line, 8'h81, txn.poison));
  end
  check_traffic(16);
endtask

// CORNER CASES
// Snoop reaching a cluster whose writeback of the same line is outstanding.
// Every round ends with a read by a third cluster, so dirty data lost in the
// race fails the reference check.
task automatic test_snoop_wb_race();
  lse_cl_txn   txn;
  lse_cl_txn   wb;
  lse_cl_txn   rd;
  int unsigned raced_rounds = 0;
  fabric_reset();
  bring_up();
  for (int l = 0; l < 32; l++) begin
    dv_line_t line = mem_line(3000 + l);
    int owner = l % Clusters;
    int other = (l + 1) % Clusters;
    int third = (l + 2) % Clusters;
    int unsigned races_before;
    do_req(owner, REQ_READ_UNIQUE, line, txn);
    cluster[owner].local_store(line);
    races_before = cluster[owner].snoops_with_writeback;
    rd = cluster[other].start(l % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
    repeat (l % 8) @(posedge clk);
    wb = cluster[owner].start(REQ_WRITE_BACK_FULL, line);
    cluster[owner].wait_done(wb);
    cluster[other].wait_done(rd);

    // a holder with a writeback outstanding never forwards
    if (cluster[owner].snoops_with_writeback != races_before) begin
      raced_rounds++;
      lse_report::check(rd.data_source != cluster_node_id(Build, owner), $sformatf(
                        "line %0h: CompData forwarded by cluster %0d, whose writeback was outstanding",
                        line, owner));
    end

    if (cluster[other].state_of(line) != CL_I)
      do_req(other, is_dirty(cluster[other].state_of(line)) ? REQ_WRITE_BACK_FULL : REQ_EVICT, line,
             txn);
    do_req(third, REQ_READ_ONCE, line, txn);
  end
  lse_report::info($sformatf("%0d of 32 rounds had a snoop meet the outstanding writeback",
                             raced_rounds));
  lse_report::check(raced_rounds != 0, "no snoop met an outstanding writeback");
  check_traffic(32 * 4);
endtask

// Back-invalidation racing a ReadUnique from the evicted holder. Clusters 1
// and 0 share more lines of one filter set and slice than the set has ways.
// Each new line read by cluster 1 evicts an older one, and cluster 0, which
// answers snoops slowly, asks for the evicted line unique as soon as its
// back-invalidation arrives and before answering it.
// Only cluster 0 sends requests during the race, so every SnpCleanInvalid it
// gets is a back-invalidation.
task automatic test_backinv_race();
  lse_cl_txn txn;
  lse_cl_txn fill;
  lse_cl_txn upgrades[$];
  dv_line_t lines[$];
  int unsigned read_unique_races = 0;
  int unsigned clean_unique_races = 0;
  fabric_reset();
  bring_up();
  cluster[0].snoop_delay_max = 60;
  lines.push_back(mem_line(0));
  for (int j = 1; lines.size() < 2 * SfWays + 8; j++) begin
    dv_line_t line = mem_line(0) + dv_line_t'(j) * SfSets;
    if (home_slice(line) == home_slice(lines[0])) lines.push_back(line);
  end
  foreach (lines[l]) begin
    bit sent = 0;
    longint unsigned deadline = dv_cycle + 400;
    fill = cluster[1].start(REQ_READ_SHARED, lines[l]);

    // ask for the evicted line while its back-invalidation waits in cluster 0
    while (l >= SfWays && !sent && dv_cycle < deadline) begin
      @(posedge clk);
      foreach (cluster[0].snp_in[i]) begin
        dv_line_t victim = pa_to_line(cluster[0].snp_in[i].addr);
        if (sent || cluster[0].snp_in[i].opcode != SNP_CLEAN_INVALID) continue;
        if (cluster[0].state_of(victim) != CL_SC || cluster[0].line_busy.exists(victim)) continue;
        upgrades.push_back(cluster[0].start(l % 2 ? REQ_READ_UNIQUE : REQ_CLEAN_UNIQUE, victim));
        sent = 1;
      end
    end
    cluster[1].wait_done(fill);
    if (cluster[0].line_busy.exists(lines[l])) continue;
    txn = cluster[0].start(REQ_READ_SHARED, lines[l]);
    cluster[0].wait_done(txn);
  end
  wait_idle();
  check_traffic(2 * lines.size());

  // every request that met the back-invalidation is served as from I
  foreach (upgrades[i]) begin
    lse_cl_txn up = upgrades[i];
    if (!up.met_clean_invalid || !up.done) continue;
    if (up.op == REQ_READ_UNIQUE) read_unique_races++;
    else clean_unique_races++;
    lse_report::check(up.beats == 2'b11 && up.resp inside {RESP_UC, RESP_UD_PD}, $sformatf(
                      "%s line %0h met a back-invalidation and completed with %0s state %s",
                      up.op.name(), up.line, up.beats == 2'b11 ? "CompData" : "Comp", up.resp.name()));
  end
  lse_report::info($sformatf(
                   "%0d back-invalidations met an open request (%0d ReadUnique, %0d CleanUnique)",
                   cluster[0].clean_invalid_races, read_unique_races, clean_unique_races));
  lse_report::check(read_unique_races != 0,
                    "no back-invalidation reached cluster 0 while its ReadUnique of the line was open");
endtask

// Every tracker of a QoS class held while its retried requester leaves the
// domain. Clusters 1 and up fill the trackers in class 0, cluster 0 is
// retried in that class and is reset alone while it waits for its grant and
// no entry of the class is free. The rest must finish within 2,000 cycles,
// and the grant owed to cluster 0 must come back.
localparam int unsigned TrackerClassMinReg = 'h200;
localparam int unsigned TrackerStatusReg = 'h240;
localparam int unsigned TrackerClassUsedReg = 'h244;
localparam int unsigned TrackerClassGrantedReg = 'h248;

// No entry is left that a new class 0 request could take: entries held or
// granted in class 0, plus the unmet minimums of the other classes. The last
// entry belongs to the maintenance work and takes no request.
task automatic tracker_class_full(int s, output bit full);
  logic [31:0] minimum;
  logic [31:0] used;
  logic [31:0] granted;
  int unsigned reserved_others = 0;
  bit slverr;
  apb.read(dev_page(slice_node_id(Build, s)), TrackerClassMinReg, minimum, slverr);
  apb.read(dev_page(slice_node_id(Build, s)), TrackerClassUsedReg, used, slverr);
  apb.read(dev_page(slice_node_id(Build, s)), TrackerClassGrantedReg, granted, slverr);
  for (int c = 1; c < 4; c++)
  if (minimum[8*c+:7] > used[8*c+:8]) reserved_others += minimum[8*c+:7] - used[8*c+:8];
  full = int'(used[7:0]) + int'(granted[7:0]) + reserved_others >= TrackerEntries - 1;
  lse_report::info($sformatf("slice %0d: CLASS_USED %08h CLASS_GRANTED %08h CLASS_MIN %08h", s,
                             used, granted, minimum));
endtask

task automatic test_retry_leave();
  longint unsigned reset_at;
  bit left = 0;
  fabric_reset();
  bring_up();
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].line_pool.delete();
    for (int l = 0; l < 256; l++) cluster[i].line_pool.push_back(mem_line(8192 * (i + 1) + l));
    cluster[i].max_outstanding = 64;
    cluster[i].issue_pct = 100;
    cluster[i].local_op_pct = 0;
    cluster[i].reads_only = 1;
    cluster[i].qos_max = 3;
  end
  fork
    for (int i = 1; i < Clusters; i++) begin
      automatic int index = i;
      fork
        cluster[index].run_random(400);
      join_none
    end
    cluster[0].run_random(400);
  join_none

  // leave only while a retried request waits and its slice has no entry of the class
  while (!left && dv_cycle < max_cycles / 2) begin
    lse_cl_txn waiting = null;
    bit full;
    @(posedge clk);
    foreach (cluster[0].txns[k]) if (cluster[0].txns[k].waiting_grant) waiting = cluster[0].txns[k];
    if (waiting == null) continue;
    tracker_class_full(slice_index(waiting.retry_src), full);
    if (!full || !waiting.waiting_grant || waiting.pcrd_type != 0) continue;
    lse_report::info($sformatf("cluster 0 leaves with %s line %0h waiting for a class 0 grant",
                               waiting.op.name(), waiting.line));
    cluster[0].stop = 1;
    reset_at = dv_cycle;
    cluster[0].reset_alone(50);
    left = 1;
  end
  lse_report::check(left, "cluster 0 never waited for a grant while its class was full");
  if (!left) return;

  // The others' allowance grows with their number, 2,050 cycles for three.
  wait_idle_except(0, (2000 + 50) * (Clusters - 1) / 3);
  lse_report::info($sformatf("others finished %0d cycles after the reset", dv_cycle - reset_at));

  // no entry or grant left behind for the departed requester
  for (int s = 0; s < num_slices(Build); s++) begin
    logic [31:0] status;
    logic [31:0] granted;
    bit slverr;
    longint unsigned deadline = dv_cycle + 4000;
    do begin
      apb.read(dev_page(slice_node_id(Build, s)), TrackerStatusReg, status, slverr);
      apb.read(dev_page(slice_node_id(Build, s)), TrackerClassGrantedReg, granted, slverr);
    end while ((status[7:0] != 0 || granted != 0) && dv_cycle < deadline);
    lse_report::check(status[7:0] == 0 && granted == 0, $sformatf(
                      "slice %0d: STATUS %08h CLASS_GRANTED %08h with the others idle", s, status,
                      granted));
  end
  expect_idle_at_end = 0;
endtask

function automatic int slice_index(node_id_t id);
  for (int s = 0; s < num_slices(Build); s++) if (slice_node_id(Build, s) == id) return s;
  return 0;
endfunction

task automatic wait_idle_except(int skip, int unsigned timeout);
  longint unsigned deadline = dv_cycle + timeout;
  bit busy = 1;
  while (busy && dv_cycle < deadline) begin
    @(posedge clk);
    busy = 0;
    for (int i = 0; i < Clusters; i++) if (i != skip && cluster[i].outstanding() != 0) busy = 1;
  end
  lse_report::check(!busy, $sformatf("other clusters still busy %0d cycles later", timeout));
endtask

// DVM Sync while a non-sync DVMOp is outstanding to a departing cluster.
// Cluster 1 holds the SnpDVMOp unanswered and starts its domain exit, and
// the Sync is sent then. The Sync must reach no cluster before every answer
// to the first operation has been sent.
task automatic test_dvm_sync();
  lse_cl_txn first;
  lse_cl_txn sync;
  longint unsigned last_answer = 0;
  longint unsigned first_sync = '1;
  int unsigned first_answers = 0;
  fabric_reset();
  bring_up();
  cluster[1].snoop_delay_max = 400;
  first = cluster[0].start(REQ_DVM_OP, '0);
  while (cluster[1].snp_in.size() == 0 && dv_cycle < max_cycles / 2) @(posedge clk);
  fork
    cluster[1].exit_domain(20000);
  join_none
  repeat (2) @(posedge clk);
  lse_report::check(!first.done && cluster[1].snp_in.size() != 0 &&
                    cl_noc_syscoreq[1] === 1'b0, $sformatf(
                    "case not made: DVMOp done %0b, cluster 1 holds %0d snoops, SYSCOREQ %b",
                    first.done, cluster[1].snp_in.size(), cl_noc_syscoreq[1]));
  sync = cluster[0].start(REQ_DVM_OP, DvmSyncLine);
  cluster[0].wait_done(first);
  cluster[0].wait_done(sync);
  wait fork;
  lse_report::check(first.err == RESP_ERR_OK && sync.err == RESP_ERR_OK,
                    "DVMOp or Sync completed with an error");

  // Sync ordering, from each cluster's log of SnpDVMOp answers
  for (int c = 0; c < Clusters; c++) begin
    foreach (cluster[c].dvm_sync[i]) begin
      if (cluster[c].dvm_sync[i]) begin
        if (cluster[c].dvm_arrived[i] < first_sync) first_sync = cluster[c].dvm_arrived[i];
      end else begin
        first_answers++;
        if (cluster[c].dvm_answered[i] > last_answer) last_answer = cluster[c].dvm_answered[i];
      end
    end
  end
  lse_report::check(first_answers == Clusters, $sformatf(
                    "%0d clusters answered the first DVMOp, expected %0d (cluster 1 held it before its exit)",
                    first_answers, Clusters));
  lse_report::check(first_sync != '1 && first_sync > last_answer, $sformatf(
                    "Sync snoop reached a cluster at cycle %0d, the last answer to the DVMOp left at %0d",
                    first_sync, last_answer));
endtask

// TARGETS
// ReadShared hit with requester and slice on adjacent crosspoints: cluster 1
// on (1,0) and slice 0 on (0,0). Cycles from the edge where the fabric takes
// the REQ flit to the edge where the cluster takes the first data beat.
task automatic test_latency();
  lse_cl_txn txn;
  dv_line_t line;
  node_id_t home;
  bit found = 0;
  int unsigned best = '1;
  fabric_reset();
  bring_up();
  for (int l = 0; l < 64 && !found; l++) begin
    line = mem_line(9000 + l);
    do_req(1, REQ_READ_SHARED, line, txn);
    home = ref_model_home(1, txn);
    do_req(1, REQ_EVICT, line, txn);
    found = home == slice_node_id(Build, 0);
  end
  lse_report::check(found, "no line homed at slice 0 among 64 tried");
  if (!found) return;
  repeat (200) @(posedge clk);
  for (int i = 0; i < 4; i++) begin
    int unsigned cycles;
    do_req(1, REQ_READ_SHARED, line, txn);
    cycles = int'(txn.first_data - txn.sent - 1);
    if (cycles < best) best = cycles;
    do_req(1, REQ_EVICT, line, txn);
    repeat (100) @(posedge clk);
  end
  $display("TARGET ReadShared hit latency, adjacent crosspoints: %0d cycles (target 24)", best);
  lse_report::check(best <= 24, $sformatf("ReadShared hit latency %0d cycles, target 24", best));
endtask

function automatic node_id_t ref_model_home(int c, lse_cl_txn txn);
  return cluster[c].last_home;
endfunction

// Four clusters read lines already in the system cache that no other cluster
// holds, and evict each one after use.
task automatic test_throughput();
  int unsigned lines_before;
  int unsigned lines_after;
  longint unsigned start;
  int unsigned window = 4000;
  real rate;
  fabric_reset();
  bring_up();
  for (int i = 0; i < Clusters; i++) begin
    cluster[i].line_pool.delete();
    for (int l = 0; l < 128; l++) cluster[i].line_pool.push_back(mem_line(16384 * (i + 1) + l));
    cluster[i].reads_only = 1;
    cluster[i].local_op_pct = 0;
    cluster[i].issue_pct = 100;
    cluster[i].max_outstanding = 64;
  end

  // warm: one read and evict of every line fills the system cache
  run_random_all(300);
  for (int i = 0; i < Clusters; i++) begin
    automatic int index = i;
    fork
      cluster[index].flush();
    join_none
  end
  wait fork;

  lines_before = 0;
  for (int i = 0; i < Clusters; i++) lines_before += cluster[i].lines_read;
  start = dv_cycle;
  fork
    run_random_all(100000, '1, window + 20000);
  join_none
  while (dv_cycle < start + window) @(posedge clk);
  lines_after = 0;
  for (int i = 0; i < Clusters; i++) lines_after += cluster[i].lines_read;
  rate = real'(lines_after - lines_before) / real'(window);
  $display(
      "TARGET small-build read throughput, four clusters, cache resident: %0.3f lines per cycle (target 0.8)",
      rate);
  lse_report::check(rate >= 0.8, $sformatf("throughput %0.3f lines per cycle, target 0.8", rate));
  for (int i = 0; i < Clusters; i++) cluster[i].stop = 1;

  // requests open at the stop must still complete
  wait_idle(20000);
endtask
