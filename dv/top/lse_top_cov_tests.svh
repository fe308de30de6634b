// TEST LIST
task automatic run_cov_test(string name, output bit found);
  found = 1;
  case (name)
    "home_map": fork test_home_map(); join
    "req_map": fork test_req_map(); join
    "xp_counters": fork test_xp_counters(); join
    "xp_unroutable": fork test_xp_unroutable(); join
    "slice_regs": fork test_slice_regs(); join
    "unmapped_ops": fork test_unmapped_ops(); join
    "dvm_flood": fork test_dvm_flood(); join
    "unit_counters": fork test_unit_counters(); join
    "cov_snoops": fork test_cov_snoops(); join
    "cov_mem_write_errors": fork test_cov_mem_write_errors(); join
    "cov_per_write_errors": fork test_cov_per_write_errors(); join
    "cov_clean_copyback": fork test_cov_clean_copyback(); join
    "cov_nsd_owner": fork test_cov_nsd_owner(); join
    default: found = 0;
  endcase
endtask

// ADDRESSES AND REGISTERS
localparam int unsigned SamControl = 'h100;
localparam int unsigned SamTopBits = 'h104;
localparam int unsigned SamStripeMap = 'h108;
localparam int unsigned SamRegionBase = 'h110;  // + 8 r
localparam int unsigned SamRegionCtrl = 'h114;  // + 8 r

localparam int unsigned RnRegionBaseLo = 'h100;  // + 16 r
localparam int unsigned RnRegionBaseHi = 'h104;
localparam int unsigned RnRegionCtrl = 'h108;
localparam int unsigned RnHashCtrl = 'h200;
localparam int unsigned RnHashBaseLo = 'h204;
localparam int unsigned RnHashBaseHi = 'h208;
localparam int unsigned RnHashMaskLo = 'h20c;
localparam int unsigned RnHashMaskHi = 'h210;
localparam int unsigned RnHashTarget = 'h220;  // + 4 t
localparam int unsigned RnDefault = 'h240;

localparam int unsigned XpUnroutable = 'h108;
localparam int unsigned XpFlitsReq = 'h110;  // then RSP, SNP and DAT

localparam int unsigned SliceClassMin = 'h200;
localparam int unsigned SlicePortLimit = 'h204;  // + 4 p
localparam int unsigned SliceStatus = 'h240;
localparam int unsigned SliceClassUsed = 'h244;
localparam int unsigned SliceClassGranted = 'h248;
localparam int unsigned SliceProtocolErrors = 'h24c;
localparam int unsigned SlicePortOut = 'h250;  // + 4 p
localparam int unsigned SliceScrubInterval = 'h270;
localparam int unsigned SliceLostRelease = 'h274;

localparam int unsigned MiscDefaultCount = 'h100;
localparam int unsigned MiscDefaultAddrLo = 'h104;
localparam int unsigned MiscDefaultAddrHi = 'h108;
localparam int unsigned MiscRetryCount = 'h10c;
localparam int unsigned MiscDvmCount = 'h110;
localparam int unsigned MiscDvmStatus = 'h114;

// Each map test draws lines that no earlier step of the run has touched, so a
// line is never cached at two homes or read from two memory ports.
bit map_line_used[dv_line_t];

function automatic dv_line_t fresh_line(lse_rng rng, pa_t base, int unsigned span_bits);
  dv_line_t line;
  do begin
    pa_t pa = base | (pa_t'({rng.next(), rng.next()}) & ((pa_t'(1) << span_bits) - 1));
    line = pa_to_line(pa);
  end while (map_line_used.exists(
      line
  ));
  map_line_used[line] = 1;
  return line;
endfunction

task automatic strobe_write(logic [7:0] page, int unsigned offset, logic [31:0] value,
                            logic [3:0] strb);
  logic [31:0] unused;
  bit slverr;
  bit timed_out;
  apb.access(1, apb.address(page, offset), value, strb, unused, slverr, timed_out);
  lse_report::check(!slverr && !timed_out, $sformatf(
                    "APB write of page %02h offset %03h with strobes %b failed", page, offset, strb
                    ));
endtask

task automatic expect_reg(logic [7:0] page, int unsigned offset, logic [31:0] expected,
                          string what);
  logic [31:0] value;
  cfg_read(page, offset, value);
  lse_report::check(
      value == expected, $sformatf(
      "%s (page %02h offset %03h) reads %08h, expected %08h", what, page, offset, value, expected));
endtask

// Reads each line once, spread over the clusters, at most four open per cluster.
task automatic read_lines(dv_line_t lines[$], ref lse_cl_txn txns[$],
                          input req_op_e op = REQ_READ_ONCE);
  longint unsigned deadline = dv_cycle + 40000;
  txns.delete();
  foreach (lines[i]) begin
    int c = i % Clusters;
    while (cluster[c].outstanding() >= 4 && dv_cycle < deadline) @(posedge clk);
    txns.push_back(cluster[c].start(op, lines[i]));
  end
  foreach (txns[i]) while (!txns[i].done && dv_cycle < deadline) @(posedge clk);
  foreach (txns[i])
    lse_report::check(txns[i].done, $sformatf("%s of line %0h did not complete", op.name(), lines[i]
                      ));
endtask

// HOME ADDRESS MAP
// Settings of the slices' maps as programmed, for the reference lookup.
int unsigned home_count;
int unsigned home_top[3];
int unsigned home_stripe[6];
bit home_region_valid[2];
pa_t home_region_base[2];
int unsigned home_region_size[2];
int unsigned home_region_port[2];

// memory port that carried the read of each line
int mem_read_port[dv_line_t];
int unsigned mem_read_twice = 0;

task automatic watch_mem_reads();
  forever begin
    @(posedge clk);
    for (int p = 0; p < MemPorts; p++) begin
      if (noc_mem_arvalid[p] === 1'b1 && mem_noc_arready[p] === 1'b1) begin
        dv_line_t line = pa_to_line(noc_mem_ar[p].addr);
        if (mem_read_port.exists(line)) mem_read_twice++;
        mem_read_port[line] = p;
      end
    end
  end
endtask

