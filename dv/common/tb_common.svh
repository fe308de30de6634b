// Shared testbench helpers: seeded random numbers, check counters and the watchdog.

int unsigned rng_state;
int unsigned checks_passed = 0;
int unsigned checks_failed = 0;

function automatic int unsigned rand32();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

// percent chance of a one
function automatic logic chance(int unsigned percent);
  return (rand32() % 100) < percent;
endfunction

function automatic void check(logic ok, string what);
  if (ok === 1'b1) begin
    checks_passed++;
  end else begin
    checks_failed++;
    if (checks_failed <= 20) $display("FAIL %0t: %s", $time, what);
  end
endfunction

task automatic seed_from_plusarg(int unsigned default_seed);
  int unsigned seed;
  if (!$value$plusargs("seed=%d", seed)) seed = default_seed;
  rng_state = (seed == 0) ? 32'h1 : seed;
  $display("seed %0d", seed);
endtask

task automatic finish_test();
  $display("%0d passed, %0d failed", checks_passed, checks_failed);
  if (checks_failed != 0 || checks_passed == 0) $fatal(1, "test failed");
  $finish;
endtask

task automatic watchdog(int unsigned cycles);
  repeat (cycles) @(posedge clk);
  $display("FAIL: watchdog expired after %0d cycles", cycles);
  checks_failed++;
  finish_test();
endtask
