// Usage checks of one home array, bound into it.
module lse_hn_arrays_chk #(
    parameter int unsigned Sets = 1024,
    parameter int unsigned Ways = 16,
    parameter int unsigned WriteStage = 5,  // cycles from lookup to write-back request
    parameter bit CheckWriteBack = 1'b1,
    localparam int unsigned SetWidth = $clog2(Sets)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                sweep_done,
    input logic [         3:0] bank_busy,
    input logic                lkp_valid,
    input logic [SetWidth-1:0] lkp_set,
    input logic                wb_valid,
    input logic [SetWidth-1:0] wb_set,
    input logic                res_valid,
    input logic [    Ways-1:0] res_hit
);

  // PROPERTIES
  a_sweep_first :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_valid |-> sweep_done)
  else $error("lookup before the reset sweep finished");

  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_valid |-> !bank_busy[lkp_set[1:0]])
  else $error("lookup into busy bank %0d", lkp_set[1:0]);

  // lookup history for the write stage check
  if (CheckWriteBack) begin : g_write_back
    logic [WriteStage-1:0]               past_valid_q;
    logic [WriteStage-1:0][SetWidth-1:0] past_set_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        past_valid_q <= '0;
        past_set_q   <= '0;
      end else begin
        past_valid_q <= {past_valid_q[WriteStage-2:0], lkp_valid};
        past_set_q   <= {past_set_q[WriteStage-2:0], lkp_set};
      end
    end

    a_write_stage :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_valid |-> past_valid_q[WriteStage-1] && (past_set_q[WriteStage-1] == wb_set))
    else
      $error("write-back of set %0h without a lookup of it %0d cycles before", wb_set, WriteStage);
  end else begin : g_no_write_back
    logic write_back_unused;
    assign write_back_unused = wb_valid ^ (^wb_set) ^ (^lkp_set);
  end

  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $onehot0(res_hit))
  else $error("more than one way hit: %b", res_hit);

endmodule