function automatic int unsigned home_map_port(pa_t pa);
  logic [2:0] hash = pa[10:8] ^ pa[13:11] ^ pa[16:14];
  logic [2:0] top;
  int unsigned index;
  for (int r = 0; r < 2; r++) begin
    int unsigned size = home_region_size[r] < 16 ? 16 : home_region_size[r] > 48 ? 48 :
        home_region_size[r];
    if (home_region_valid[r] && (pa >> size) == (home_region_base[r] >> size))
      return home_region_port[r];
  end
  for (int k = 0; k < 3; k++) top[k] = home_top[k] < 48 ? pa[home_top[k]] : 1'b0;
  case (home_count)
    2: index = ^pa[47:6];
    3: index = (hash ^ {1'b0, top[1], top[0]}) % 3;
    4: begin
      logic [1:0] fold = '0;
      for (int b = 6; b < 48; b += 2) fold ^= pa[b+:2];
      index = fold;
    end
    5: index = (hash ^ top) % 5;
    6: index = (hash ^ top) % 6;
    default: index = 0;
  endcase
  return home_stripe[index] >= MemPorts ? 0 : home_stripe[index];
endfunction

task automatic home_map_program();
  logic [31:0] stripe = '0;
  for (int i = 0; i < 6; i++) stripe[3*i+:3] = 3'(home_stripe[i]);
  for (int s = 0; s < num_slices(Build); s++) begin
    cfg_write(slice_page(s), SamControl, 32'(home_count));
    cfg_write(slice_page(s), SamTopBits, {
              10'b0, 6'(home_top[2]), 2'b0, 6'(home_top[1]), 2'b0, 6'(home_top[0])});
    cfg_write(slice_page(s), SamStripeMap, stripe);
    for (int r = 0; r < 2; r++) begin
      cfg_write(slice_page(s), SamRegionBase + 8 * r, home_region_base[r][47:16]);
      cfg_write(slice_page(s), SamRegionCtrl + 8 * r, {
                9'b0,
                mem_node_id(Build, home_region_port[r]),
                2'b0,
                6'(home_region_size[r]),
                7'b0,
                home_region_valid[r]
                });
    end
    expect_reg(slice_page(s), SamControl, 32'(home_count), "SAM_CONTROL");
    expect_reg(slice_page(s), SamStripeMap, stripe, "SAM_STRIPE_MAP");
  end
endtask

// Reads fresh lines and checks the memory port of each against the table.
task automatic home_map_round(lse_rng rng, int unsigned lines, string what, pa_t base = '0,
                              int unsigned span_bits = 47);
  dv_line_t batch[$];
  lse_cl_txn txns[$];
  int unsigned wrong = 0;
  int unsigned used[int];
  for (int i = 0; i < lines; i++) batch.push_back(fresh_line(rng, base, span_bits));
  read_lines(batch, txns);
  repeat (20) @(posedge clk);
  foreach (batch[i]) begin
    int unsigned expected = home_map_port(line_to_pa(batch[i]));
    if (!mem_read_port.exists(batch[i])) begin
      lse_report::fail($sformatf("%s: line %0h was read from no memory port", what, batch[i]));
      continue;
    end
    used[mem_read_port[batch[i]]] = 1;
    if (mem_read_port[batch[i]] != int'(expected)) begin
      if (wrong++ < 4)
        lse_report::fail($sformatf(
                         "%s: line %0h read from memory port %0d, expected %0d",
                         what,
                         batch[i],
                         mem_read_port[batch[i]],
                         expected
                         ));
    end
  end
  lse_report::check(wrong == 0, $sformatf(
                    "%s: %0d of %0d lines on the wrong memory port", what, wrong, lines));
  lse_report::info($sformatf("%s: %0d lines on %0d memory ports", what, lines, used.size()));
endtask

task automatic test_home_map();
  lse_rng rng = new(seed * 6151 + 5);
  int unsigned top_sets[3][3] = '{'{30, 31, 32}, '{7, 20, 46}, '{47, 50, 63}};
  fabric_reset();
  bring_up();
  fork
    watch_mem_reads();
  join_none

  // reset values
  for (int s = 0; s < num_slices(Build); s++) begin
    expect_reg(slice_page(s), SamControl, MemPorts, "SAM_CONTROL at reset");
    expect_reg(slice_page(s), SamTopBits, 32'h0020_1f1e, "SAM_TOP_BITS at reset");
    expect_reg(slice_page(s), SamStripeMap, 32'h0002_c688, "SAM_STRIPE_MAP at reset");
    for (int r = 0; r < 2; r++) begin
      expect_reg(slice_page(s), SamRegionBase + 8 * r, 0, "SAM region base at reset");
      expect_reg(slice_page(s), SamRegionCtrl + 8 * r, 32'h0000_1000,
                 "SAM region control at reset");
    end
  end
  home_count = MemPorts;
  home_top   = '{30, 31, 32};
  for (int i = 0; i < 6; i++) home_stripe[i] = i;
  home_region_valid = '{0, 0};
  home_region_base  = '{0, 0};
  home_region_size  = '{16, 16};
  home_region_port  = '{0, 0};
  home_map_round(rng, 24, "reset map");

  // every stripe count, with map entries in and past the port range
  for (int count = 1; count <= 6; count++) begin
    for (int variant = 0; variant < 3; variant++) begin
      home_count = count;
      home_top   = top_sets[variant];
      for (int i = 0; i < 6; i++)
      home_stripe[i] = variant == 0 ? (i + 1) % MemPorts : variant == 1 ? (i * 5 + 2) % 8 : 7 - i;
      home_map_program();
      home_map_round(rng, 24, $sformatf("%0d stripes, map variant %0d", count, variant));
    end
  end

  // a count of 0 or 7 is ignored
  for (int s = 0; s < num_slices(Build); s++) begin
    cfg_write(slice_page(s), SamControl, 0);
    expect_reg(slice_page(s), SamControl, 6, "SAM_CONTROL after a write of 0");
    cfg_write(slice_page(s), SamControl, 7);
    expect_reg(slice_page(s), SamControl, 6, "SAM_CONTROL after a write of 7");
  end

  // byte strobes of the top bits
  for (int s = 0; s < num_slices(Build); s++) begin
    strobe_write(slice_page(s), SamTopBits, 32'h0015_2a3f, 4'b0010);
    expect_reg(slice_page(s), SamTopBits, {
               10'b0, 6'(home_top[2]), 2'b0, 6'h2a, 2'b0, 6'(home_top[0])},
               "SAM_TOP_BITS after a byte 1 write");
  end
  home_top[1] = 'h2a;

  // two regions, the first inside the second, and a size read back limited
  home_count = 2;
  home_top = '{30, 31, 32};
  for (int i = 0; i < 6; i++) home_stripe[i] = i % MemPorts;
  home_region_valid = '{1, 1};
  home_region_base  = '{48'h0123_4560_0000, 48'h0123_4000_0000};
  home_region_size  = '{20, 30};
  home_region_port  = '{1 % MemPorts, 0};
  home_map_program();
  home_map_round(rng, 16, "inside region 0", 48'h0123_4560_0000, 20);
  home_map_round(rng, 16, "inside region 1 only", 48'h0123_4000_0000, 30);
  home_map_round(rng, 16, "outside both regions");
  home_region_size = '{8, 60};
  home_region_base = '{48'h0222_2222_0000, 48'h0333_0000_0000};
  home_region_port = '{0, 1 % MemPorts};
  home_map_program();
  for (int s = 0; s < num_slices(Build); s++) begin
    logic [31:0] value;
    cfg_read(slice_page(s), SamRegionCtrl, value);
    lse_report::check(value[13:8] == 16, $sformatf("region size 8 reads back as %0d", value[13:8]));
    cfg_read(slice_page(s), SamRegionCtrl + 8, value);
    lse_report::check(value[13:8] == 48, $sformatf("region size 60 reads back as %0d", value[13:8]
                      ));
  end
  home_map_round(rng, 16, "64 KiB region 0", 48'h0222_2222_0000, 16);
  home_map_round(rng, 16, "whole-space region 1");
  lse_report::check(mem_read_twice == 0, $sformatf(
                    "%0d fresh lines read from memory twice", mem_read_twice));
endtask

// REQUESTER ADDRESS MAP
// Every cluster port gets the same map, so each line has one home.
bit req_region_valid[16];
pa_t req_region_base[16];
int unsigned req_region_size[16];
node_id_t req_region_target[16];
bit req_hash_valid;
int unsigned req_hash_code;
int unsigned req_hash_size;
pa_t req_hash_base;
logic [41:0] req_hash_mask;
node_id_t req_hash_target[8];

function automatic bit req_covers(pa_t pa, pa_t base, int unsigned size);
  int unsigned bits = size < 12 ? 12 : size;
  return bits >= 48 || (pa >> bits) == (base >> bits);
endfunction

// target node of an address, or the misc node
function automatic node_id_t req_map_target(pa_t pa);
  logic [41:0] masked = pa[47:6] & req_hash_mask;
  int unsigned bits = req_hash_code;
  int unsigned index = 0;
  for (int r = 0; r < 16; r++)
  if (req_region_valid[r] && req_covers(pa, req_region_base[r], req_region_size[r]))
    return req_region_target[r];
  if (!req_hash_valid || !req_covers(pa, req_hash_base, req_hash_size)) return misc_node_id(Build);
  for (int i = 0; i < 42; i++) if (bits != 0 && masked[i]) index ^= 1 << (i % bits);
  return req_hash_target[index];
endfunction

task automatic req_map_program();
  for (int c = 0; c < Clusters; c++) begin
    logic [7:0] page = cluster_page(c);
    for (int r = 0; r < 16; r++) begin
      cfg_write(page, RnRegionBaseLo + 16 * r, {req_region_base[r][31:12], 12'b0});
      cfg_write(page, RnRegionBaseHi + 16 * r, {16'b0, req_region_base[r][47:32]});
      cfg_write(page, RnRegionCtrl + 16 * r, {
                req_region_valid[r], 8'b0, req_region_target[r], 10'b0, 6'(req_region_size[r])});
    end
    cfg_write(page, RnHashBaseLo, {req_hash_base[31:12], 12'b0});
    cfg_write(page, RnHashBaseHi, {16'b0, req_hash_base[47:32]});
    cfg_write(page, RnHashMaskLo, req_hash_mask[31:0]);
    cfg_write(page, RnHashMaskHi, {22'b0, req_hash_mask[41:32]});
    for (int t = 0; t < 8; t++) cfg_write(page, RnHashTarget + 4 * t, {25'b0, req_hash_target[t]});
    cfg_write(page, RnHashCtrl, {req_hash_valid, 13'b0, 2'(req_hash_code), 10'b0, 6'(req_hash_size)
              });
  end
endtask

// Reads fresh lines, and a line that goes to the misc node must end NDERR.
task automatic req_map_round(lse_rng rng, int unsigned lines, string what, pa_t base = '0,
                             int unsigned span_bits = 46);
  dv_line_t batch[$];
  lse_cl_txn txns[$];
  int unsigned wrong = 0;
  int unsigned unmapped = 0;
  for (int i = 0; i < lines; i++) begin
    dv_line_t line = fresh_line(rng, base, span_bits);
    batch.push_back(line);
    if (req_map_target(line_to_pa(line)) == misc_node_id(Build))
      ref_model.add_error_window(line_to_pa(line), line_to_pa(line) + 63, RESP_ERR_NDERR);
  end
  read_lines(batch, txns);
  foreach (batch[i]) begin
    node_id_t expected = req_map_target(line_to_pa(batch[i]));
    bit ok;
    if (!txns[i].done) continue;
    if (expected == misc_node_id(Build)) begin
      unmapped++;
      ok = txns[i].err == RESP_ERR_NDERR;
    end else ok = txns[i].err == RESP_ERR_OK && txns[i].data_home == expected;
    if (!ok && wrong++ < 4)
      lse_report::fail($sformatf(
                       "%s: line %0h answered by %02h with %s, expected node %02h",
                       what,
                       batch[i],
                       txns[i].data_home,
                       txns[i].err.name(),
                       expected
                       ));
  end
  lse_report::check(wrong == 0, $sformatf(
                    "%s: %0d of %0d lines at the wrong target", what, wrong, lines));
  lse_report::info($sformatf("%s: %0d lines, %0d unmapped", what, lines, unmapped));
endtask

task automatic test_req_map();
  lse_rng   rng = new(seed * 7717 + 9);
  node_id_t s0 = slice_node_id(Build, 0);
  node_id_t s1 = slice_node_id(Build, num_slices(Build) - 1);
  // Each map change rewrites every cluster port's page over the ring, which
  // on the large build takes four times the ports and a ring four times as
  // long, so that build gets a longer watchdog.
  if (Build == BUILD_LARGE && !$test$plusargs("max_cycles=")) max_cycles = 600000;
  fabric_reset();

  // reset values
  for (int c = 0; c < Clusters; c++) begin
    logic [7:0] page = cluster_page(c);
    for (int r = 0; r < 16; r += 5)
    expect_reg(page, RnRegionCtrl + 16 * r, 0, "region control at reset");
    expect_reg(page, RnHashMaskLo, 32'hffff_ffff, "hash mask low at reset");
    expect_reg(page, RnHashMaskHi, 32'h0000_03ff, "hash mask high at reset");
    for (int t = 0; t < 8; t++)
    expect_reg(page, RnHashTarget + 4 * t, {
               25'b0, t < num_slices(Build) ? slice_node_id(Build, t) : s0},
               "hash target at reset");
    expect_reg(page, RnDefault, {25'b0, misc_node_id(Build)}, "default target");
  end
  bring_up();

  // hash group of 1, 2, 4 and 8 targets under full and partial masks
  req_region_valid = '{default: 0};
  req_region_base = '{default: 0};
  req_region_size = '{default: 0};
  req_region_target = '{default: 0};
  req_hash_valid = 1;
  req_hash_size = 48;
  req_hash_base = '0;
  for (int t = 0; t < 8; t++) req_hash_target[t] = (t == 1 || t == 2 || t == 4 || t == 7) ? s1 : s0;
  for (int code = 0; code < 4; code++) begin
    for (int masks = 0; masks < 2; masks++) begin
      req_hash_code = code;
      req_hash_mask = masks == 0 ? '1 : 42'h2a5_0f0f_3c3c;
      req_map_program();
      req_map_round(rng, 24, $sformatf("%0d hash targets, mask %0d", 1 << code, masks));
    end
  end

  // a hash range of 2^40 bytes, and an invalid group
  req_hash_code = 1;
  req_hash_mask = '1;
  req_hash_size = 40;
  req_hash_base = 48'h0500_0000_0000;
  req_map_program();
  req_map_round(rng, 16, "inside the hash range", 48'h0500_0000_0000, 40);
  req_map_round(rng, 8, "outside the hash range", 48'h0600_0000_0000, 40);
  req_hash_valid = 0;
  req_map_program();
  req_map_round(rng, 8, "hash group invalid", 48'h0500_0000_0000, 40);

  // sixteen regions, some overlapping, sizes below 12 and base bits below the size
  req_hash_valid = 1;
  req_hash_size  = 48;
  req_hash_base  = '0;
  for (int r = 0; r < 16; r++) begin
    req_region_valid[r] = r != 5;
    req_region_size[r] = r < 4 ? 8 + r : 14 + r;
    req_region_base[r] = 48'h0700_0000_0000 + (pa_t'(r / 2) << 32) + 48'h0000_0000_3000 +
        pa_t'(r) * 48'h1000;
    req_region_target[r] = r % 3 == 0 ? s1 : s0;
  end
  req_map_program();
  for (int r = 0; r < 16; r++)
    req_map_round(rng, 4, $sformatf("region %0d", r),
                  req_region_base[r] & ~((pa_t'(1) << (
                  req_region_size[r] < 12 ? 12 : req_region_size[r])) - 1),
                  req_region_size[r] < 12 ? 12 : req_region_size[r]);
  req_map_round(rng, 16, "around the regions", 48'h0700_0000_0000, 36);

  // back to the reset map for the final check
  req_region_valid = '{default: 0};
  req_hash_code = num_slices(Build) == 8 ? 3 : num_slices(Build) == 4 ? 2 : 1;
  req_hash_mask = '1;
  for (int t = 0; t < 8; t++)
    req_hash_target[t] = t < num_slices(Build) ? slice_node_id(Build, t) : s0;
  req_map_program();
  req_map_round(rng, 16, "reset map again");
endtask

// CROSSPOINT COUNTERS
// Flit counts add up over the crosspoints to at least what the clusters and
// memory ports exchanged, and a write clears them.
task automatic test_xp_counters();
  logic [31:0] value;
  int unsigned total[4] = '{0, 0, 0, 0};
  int unsigned requests;
  string names[4] = '{"REQ", "RSP", "SNP", "DAT"};
  fabric_reset();
  bring_up();
  for (int x = 0; x < num_xps(Build); x++)
    for (int ch = 0; ch < 4; ch++)
      expect_reg(xp_page(x), XpFlitsReq + 4 * ch, 0, $sformatf(
                 "XP %0d %s flits after reset", x, names[ch]));
  shared_pool(16);
  run_random_all(60);
  wait_idle();
  repeat (10) @(posedge clk);
  requests = 0;
  for (int c = 0; c < Clusters; c++) requests += cluster[c].issued;
  for (int x = 0; x < num_xps(Build); x++) begin
    for (int ch = 0; ch < 4; ch++) begin
      cfg_read(xp_page(x), XpFlitsReq + 4 * ch, value);
      total[ch] += value;
    end
    expect_reg(xp_page(x), XpUnroutable, 0, $sformatf("XP %0d unroutable flits", x));
  end
  lse_report::info($sformatf(
                   "flits over all crosspoints: REQ %0d, RSP %0d, SNP %0d, DAT %0d",
                   total[0],
                   total[1],
                   total[2],
                   total[3]
                   ));
  lse_report::check(total[0] >= requests, $sformatf(
                    "%0d REQ flits counted for %0d requests", total[0], requests));
  lse_report::check(
      total[1] != 0 && total[3] >= ref_model.reads_checked, $sformatf(
      "RSP %0d and DAT %0d flits counted for %0d reads", total[1], total[3], ref_model.reads_checked
      ));
  lse_report::check(total[2] >= total_snoops(), $sformatf(
                    "%0d SNP flits counted for %0d snoops", total[2], total_snoops()));
  for (int x = 0; x < num_xps(Build); x++)
    for (int ch = 0; ch < 4; ch++) cfg_write(xp_page(x), XpFlitsReq + 4 * ch, 0);
  repeat (10) @(posedge clk);
  for (int x = 0; x < num_xps(Build); x++)
    for (int ch = 0; ch < 4; ch++)
      expect_reg(xp_page(x), XpFlitsReq + 4 * ch, 0, $sformatf(
                 "XP %0d %s flits after a clear", x, names[ch]));
  check_traffic(Clusters * 60);
endtask

// UNROUTABLE TARGETS
// Cluster 1 sends a request to a node outside the mesh, and then one to an
// absent device port of a present crosspoint. Both are dropped and recorded.
task automatic test_xp_unroutable();
  localparam int Sender = 1;
  // A 4x4 mesh takes every coordinate that the two-bit x and y fields can
  // name, so only a smaller mesh leaves a node outside it.
  bit off_mesh = mesh_dim(Build) < 4;
  node_id_t outside = make_node_id(mesh_dim(Build), 0, 0);
  node_id_t absent = '0;
  int absent_xp = -1;
  node_id_t sender_id = cluster_node_id(Build, Sender);
  int sender_xp = xp_index_of(sender_id);
  pa_t window = 48'h0000_0900_0000;
  lse_cl_txn txn;
  ras_record_t record;
  logic [31:0] count;
  for (int x = 0; x < num_xps(Build) && absent_xp < 0; x++)
    for (int p = 0; p < 4 && absent_xp < 0; p++)
      if (dev_type(Build, x, p) == NODE_NONE) begin
        absent = make_node_id(xp_x(Build, x), xp_y(Build, x), p);
        absent_xp = x;
      end
  fabric_reset();
  if (off_mesh) begin
    cfg_write(cluster_page(Sender), RnRegionBaseLo, {window[31:12], 12'b0});
    cfg_write(cluster_page(Sender), RnRegionBaseHi, {16'b0, window[47:32]});
    cfg_write(cluster_page(Sender), RnRegionCtrl, {1'b1, 8'b0, outside, 10'b0, 6'd12});
  end
  cfg_write(cluster_page(Sender), RnRegionBaseLo + 16, {window[31:12] + 20'd1, 12'b0});
  cfg_write(cluster_page(Sender), RnRegionBaseHi + 16, {16'b0, window[47:32]});
  cfg_write(cluster_page(Sender), RnRegionCtrl + 16, {1'b1, 8'b0, absent, 10'b0, 6'd12});
  bring_up();

  // off the mesh: dropped at the sender's crosspoint, on REQ from device port
  if (off_mesh) begin
    txn = cluster[Sender].start(REQ_READ_NO_SNP, pa_to_line(window));
    repeat (200) @(posedge clk);
    lse_report::check(!txn.done, "request to a node outside the mesh was answered");
    ras_read(xp_page(sender_xp), XpUnroutable, count);
    lse_report::check(count == 1, $sformatf(
                      "XP %0d counted %0d unroutable flits, expected 1", sender_xp, count));
    read_record(xp_page(sender_xp), record);
    check_record_class("unroutable flit", record, ClassUncontainable);
    lse_report::check(
        record.syndrome[15:14] == 2'd3 && record.syndrome[13:12] == 2'd0 &&
                          record.syndrome[10:8] == 3'(4 + sender_id[2:1]) &&
                          record.syndrome[6:0] == outside,
        $sformatf(
        "unroutable syndrome %08h, expected cause 3, REQ, input %0d, target %02h",
        record.syndrome,
        4 + sender_id[2:1],
        outside
        ));
    lse_report::check(noc_irq_critical === 1'b1,
                      "critical interrupt low after an unroutable flit");
    cfg_write(xp_page(sender_xp), XpUnroutable, 0);
    clear_record(xp_page(sender_xp));
  end else lse_report::info("no node ID lies outside the mesh");

  // an absent device port: dropped at that crosspoint
  if (absent_xp >= 0) begin
    txn = cluster[Sender].start(REQ_READ_NO_SNP, pa_to_line(window) + 64);
    repeat (200) @(posedge clk);
    lse_report::check(!txn.done, "request to an absent device port was answered");
    ras_read(xp_page(absent_xp), XpUnroutable, count);
    lse_report::check(count == 1, $sformatf(
                      "XP %0d counted %0d unroutable flits, expected 1", absent_xp, count));
    read_record(xp_page(absent_xp), record);
    check_record_class("flit to an absent device port", record, ClassUncontainable);
    lse_report::check(record.syndrome[15:14] == 2'd3 && record.syndrome[6:0] == absent, $sformatf(
                      "syndrome %08h, expected cause 3 and target %02h", record.syndrome, absent));
    lse_report::check(noc_irq_critical === 1'b1,
                      "critical interrupt low after a flit to an absent device port");
  end else lse_report::info("every device port is present, no absent port to aim at");

  // the fabric still serves the other clusters
  for (int c = 0; c < Clusters; c++) begin
    if (c == Sender) continue;
    do_req(c, REQ_READ_SHARED, mem_line(40 + c), txn);
  end
  expect_idle_at_end = 0;
endtask

function automatic int xp_index_of(node_id_t id);
  for (int x = 0; x < num_xps(Build); x++)
  if (make_node_id(xp_x(Build, x), xp_y(Build, x), 0) == (id & 7'h78)) return x;
  return 0;
endfunction

// SLICE REGISTERS
// Reset values, byte strobes and read-back, then traffic with one read and
// one write allowed per memory port and the patrol scrubber running.
task automatic test_slice_regs();
  logic [31:0] value;
  int unsigned reads = 64 / num_slices(Build);
  int unsigned writes = 32 / num_slices(Build);
  fabric_reset();
  for (int s = 0; s < num_slices(Build); s++) begin
    logic [7:0] page = slice_page(s);
    expect_reg(page, SliceClassMin, 32'h0404_0404, "CLASS_MIN at reset");
    for (int p = 0; p < 6; p++)
    expect_reg(page, SlicePortLimit + 4 * p, {17'b0, 7'(writes), 1'b0, 7'(reads)}, $sformatf(
               "PORT_LIMIT%0d at reset", p));
    cfg_read(page, SliceStatus, value);
    lse_report::check(value[16] && value[7:0] == 0, $sformatf(
                      "slice %0d STATUS %08h at reset", s, value));
    expect_reg(page, SliceClassUsed, 0, "CLASS_USED at reset");
    expect_reg(page, SliceClassGranted, 0, "CLASS_GRANTED at reset");
    expect_reg(page, SliceProtocolErrors, 0, "PROTOCOL_ERRORS at reset");
    for (int p = 0; p < 6; p++) expect_reg(page, SlicePortOut + 4 * p, 0, "PORT_OUT at reset");
    expect_reg(page, SliceScrubInterval, 0, "SCRUB_INTERVAL at reset");
    expect_reg(page, SliceLostRelease, 0, "LOST_RELEASE at reset");

    // one byte of CLASS_MIN at a time
    for (int b = 0; b < 4; b++) begin
      logic [31:0] expected = 32'h0404_0404;
      logic [31:0] written = 32'h0707_0707;
      expected[8*b+:8] = 8'(b + 1);
      written[8*b+:8]  = 8'(b + 1);
      strobe_write(page, SliceClassMin, written, 4'b1 << b);
      expect_reg(page, SliceClassMin, expected, $sformatf("CLASS_MIN after a byte %0d write", b));
      strobe_write(page, SliceClassMin, 32'h0404_0404, 4'b1 << b);
    end
    for (int p = 0; p < MemPorts; p++) begin
      cfg_write(page, SlicePortLimit + 4 * p, 32'h0000_0101);
      expect_reg(page, SlicePortLimit + 4 * p, 32'h0000_0101, "PORT_LIMIT of one each");
    end
    cfg_write(page, SliceScrubInterval, 32'h0001_0040);
    expect_reg(page, SliceScrubInterval, 32'h0000_0040, "SCRUB_INTERVAL after a write");
  end

  // traffic through the narrow limits, with the scrubber passing by
  bring_up();
  shared_pool(48);
  for (int i = 0; i < MemPorts; i++) mem[i].latency = 30;
  run_random_all(80);
  wait_idle();
  repeat (20) @(posedge clk);
  for (int s = 0; s < num_slices(Build); s++) begin
    logic [7:0] page = slice_page(s);
    for (int p = 0; p < 6; p++) expect_reg(page, SlicePortOut + 4 * p, 0, "PORT_OUT when idle");
    cfg_read(page, SliceStatus, value);
    lse_report::check(value[16] && value[7:0] == 0, $sformatf(
                      "slice %0d STATUS %08h when idle", s, value));
    expect_reg(page, SliceClassUsed, 0, "CLASS_USED when idle");
    expect_reg(page, SliceProtocolErrors, 0, "PROTOCOL_ERRORS after clean traffic");
    cfg_write(page, SliceProtocolErrors, 0);
    cfg_write(page, SliceScrubInterval, 0);

    // a LOST release with no LOST way finishes
    cfg_write(page, SliceLostRelease, 1);
    for (longint unsigned deadline = dv_cycle + 20000; dv_cycle < deadline;) begin
      cfg_read(page, SliceLostRelease, value);
      if (value[0] == 0) break;
    end
    lse_report::check(value[0] == 0, $sformatf("slice %0d LOST_RELEASE still running", s));
    for (int p = 0; p < MemPorts; p++)
    cfg_write(page, SlicePortLimit + 4 * p, {17'b0, 7'(writes), 1'b0, 7'(reads)});
  end
  check_traffic(Clusters * 80);
endtask

// DEFAULT TARGET
// Every class of request to an unmapped address gets its NDERR answer from the
// misc node, which counts it and keeps the last address.
task automatic test_unmapped_ops();
  req_op_e ops[$] = '{
      REQ_READ_SHARED,
      REQ_READ_CLEAN,
      REQ_READ_UNIQUE,
      REQ_READ_NOT_SHARED_DIRTY,
      REQ_READ_NO_SNP,
      REQ_READ_ONCE,
      REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_UNIQUE_FULL,
      REQ_WRITE_NO_SNP_PTL,
      REQ_WRITE_NO_SNP_FULL,
      REQ_CLEAN_SHARED,
      REQ_CLEAN_INVALID,
      REQ_MAKE_INVALID,
      REQ_STASH_ONCE_SHARED
  };
  logic [7:0] misc = dev_page(misc_node_id(Build));
  lse_cl_txn txn;
  int unsigned sent = 0;
  logic [31:0] value;
  fabric_reset();
  expect_reg(misc, MiscDefaultCount, 0, "DEFAULT_COUNT at reset");
  for (int c = 0; c < Clusters; c++) begin
    logic [7:0] page = cluster_page(c);
    cfg_write(page, RnHashCtrl, {1'b1, 13'b0, 2'(Build == BUILD_LARGE ? 3 : 1), 10'b0, 6'd47});
  end
  bring_up();
  foreach (ops[i]) begin
    int c = i % Clusters;
    dv_line_t line = pa_to_line(UnmappedBase) + dv_line_t'(16 + i);
    do_req(c, ops[i], line, txn);
    lse_report::check(txn.err == RESP_ERR_NDERR, $sformatf(
                      "unmapped %s ended with %s", ops[i].name(), txn.err.name()));
    if (ops[i] inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE, REQ_READ_NOT_SHARED_DIRTY,
                       REQ_READ_NO_SNP, REQ_READ_ONCE})
      lse_report::check(
          txn.data == '0 && txn.resp == RESP_I, $sformatf(
          "unmapped %s: data or state %s not zero and I", ops[i].name(), txn.resp.name()));
    sent++;
    expect_reg(misc, MiscDefaultCount, sent, $sformatf("DEFAULT_COUNT after %s", ops[i].name()));
    expect_reg(misc, MiscDefaultAddrLo, line_to_pa(line) & 32'hffff_ffff, "DEFAULT_ADDR_LO");
    cfg_read(misc, MiscDefaultAddrHi, value);
    lse_report::check(value[15:0] == UnmappedBase[47:32] && value[22:16] == cluster_node_id(Build, c
                      ) && value[29:24] == ops[i], $sformatf(
                      "DEFAULT_ADDR_HI %08h after %s from cluster %0d", value, ops[i].name(), c));
  end
  expect_reg(misc, MiscDefaultCount, sent, "DEFAULT_COUNT at the end");
  // writes to the read-only registers are ignored
  cfg_write(misc, MiscDefaultCount, 0);
  expect_reg(misc, MiscDefaultCount, sent, "DEFAULT_COUNT after a write");
  expect_reg(misc, MiscRetryCount, 0, "RETRY_COUNT with no DVMOp");
endtask

// DVM FLOOD
// Every cluster sends more non-sync operations than the misc node holds, and
// Syncs among them, so some are retried and resent on their grants.
task automatic test_dvm_flood();
  logic [7:0] misc = dev_page(misc_node_id(Build));
  lse_cl_txn txns[$];
  logic [31:0] value;
  longint unsigned deadline;
  int unsigned total = 0;
  int unsigned failed = 0;
  fabric_reset();
  bring_up();
  for (int round = 0; round < 3; round++) begin
    for (int n = 0; n < 6; n++) begin
      for (int c = 0; c < Clusters; c++) begin
        dv_line_t payload = dv_line_t'(n == 5 ? 4 : (n + c) % 4) << 5;
        txns.push_back(cluster[c].start(REQ_DVM_OP, payload | dv_line_t'(round * 8 + n)));
        total++;
      end
    end
    if (round == 1) begin
      repeat (5) @(posedge clk);
      cfg_read(misc, MiscDvmStatus, value);
      lse_report::info($sformatf("DVM_STATUS %08h in the flood", value));
    end
    deadline = dv_cycle + 30000;
    foreach (txns[i]) while (!txns[i].done && dv_cycle < deadline) @(posedge clk);
  end
  foreach (txns[i]) if (!txns[i].done || txns[i].err != RESP_ERR_OK) failed++;
  lse_report::check(failed == 0, $sformatf("%0d of %0d DVMOps not completed with OK", failed, total
                    ));
  expect_reg(misc, MiscDvmCount, total, "DVM_COUNT");
  cfg_read(misc, MiscRetryCount, value);
  lse_report::check(value != 0 && value == ref_model.retries_seen, $sformatf(
                    "RETRY_COUNT %0d, %0d RetryAcks seen", value, ref_model.retries_seen));
  expect_reg(misc, MiscDvmStatus, 0, "DVM_STATUS when idle");
endtask

// ERROR COUNTERS
// Read errors from memory are counted by the memory port that took them, and
// a write clears each counter of the memory ports and the I/O home.
task automatic test_unit_counters();
  int unsigned io_home_counters[5] = '{'h188, 'h18c, 'h190, 'h194, 'h198};
  lse_cl_txn txn;
  logic [31:0] value;
  int unsigned seen = 0;
  fabric_reset();
  bring_up();
  for (int p = 0; p < MemPorts; p++)
    for (int offset = 'h100; offset <= 'h118; offset += 4)
      expect_reg(dev_page(mem_node_id(Build, p)), offset, 0, $sformatf(
                 "memory port %0d register %03h at reset", p, offset));

  for (int l = 0; l < 8; l++) begin
    dv_line_t line = mem_line(7000 + 3 * l);
    for (int p = 0; p < MemPorts; p++)
    mem[p].inject_read_error(line, l % 2 ? AxiRespDecErr : AxiRespSlvErr);
    do_req(l % Clusters, REQ_READ_ONCE, line, txn);
    lse_report::check(txn.poison != 0 || txn.err == RESP_ERR_DERR, $sformatf(
                      "line %0h read after a memory error came back clean", line));
  end
  repeat (20) @(posedge clk);
  for (int p = 0; p < MemPorts; p++) begin
    logic [7:0] page = dev_page(mem_node_id(Build, p));
    cfg_read(page, 'h110, value);
    lse_report::check(value == mem[p].errors_sent, $sformatf(
                      "memory port %0d READ_ERRORS %0d, the memory sent %0d error beats",
                      p,
                      value,
                      mem[p].errors_sent
                      ));
    seen += value;
    for (int offset = 'h110; offset <= 'h118; offset += 4) begin
      cfg_write(page, offset, 32'h5a5a_5a5a);
      expect_reg(page, offset, 0, $sformatf("memory port %0d counter %03h after a write", p, offset
                 ));
    end
    for (int offset = 'h100; offset <= 'h10c; offset += 4)
    expect_reg(page, offset, 0, $sformatf("memory port %0d occupancy %03h when idle", p, offset));
  end
  lse_report::check(seen == 16, $sformatf("%0d read error beats counted for 8 lines", seen));

  foreach (io_home_counters[i]) begin
    cfg_write(io_home_page(), io_home_counters[i], 32'hffff_ffff);
    expect_reg(io_home_page(), io_home_counters[i], 0, "I/O home counter after a write");
  end
  check_traffic(8);
endtask

// SNOOPS BY HOLDER STATE
// Cluster 0 holds a fresh line in one state (cluster 1 helps to make SC and
// SD), and cluster 2 sends one request that snoops it. For state I, cluster 0
// holds the line UC or SC and sends Evict while its sends are held, so the
// snoop finds it in I with the Evict still queued.
localparam int unsigned CovLineBase = 30000;
localparam int CovHolder = 0;
localparam int CovHelper = 1;
localparam int CovRequester = 2;

int unsigned cov_next_line = 0;
int unsigned cov_cases = 0;
int unsigned cov_setup_missed = 0;

function automatic dv_line_t cov_line();
  cov_next_line++;
  return mem_line(CovLineBase + cov_next_line);
endfunction

// Leaves the line in the given state at the holder, and returns 0 when the
// models took another path (a forward that passed the dirty line home).
task automatic cov_hold(dv_line_t line, cl_state_e state, output bit ok);
  lse_cl_txn txn;
  case (state)
    CL_UC: do_req(CovHolder, REQ_READ_UNIQUE, line, txn);
    CL_UD: begin
      do_req(CovHolder, REQ_READ_UNIQUE, line, txn);
      cluster[CovHolder].local_store(line);
    end
    CL_SC: begin
      do_req(CovHolder, REQ_READ_SHARED, line, txn);
      do_req(CovHelper, REQ_READ_SHARED, line, txn);
    end
    CL_SD: begin
      do_req(CovHolder, REQ_READ_UNIQUE, line, txn);
      cluster[CovHolder].local_store(line);
      do_req(CovHelper, REQ_READ_SHARED, line, txn);
    end
    default: ;
  endcase
  ok = cluster[CovHolder].state_of(line) == state;
endtask

// One request of cluster 2 against the holder's state. With race set, the
// holder evicts its copy first and its sends are held until it has taken a
// snoop, or for 300 cycles.
task automatic cov_case(cl_state_e state, bit race, req_op_e op, bit exclusive = 0);
  dv_line_t line = cov_line();
  lse_cl_txn txn;
  lse_cl_txn evict;
  int unsigned snoops_before;
  longint unsigned deadline;
  bit ok;
  cov_hold(line, state, ok);
  if (!ok) begin
    cov_setup_missed++;
    return;
  end
  cov_cases++;
  if (race) begin
    cluster[CovHolder].send_stall_pct = 100;
    evict = cluster[CovHolder].start(REQ_EVICT, line);
  end
  snoops_before = cluster[CovHolder].snoops;
  if (exclusive) txn = cluster[CovRequester].start_exclusive(op, line, 1);
  else if (op_is_atomic(op))
    txn = cluster[CovRequester].start_atomic(op, line, ATOMIC_ADD, 3, 8, 0, '1);
  else txn = cluster[CovRequester].start(op, line);
  if (race) begin
    deadline = dv_cycle + 300;
    while (cluster[CovHolder].snoops == snoops_before && dv_cycle < deadline) @(posedge clk);
    cluster[CovHolder].send_stall_pct = 0;
  end
  deadline = dv_cycle + 20000;
  while (!(txn.done && (!race || evict.done)) && dv_cycle < deadline) @(posedge clk);
  lse_report::check(txn.done && (!race || evict.done), $sformatf(
                    "%s from cluster %0d against %s%s did not complete", op.name(), CovRequester,
                    state.name(), race ? " evicted" : ""));
  if (!txn.done) end_of_test();
endtask

// An I/O read of one line against the holder's state, through bridge port 0.
task automatic cov_io_case(cl_state_e state, bit race);
  dv_line_t line = cov_line();
  lse_cl_txn evict;
  lse_io_burst burst;
  int unsigned snoops_before;
  longint unsigned deadline;
  bit ok;
  cov_hold(line, state, ok);
  if (!ok) begin
    cov_setup_missed++;
    return;
  end
  cov_cases++;
  if (race) begin
    cluster[CovHolder].send_stall_pct = 100;
    evict = cluster[CovHolder].start(REQ_EVICT, line);
  end
  snoops_before = cluster[CovHolder].snoops;
  burst = io[0].read(make_ax(line_to_pa(line), 1, 5, AxiBurstIncr, 0));
  if (race) begin
    deadline = dv_cycle + 300;
    while (cluster[CovHolder].snoops == snoops_before && dv_cycle < deadline) @(posedge clk);
    cluster[CovHolder].send_stall_pct = 0;
    cluster[CovHolder].wait_done(evict);
  end
  io_wait(0, burst);
endtask

task automatic test_cov_snoops();
  cl_state_e held[4] = '{CL_UC, CL_UD, CL_SC, CL_SD};
  req_op_e reads[4] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_ONCE};
  fabric_reset();
  bring_up();

  foreach (held[s]) begin
    foreach (reads[r]) cov_case(held[s], 0, reads[r]);
    cov_case(held[s], 0, REQ_READ_UNIQUE);
    cov_case(held[s], 0, REQ_CLEAN_SHARED);
    cov_case(held[s], 0, REQ_CLEAN_INVALID);
    cov_case(held[s], 0, REQ_MAKE_UNIQUE);
    cov_case(held[s], 0, REQ_WRITE_UNIQUE_PTL);
    cov_case(held[s], 0, REQ_WRITE_UNIQUE_FULL);
    cov_case(held[s], 0, REQ_ATOMIC_LOAD);
    for (int r = 0; r < 3; r++) cov_case(held[s], 0, reads[r], 1);
    if (!is_dirty(held[s])) cov_case(held[s], 0, REQ_MAKE_INVALID);
  end

  // the holder in I with its Evict queued
  for (int s = 0; s < 4; s += 2) begin
    foreach (reads[r]) cov_case(held[s], 1, reads[r]);
    cov_case(held[s], 1, REQ_READ_UNIQUE);
    cov_case(held[s], 1, REQ_CLEAN_SHARED);
    cov_case(held[s], 1, REQ_CLEAN_INVALID);
    cov_case(held[s], 1, REQ_MAKE_INVALID);
    cov_case(held[s], 1, REQ_MAKE_UNIQUE);
    cov_case(held[s], 1, REQ_ATOMIC_LOAD);
    for (int r = 0; r < 3; r++) cov_case(held[s], 1, reads[r], 1);
  end

  // I/O reads
  foreach (held[s]) cov_io_case(held[s], 0);
  cov_io_case(CL_UC, 1);
  cov_io_case(CL_SC, 1);

  // a read with nothing held, and ReadNoSnp of a cacheable line
  cov_case(CL_I, 0, REQ_READ_CLEAN);
  cov_case(CL_I, 0, REQ_READ_NOT_SHARED_DIRTY);
  cov_case(CL_I, 0, REQ_READ_NO_SNP);
  wait_idle();
  io_wait_idle();
  lse_report::info($sformatf("%0d cases run, %0d skipped because the setup took another path",
                             cov_cases, cov_setup_missed));
  lse_report::check(cov_setup_missed * 10 <= cov_cases, $sformatf(
                    "%0d of %0d setups took another path", cov_setup_missed, cov_cases));
  check_traffic(cov_cases);
endtask

// MEMORY WRITE ERRORS
// A WriteUniqueFull goes to memory, which answers SLVERR or DECERR. The next
// read of the line must carry the error, and a second full write clears it.
task automatic test_cov_mem_write_errors();
  lse_cl_txn txn;
  fabric_reset();
  bring_up();
  for (int l = 0; l < 4; l++) begin
    dv_line_t line = mem_line(CovLineBase + 900 + l);
    logic [1:0] resp = l % 2 ? AxiRespDecErr : AxiRespSlvErr;
    for (int i = 0; i < MemPorts; i++) mem[i].inject_write_error(line, resp);
    do_req(l % Clusters, REQ_WRITE_UNIQUE_FULL, line, txn);
    repeat (200) @(posedge clk);
    do_req((l + 1) % Clusters, REQ_READ_ONCE, line, txn);
    lse_report::check(txn.poison != 0 || txn.err == RESP_ERR_DERR, $sformatf(
                      "line %0h read after a write answered %0d came back clean", line, resp));
    do_req((l + 2) % Clusters, REQ_WRITE_UNIQUE_FULL, line, txn);
    repeat (200) @(posedge clk);
    do_req((l + 3) % Clusters, REQ_READ_ONCE, line, txn);
    lse_report::check(txn.poison == 0 && txn.err == RESP_ERR_OK, $sformatf(
                      "line %0h still fails after a good full write", line));
  end
  check_traffic(16);
endtask

// PERIPHERAL WRITE ERRORS
// Every cluster writes into the peripheral's SLVERR and DECERR windows through
// the I/O home, which must answer Comp with DERR and with NDERR, and then
// writes a register line that answers OKAY.
task automatic test_cov_per_write_errors();
  lse_cl_txn txn;
  fabric_reset();
  io_home_setup();
  for (int c = 0; c < Clusters; c++) begin
    logic [7:0] page = dev_page(cluster_node_id(Build, c));
    cfg_write(page, 'h100, {PerBase[31:12], 12'b0});
    cfg_write(page, 'h104, {16'b0, PerBase[47:32]});
    cfg_write(page, 'h108, {1'b1, 8'b0, io_home_node_id(Build), 10'b0, 6'(PerWindowSize)});
  end
  ref_model.add_error_window(PerSlvErrBase, PerSlvErrBase + 4095, RESP_ERR_DERR);
  ref_model.add_error_window(PerDecErrBase, PerDecErrBase + 4095, RESP_ERR_NDERR);
  bring_up();

  for (int c = 0; c < Clusters; c++) begin
    int unsigned aw_before = per.aw_log.size();
    do_req(c, c % 2 ? REQ_WRITE_NO_SNP_PTL : REQ_WRITE_NO_SNP_FULL,
           pa_to_line(PerSlvErrBase) + dv_line_t'(c), txn);
    lse_report::check(txn.err == RESP_ERR_DERR, $sformatf(
                      "cluster %0d write answered SLVERR ended with %s", c, txn.err.name()));
    do_req(c, c % 2 ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL,
           pa_to_line(PerDecErrBase) + dv_line_t'(c), txn);
    lse_report::check(txn.err == RESP_ERR_NDERR, $sformatf(
                      "cluster %0d write answered DECERR ended with %s", c, txn.err.name()));
    do_req(c, REQ_WRITE_NO_SNP_FULL, pa_to_line(PerBase) + dv_line_t'(300 + c), txn);
    lse_report::check(txn.err == RESP_ERR_OK, $sformatf(
                      "cluster %0d register write ended with %s", c, txn.err.name()));
    lse_report::check(per.aw_log.size() == aw_before + 3, $sformatf(
                      "cluster %0d: %0d AW bursts for three writes", c,
                      per.aw_log.size() - aw_before));
  end
  wait_idle();
  check_traffic(Clusters * 3);
endtask

// CLEAN COPYBACK MET BY A SNOOP
// The holder keeps a line SD or UD and sends WriteCleanFull while its sends
// are held, and cluster 2 snoops the line first with CleanShared or
// ReadShared. Only WriteBackFull and WriteEvictFull send their holder to I
// (home rules), so a holder answers from its state and the CopyBack leaves in
// the state the snoop left. SnpCleanShared from SD leaves it SC. Cluster 3
// then asks for the line unique, and every copy must be gone after it.
task automatic test_cov_clean_copyback();
  localparam int Reader = 3;
  cl_state_e held[2] = '{CL_SD, CL_UD};
  req_op_e snoopers[2] = '{REQ_CLEAN_SHARED, REQ_READ_SHARED};
  int unsigned left_in_sc = 0;
  int unsigned kept = 0;
  fabric_reset();
  bring_up();
  for (int round = 0; round < 2; round++)
  foreach (held[s])
  foreach (snoopers[r]) begin
    dv_line_t line = cov_line();
    lse_cl_txn wb;
    lse_cl_txn txn;
    cl_state_e sent_in = CL_I;
    int unsigned snoops_before;
    longint unsigned deadline;
    bit ok;
    cov_hold(line, held[s], ok);
    if (!ok) begin
      cov_setup_missed++;
      continue;
    end
    cov_cases++;

    // clean copyback held back until the snoop is answered
    cluster[CovHolder].send_stall_pct = 100;
    wb = cluster[CovHolder].start(REQ_WRITE_CLEAN_FULL, line);
    snoops_before = cluster[CovHolder].snoops;
    txn = cluster[CovRequester].start(snoopers[r], line);
    deadline = dv_cycle + 300;
    while (cluster[CovHolder].snoops == snoops_before && dv_cycle < deadline) @(posedge clk);
    if (cluster[CovHolder].state_of(line) != CL_I) kept++;
    cluster[CovHolder].send_stall_pct = 0;

    // the state in the cycle before the CopyBack data left
    deadline = dv_cycle + 20000;
    while (!wb.got_dbid && dv_cycle < deadline) begin
      sent_in = cluster[CovHolder].state_of(line);
      @(posedge clk);
    end
    if (sent_in == CL_SC) left_in_sc++;
    while (!(wb.done && txn.done) && dv_cycle < deadline) @(posedge clk);
    lse_report::check(wb.done && txn.done, $sformatf(
                      "WriteCleanFull from %s met by %s on line %0h did not complete",
                      held[s].name(), snoopers[r].name(), line));
    if (!(wb.done && txn.done)) end_of_test();

    // the filter still knows every copy
    do_req(Reader, REQ_READ_UNIQUE, line, txn);
    for (int c = 0; c < Clusters; c++)
    if (c != Reader)
      lse_report::check(cluster[c].state_of(line) == CL_I, $sformatf(
                        "cluster %0d still holds line %0h in %s after a ReadUnique of cluster %0d",
                        c, line, state_name(cluster[c].state_of(line)), Reader));
    do_req(Reader, is_dirty(cluster[Reader].state_of(line)) ? REQ_WRITE_BACK_FULL : REQ_EVICT,
           line, txn);
  end
  wait_idle();
  lse_report::info($sformatf(
                   "%0d cases, %0d setups missed, %0d holders kept a copy through the snoop, %0d CopyBacks left in SC",
                   cov_cases, cov_setup_missed, kept, left_in_sc));
  lse_report::check(cov_setup_missed * 10 <= cov_cases, $sformatf(
                    "%0d of %0d setups took another path", cov_setup_missed, cov_cases));
  lse_report::check(left_in_sc != 0, "no WriteCleanFull left in SC");
  check_traffic(cov_cases * 4);
endtask

// READNOTSHAREDDIRTY FROM A DIRTY OWNER
// The holder keeps a line UD and cluster 2 reads it with ReadNotSharedDirty.
// In every other round the holder has a WriteBackFull held back, so it must
// answer without forwarding and the slice must send the CompData itself
// (home rules). No ReadNotSharedDirty completes in SD or I.
task automatic test_cov_nsd_owner();
  int unsigned states[int unsigned];
  int unsigned forwarded = 0;
  int unsigned met = 0;
  fabric_reset();
  bring_up();
  for (int round = 0; round < 8; round++) begin
    dv_line_t line = cov_line();
    bit raced = round % 2;
    lse_cl_txn wb;
    lse_cl_txn txn;
    int unsigned snoops_before;
    longint unsigned deadline;
    bit ok;
    cov_hold(line, CL_UD, ok);
    if (!ok) begin
      cov_setup_missed++;
      continue;
    end
    cov_cases++;
    if (raced) begin
      cluster[CovHolder].send_stall_pct = 100;
      wb = cluster[CovHolder].start(REQ_WRITE_BACK_FULL, line);
    end
    snoops_before = cluster[CovHolder].snoops;
    txn = cluster[CovRequester].start(REQ_READ_NOT_SHARED_DIRTY, line);
    if (raced) begin
      deadline = dv_cycle + 300;
      while (cluster[CovHolder].snoops == snoops_before && dv_cycle < deadline) @(posedge clk);
      cluster[CovHolder].send_stall_pct = 0;
    end
    deadline = dv_cycle + 20000;
    while (!(txn.done && (!raced || wb.done)) && dv_cycle < deadline) @(posedge clk);
    lse_report::check(txn.done && (!raced || wb.done), $sformatf(
                      "ReadNotSharedDirty of line %0h%s did not complete", line,
                      raced ? " against a WriteBackFull" : ""));
    if (!txn.done) end_of_test();

    if (txn.data_source != txn.data_home) forwarded++;
    states[txn.resp]++;
    lse_report::check(!(txn.resp inside {RESP_I, RESP_SD_PD}), $sformatf(
                      "ReadNotSharedDirty of line %0h completed with resp %0d", line, txn.resp));
    if (raced && cluster[CovHolder].snoops != snoops_before) begin
      met++;
      lse_report::check(txn.data_source == txn.data_home, $sformatf(
                        "line %0h: CompData forwarded by cluster %0d, whose WriteBackFull was outstanding",
                        line, CovHolder));
    end

    // clear the line for the next round
    for (int c = 0; c < Clusters; c++) begin
      cl_state_e state = cluster[c].state_of(line);
      if (state != CL_I) do_req(c, is_dirty(state) ? REQ_WRITE_BACK_FULL : REQ_EVICT, line, txn);
    end
  end
  wait_idle();
  foreach (states[code])
    lse_report::info($sformatf("%0d ReadNotSharedDirty completed with resp %0d", states[code], code
                     ));
  lse_report::info($sformatf(
                   "%0d cases, %0d setups missed, %0d completions forwarded, %0d snoops met a WriteBackFull",
                   cov_cases, cov_setup_missed, forwarded, met));
  lse_report::check(met != 0, "no snoop met an outstanding WriteBackFull");
  lse_report::check(cov_setup_missed * 10 <= cov_cases, $sformatf(
                    "%0d of %0d setups took another path", cov_setup_missed, cov_cases));
  check_traffic(cov_cases * 2);
endtask
