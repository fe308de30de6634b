formal/sva/formal_sva_pkg.sv
formal/sva/lse_fifo_sva.sv
formal/sva/lse_credit_counter_sva.sv
formal/sva/lse_credit_grant_sva.sv
formal/sva/lse_arb_sva.sv
formal/sva/lse_xp_sva.sv
formal/sva/formal_sva_binds.sv
formal/sva/formal_sva_traffic.sv
formal/sva/formal_sva_xp.sv
formal/sva/tb_formal_sva.sv
