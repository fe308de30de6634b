// Checker binds for the misc node.
bind lse_misc_node lse_misc_node_chk u_lse_misc_node_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_mn_psel(apb_mn_psel),
    .apb_mn_penable(apb_mn_penable),
    .mn_apb_pready(mn_apb_pready),
    .mn_apb_pslverr(mn_apb_pslverr),
    .mn_mesh_cfg(mn_mesh_cfg),
    .mesh_mn_cfg(mesh_mn_cfg),
    .nonsync_active(u_dvm.nonsync_active),
    .entry_state(u_dvm.state_q),
    .sync_wait(u_dvm.sync_wait_q),
    .nonsync_collecting(u_dvm.nonsync_collecting),
    .sync_snoop_fire(u_dvm.snoop_fire && u_dvm.snoop_grant[u_dvm.SyncEntry]),
    .sync_alloc(u_dvm.alloc[u_dvm.SyncEntry])
);
