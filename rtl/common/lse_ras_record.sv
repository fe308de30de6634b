// Error record with corrected-error counter and interrupt levels.
module lse_ras_record #(
    parameter  int unsigned ErrSources  = 1,
    localparam int unsigned SourceWidth = (ErrSources > 1) ? $clog2(ErrSources) : 1
) (
    input logic clk,
    input logic rst_n,
    input lse_pkg::err_event_t [ErrSources-1:0] unit_record_err,
    input logic page_record_wr_en,  // write inside the record range
    input logic [lse_pkg::CfgOffsetWidth-1:0] page_record_offset,
    input logic [1:0] page_record_strb,  // every field sits in the low half
    input logic [15:0] page_record_wdata,
    output logic [31:0] record_page_rdata,
    output lse_pkg::ras_irq_t record_page_irq
);

  import lse_pkg::*;

  // REGISTER MAP (word offsets)
  localparam logic [CfgOffsetWidth-1:0] OffStatus = 10'h020;
  localparam logic [CfgOffsetWidth-1:0] OffAddrLow = 10'h021;
  localparam logic [CfgOffsetWidth-1:0] OffAddrHigh = 10'h022;
  localparam logic [CfgOffsetWidth-1:0] OffSyndrome = 10'h023;
  localparam logic [CfgOffsetWidth-1:0] OffCeCount = 10'h024;
  localparam logic [CfgOffsetWidth-1:0] OffCeThreshold = 10'h025;
  localparam logic [CfgOffsetWidth-1:0] OffControl = 10'h026;

  localparam int unsigned CountWidth = 16;
  localparam int unsigned CeIncWidth = $clog2(ErrSources + 1);

  typedef struct packed {
    logic                   valid;
    logic                   overflow;
    err_class_e             err_class;
    logic                   addr_valid;
    pa_t                    addr;
    logic [15:0]            syndrome;
    logic [SourceWidth-1:0] source;
  } record_t;

  record_t record_q;
  record_t record_d;
  logic [CountWidth-1:0] ce_count_q;
  logic [CountWidth-1:0] ce_count_d;
  logic [CountWidth-1:0] ce_threshold_q;
  logic [CountWidth-1:0] ce_threshold_d;
  logic ce_threshold_write;
  logic ce_over_q;
  logic ce_over_d;
  logic [2:0] irq_enable_q;  // fault, recovery, critical
  logic held_deferred_q;
  logic held_uncorrected_q;
  logic held_uncontainable_q;

  // WRITE DECODE
  logic [15:0] write_mask;
  logic [15:0] write_ones;
  logic status_write;
  logic clear_record;
  logic clear_overflow;
  logic clear_ce_over;

  assign write_mask = {{8{page_record_strb[1]}}, {8{page_record_strb[0]}}};
  assign write_ones = page_record_wdata & write_mask;
  assign status_write = page_record_wr_en && (page_record_offset == OffStatus);
  assign clear_record = status_write && write_ones[0];
  assign clear_overflow = status_write && write_ones[1];
  assign clear_ce_over = status_write && write_ones[8];

  // EVENT SELECTION
  // The most severe event of the cycle wins, the lowest source on a tie.
  logic [ErrSources-1:0] event_valid;
  logic [ErrSources-1:0] event_corrected;
  logic [3:0] class_seen;
  err_class_e top_class;
  logic [SourceWidth-1:0] top_source;
  logic top_addr_valid;
  pa_t top_addr;
  logic [15:0] top_syndrome;
  logic any_event;
  logic several_events;
  logic [CeIncWidth-1:0] ce_increment;

  always_comb begin
    for (int unsigned i = 0; i < ErrSources; i++) begin
      event_valid[i] = unit_record_err[i].valid;
      event_corrected[i] = unit_record_err[i].valid && (unit_record_err[i].err_class == ERR_CORRECTED);
    end
  end

  always_comb begin
    class_seen = '0;
    for (int unsigned i = 0; i < ErrSources; i++) begin
      if (event_valid[i]) class_seen[unit_record_err[i].err_class] = 1'b1;
    end
  end

  always_comb begin
    if (class_seen[ERR_UNCONTAINABLE]) top_class = ERR_UNCONTAINABLE;
    else if (class_seen[ERR_UNCORRECTED]) top_class = ERR_UNCORRECTED;
    else if (class_seen[ERR_DEFERRED]) top_class = ERR_DEFERRED;
    else top_class = ERR_CORRECTED;
  end

  always_comb begin
    top_source = '0;
    top_addr_valid = unit_record_err[0].addr_valid;
    top_addr = unit_record_err[0].addr;
    top_syndrome = unit_record_err[0].syndrome;
    for (int i = ErrSources - 1; i >= 0; i--) begin
      if (event_valid[i] && (unit_record_err[i].err_class == top_class)) begin
        top_source = SourceWidth'(i);
        top_addr_valid = unit_record_err[i].addr_valid;
        top_addr = unit_record_err[i].addr;
        top_syndrome = unit_record_err[i].syndrome;
      end
    end
  end

  assign any_event = (class_seen != '0);
  assign several_events = (event_valid & (event_valid - 1'b1)) != '0;
  assign ce_increment = CeIncWidth'($countones(event_corrected));

  // RECORD
  // A software clear is applied first, so an event in the same cycle is kept.
  record_t record_base;
  logic capture;

  always_comb begin
    record_base = record_q;
    if (clear_record) record_base = '0;
    if (clear_overflow) record_base.overflow = 1'b0;
  end

  assign capture = any_event && (!record_base.valid || (top_class > record_base.err_class));

  always_comb begin
    record_d = record_base;
    if (any_event && (record_base.valid || several_events)) record_d.overflow = 1'b1;
    if (capture) begin
      record_d.valid = 1'b1;
      record_d.err_class = top_class;
      record_d.addr_valid = top_addr_valid;
      record_d.addr = top_addr;
      record_d.syndrome = top_syndrome;
      record_d.source = top_source;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (any_event || status_write) begin
      record_q <= record_d;
    end
  end

  // HELD INTERRUPT LEVELS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_deferred_q <= 1'b0;
      held_uncorrected_q <= 1'b0;
      held_uncontainable_q <= 1'b0;
    end else if (any_event || clear_record) begin
      held_deferred_q <= (held_deferred_q && !clear_record) || class_seen[ERR_DEFERRED];
      held_uncorrected_q <= (held_uncorrected_q && !clear_record) || class_seen[ERR_UNCORRECTED];
      held_uncontainable_q <= (held_uncontainable_q && !clear_record) ||
                              class_seen[ERR_UNCONTAINABLE];
    end
  end

  // CORRECTED ERROR COUNTER
  logic ce_count_write;
  logic [CountWidth-1:0] ce_count_base;
  logic [CountWidth:0] ce_count_sum;

  assign ce_count_write = page_record_wr_en && (page_record_offset == OffCeCount);
  assign ce_count_base = ce_count_write ? ((ce_count_q & ~write_mask) | write_ones) : ce_count_q;
  assign ce_count_sum = {1'b0, ce_count_base} + (CountWidth + 1)'(ce_increment);
  assign ce_count_d = ce_count_sum[CountWidth] ? '1 : ce_count_sum[CountWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_count_q <= '0;
    end else if (ce_count_write || (ce_increment != '0)) begin
      ce_count_q <= ce_count_d;
    end
  end

  // A threshold of zero disables the interrupt. A count already at or above the
  // threshold raises it again on the next corrected error after a clear. Register
  // writes of the same cycle take effect before the compare.
  assign ce_over_d = (ce_over_q && !clear_record && !clear_ce_over) ||
                     ((ce_increment != '0) && (ce_threshold_d != '0) &&
                      (ce_count_d >= ce_threshold_d));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_over_q <= 1'b0;
    end else begin
      ce_over_q <= ce_over_d;
    end
  end

  // CONTROL REGISTERS
  assign ce_threshold_write = page_record_wr_en && (page_record_offset == OffCeThreshold);
  assign ce_threshold_d = ce_threshold_write ? ((ce_threshold_q & ~write_mask) | write_ones) :
      ce_threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_threshold_q <= '0;
    end else if (ce_threshold_write) begin
      ce_threshold_q <= ce_threshold_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= 3'b111;
    end else if (page_record_wr_en && (page_record_offset == OffControl) && page_record_strb[0]) begin
      irq_enable_q <= page_record_wdata[2:0];
    end
  end

  // INTERRUPTS
  assign record_page_irq.fault = irq_enable_q[0] && (held_deferred_q || ce_over_q);
  assign record_page_irq.recovery = irq_enable_q[1] && held_uncorrected_q;
  assign record_page_irq.critical = irq_enable_q[2] && held_uncontainable_q;

  // READ
  always_comb begin
    record_page_rdata = '0;
    unique case (page_record_offset)
      OffStatus: begin
        record_page_rdata[0]   = record_q.valid;
        record_page_rdata[1]   = record_q.overflow;
        record_page_rdata[2]   = record_q.addr_valid;
        record_page_rdata[5:4] = record_q.err_class;
        record_page_rdata[8]   = ce_over_q;
        record_page_rdata[12]  = held_deferred_q;
        record_page_rdata[13]  = held_uncorrected_q;
        record_page_rdata[14]  = held_uncontainable_q;
      end
      OffAddrLow: record_page_rdata = record_q.addr[31:0];
      OffAddrHigh: record_page_rdata[PaWidth-33:0] = record_q.addr[PaWidth-1:32];
      OffSyndrome: begin
        record_page_rdata[15:0] = record_q.syndrome;
        record_page_rdata[16+:SourceWidth] = record_q.source;
      end
      OffCeCount: record_page_rdata[CountWidth-1:0] = ce_count_q;
      OffCeThreshold: record_page_rdata[CountWidth-1:0] = ce_threshold_q;
      OffControl: record_page_rdata[2:0] = irq_enable_q;
      default: record_page_rdata = '0;
    endcase
  end

endmodule
