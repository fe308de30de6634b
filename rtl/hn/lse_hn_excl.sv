// Exclusive monitor with one entry per cluster and LPID.
module lse_hn_excl
  import lse_pkg::*;
  import lse_hn_pkg::*;
#(
    parameter int unsigned Clusters = 16,
    localparam int unsigned Lpids = 1 << LpidWidth,
    localparam int unsigned Monitors = Clusters * Lpids,
    localparam int unsigned MonitorWidth = $clog2(Monitors)
) (
    input logic clk,
    input logic rst_n,

    // exclusive read, whose entry takes the line
    input logic       set_valid,
    input logic       set_unique,   // the read also made its requester unique
    input cidx_t      set_cluster,
    input lpid_t      set_lpid,
    input line_addr_t set_line,

    // exclusive CleanUnique check
    input logic       check_valid,
    input cidx_t      check_cluster,
    input lpid_t      check_lpid,
    input line_addr_t check_line,

    // write or unique acquisition, which clears the line in the other entries
    input logic       clear_valid,
    input logic       clear_is_cluster,
    input cidx_t      clear_cluster,
    input lpid_t      clear_lpid,
    input line_addr_t clear_line,

    input logic [Clusters-1:0] drop_cluster,  // isolated clusters lose every entry

    output logic check_done,
    output logic check_pass,

    output logic [Monitors-1:0] monitor_valid,
    output line_addr_t [Monitors-1:0] monitor_line
);

  function automatic logic [MonitorWidth-1:0] monitor_index(cidx_t cluster, lpid_t lpid);
    return MonitorWidth'({cluster, lpid});
  endfunction

  // OPERATION REGISTERS
  // Set and clear share one register and one compare. A check may come in the
  // same cycle from a younger pass and has its own, and it sees the update first.
  logic                          set_q;
  logic                          clear_q;
  logic                          unique_q;
  logic                          has_own_q;
  logic       [MonitorWidth-1:0] own_q;
  line_addr_t                    line_q;
  logic                          check_q;
  logic       [MonitorWidth-1:0] check_own_q;
  line_addr_t                    check_line_q;
  logic       [    Clusters-1:0] drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q   <= 1'b0;
      clear_q <= 1'b0;
      check_q <= 1'b0;
      drop_q  <= '0;
    end else begin
      set_q   <= set_valid;
      clear_q <= clear_valid && !set_valid;
      check_q <= check_valid;
      drop_q  <= drop_cluster;
    end
  end

  always_ff @(posedge clk) begin
    if (set_valid) begin
      unique_q  <= set_unique;
      has_own_q <= 1'b1;
      own_q     <= monitor_index(set_cluster, set_lpid);
      line_q    <= set_line;
    end else if (clear_valid) begin
      unique_q  <= 1'b1;
      has_own_q <= clear_is_cluster;
      own_q     <= monitor_index(clear_cluster, clear_lpid);
      line_q    <= clear_line;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      check_own_q  <= monitor_index(check_cluster, check_lpid);
      check_line_q <= check_line;
    end
  end

  // UPDATE
  logic       [Monitors-1:0] valid_q;
  line_addr_t [Monitors-1:0] entry_line_q;
  logic       [Monitors-1:0] match;
  logic       [Monitors-1:0] own_onehot;
  logic       [Monitors-1:0] drop_vector;
  logic       [Monitors-1:0] update_clear;
  logic       [Monitors-1:0] updated_valid;

  always_comb begin
    for (int unsigned m = 0; m < Monitors; m++) begin
      match[m]       = valid_q[m] && (entry_line_q[m] == line_q);
      own_onehot[m]  = has_own_q && (own_q == MonitorWidth'(m));
      drop_vector[m] = drop_q[m/Lpids];
    end
  end

  assign update_clear = ((set_q || clear_q) && unique_q) ? (match & ~own_onehot) : '0;

  always_comb begin
    updated_valid = valid_q & ~update_clear;
    if (set_q) updated_valid[own_q] = 1'b1;
  end

  // CHECK
  // A set in the same cycle gives its entry the new line before the compare.
  logic                set_same_line;
  logic [Monitors-1:0] check_match;
  logic                pass;
  logic [Monitors-1:0] check_clear;

  assign set_same_line = line_q == check_line_q;

  always_comb begin
    for (int unsigned m = 0; m < Monitors; m++) begin
      check_match[m] = (set_q && own_onehot[m]) ? set_same_line : (entry_line_q[m] == check_line_q);
    end
  end

  assign pass = check_q && updated_valid[check_own_q] && check_match[check_own_q] &&
                !drop_vector[check_own_q];

  always_comb begin
    for (int unsigned m = 0; m < Monitors; m++) begin
      check_clear[m] = pass && check_match[m] && (check_own_q != MonitorWidth'(m));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= updated_valid & ~check_clear & ~drop_vector;
    end
  end

  always_ff @(posedge clk) begin
    if (set_q) entry_line_q[own_q] <= line_q;
  end

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_done <= 1'b0;
      check_pass <= 1'b0;
    end else begin
      check_done <= check_q;
      check_pass <= pass;
    end
  end

  assign monitor_valid = valid_q;
  assign monitor_line  = entry_line_q;

endmodule
