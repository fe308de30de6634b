module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  `include "tb_common.svh"

  localparam int unsigned RrRequesters = 5;
  localparam int unsigned AgeRequesters = 6;
  localparam int unsigned AgeWidth = 3;

  // DUTS
  logic [RrRequesters-1:0] rr_req;
  logic [RrRequesters-1:0] rr_grant;
  logic rr_advance;
  logic [AgeRequesters-1:0] age_req;
  logic [AgeRequesters-1:0][AgeWidth-1:0] age;
  logic [AgeRequesters-1:0] age_grant;
  logic age_advance;

  lse_arb_rr #(
      .Requesters(RrRequesters)
  ) u_arb_rr (
      .clk(clk),
      .rst_n(rst_n),
      .req(rr_req),
      .grant(rr_grant),
      .advance(rr_advance)
  );

  lse_arb_age #(
      .Requesters(AgeRequesters),
      .AgeWidth  (AgeWidth)
  ) u_arb_age (
      .clk(clk),
      .rst_n(rst_n),
      .req(age_req),
      .age(age),
      .grant(age_grant),
      .advance(age_advance)
  );

  // MODELS
  // The last granted index; the search starts just after it.
  int rr_last;
  int age_last;
  int unsigned rr_count[RrRequesters];
  int unsigned age_count[AgeRequesters];

  function automatic int next_after(int last, int unsigned requesters, logic [31:0] eligible);
    for (int step = 1; step <= requesters; step++) begin
      int index = (last + step) % requesters;
      if (eligible[index]) return index;
    end
    return -1;
  endfunction

  function automatic logic [31:0] oldest(logic [AgeRequesters-1:0] req,
                                         logic [AgeRequesters-1:0][AgeWidth-1:0] ages);
    logic [31:0] eligible = '0;
    int max_age = -1;
    for (int i = 0; i < AgeRequesters; i++)
    if (req[i] && int'(ages[i]) > max_age) max_age = ages[i];
    for (int i = 0; i < AgeRequesters; i++) eligible[i] = req[i] && (int'(ages[i]) == max_age);
    return eligible;
  endfunction

  task automatic cycle();
    int rr_expected;
    int age_expected;
    #1;
    rr_expected  = next_after(rr_last, RrRequesters, 32'(rr_req));
    age_expected = next_after(age_last, AgeRequesters, oldest(age_req, age));
    if (rr_expected < 0) check(rr_grant == '0, "rr grant without request");
    else
      check(rr_grant == RrRequesters'(1) << rr_expected, $sformatf(
            "rr grant %b, expected index %0d", rr_grant, rr_expected));
    if (age_expected < 0) check(age_grant == '0, "age grant without request");
    else
      check(age_grant == AgeRequesters'(1) << age_expected, $sformatf(
            "age grant %b, expected index %0d", age_grant, age_expected));
    if (rr_advance && rr_expected >= 0) begin
      rr_last = rr_expected;
      rr_count[rr_expected]++;
    end
    if (age_advance && age_expected >= 0) begin
      age_last = age_expected;
      age_count[age_expected]++;
    end
    @(negedge clk);
  endtask

  task automatic clear_counts();
    foreach (rr_count[i]) rr_count[i] = 0;
    foreach (age_count[i]) age_count[i] = 0;
  endtask

  initial begin
    seed_from_plusarg(31);
    rr_req = '0;
    rr_advance = 1'b0;
    age_req = '0;
    age = '0;
    age_advance = 1'b0;
    rr_last = RrRequesters - 1;
    age_last = AgeRequesters - 1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // fairness with every requester waiting
    clear_counts();
    rr_req = '1;
    age_req = '1;
    rr_advance = 1'b1;
    age_advance = 1'b1;
    repeat (RrRequesters * AgeRequesters * 40) cycle();
    foreach (rr_count[i]) check(rr_count[i] == AgeRequesters * 40, $sformatf("rr share of %0d", i));
    foreach (age_count[i])
    check(age_count[i] == RrRequesters * 40, $sformatf("age share of %0d", i));

    // one old requester always wins
    for (int old = 0; old < AgeRequesters; old++) begin
      clear_counts();
      repeat (50) begin
        age_req = AgeRequesters'(rand32()) | (AgeRequesters'(1) << old);
        for (int i = 0; i < AgeRequesters; i++) age[i] = AgeWidth'(rand32() % 7);
        age[old] = '1;
        cycle();
      end
      check(age_count[old] == 50, $sformatf("oldest requester %0d lost", old));
    end

    // random requests, ages and advances
    repeat (20000) begin
      rr_req = RrRequesters'(rand32());
      rr_advance = chance(70);
      age_req = AgeRequesters'(rand32());
      for (int i = 0; i < AgeRequesters; i++) age[i] = AgeWidth'(rand32() % (chance(50) ? 2 : 8));
      age_advance = chance(70);
      cycle();
    end

    // reset restarts the pointer at requester zero
    rr_req = '1;
    rr_advance = 1'b1;
    repeat (2) cycle();
    #2 rst_n = 1'b0;
    rr_last  = RrRequesters - 1;
    age_last = AgeRequesters - 1;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (10) cycle();
    finish_test();
  end

  initial watchdog(30000);

endmodule
