// Binds the array checker into the home slice arrays.
bind lse_hn_sc_tags lse_hn_arrays_chk #(
    .Sets(Sets),
    .Ways(Ways)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sweep_done(sweep_done),
    .bank_busy (bank_busy),
    .lkp_valid (lkp_valid),
    .lkp_set   (lkp_set),
    .wb_valid  (wb_valid),
    .wb_set    (wb_set),
    .res_valid (res_valid),
    .res_hit   (res_hit)
);

bind lse_hn_sf_array lse_hn_arrays_chk #(
    .Sets(Sets),
    .Ways(Ways)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sweep_done(sweep_done),
    .bank_busy (bank_busy),
    .lkp_valid (lkp_valid),
    .lkp_set   (lkp_set),
    .wb_valid  (wb_valid),
    .wb_set    (wb_set),
    .res_valid (res_valid),
    .res_hit   (res_hit)
);

// The data array has no hits and no write-back stage; reads must still wait
// for the sweep and for a free bank.
bind lse_hn_sc_data lse_hn_arrays_chk #(
    .Sets          (Sets),
    .Ways          (Ways),
    .CheckWriteBack(1'b0)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sweep_done(sweep_done),
    .bank_busy (bank_busy),
    .lkp_valid (rd_valid),
    .lkp_set   (rd_set),
    .wb_valid  (wr_valid),
    .wb_set    (wr_set),
    .res_valid (rd_res_valid),
    .res_hit   ('0)
);

// The register files are never busy, so the bank check is void for them.
bind lse_hn_plru lse_hn_arrays_chk #(
    .Sets(Sets),
    .Ways(Ways)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sweep_done(sweep_done),
    .bank_busy (4'b0),
    .lkp_valid (rd_valid),
    .lkp_set   (rd_set),
    .wb_valid  (upd_valid),
    .wb_set    (upd_set),
    .res_valid (1'b0),
    .res_hit   ('0)
);
