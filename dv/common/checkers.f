rtl/common/lse_fifo_chk.sv
rtl/common/lse_credit_counter_chk.sv
rtl/common/lse_credit_grant_chk.sv
rtl/common/lse_arb_chk.sv
rtl/common/lse_common_binds.sv
