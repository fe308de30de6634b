[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -G X=1 -G Y=1 -G Dim=4 -G DevPorts=2 -G DevPresent=4'b0011 -G Channel=3 -G Check=2 -G Invariants=0 --top lse_xp_formal -f files.f lse_xp_formal.sv
prep -top lse_xp_formal

[files]
../files.f
../../../rtl/common/lse_pkg.sv
../../../rtl/common/lse_fifo.sv
../../../rtl/common/lse_credit_counter.sv
../../../rtl/common/lse_credit_grant.sv
../../../rtl/common/lse_arb_rr.sv
../../../rtl/common/lse_arb_age.sv
../../../rtl/common/lse_ras_record.sv
../../../rtl/common/lse_cfg_page.sv
../../../rtl/xp/lse_xp_buffer.sv
../../../rtl/xp/lse_xp_input.sv
../../../rtl/xp/lse_xp_output.sv
../../../rtl/xp/lse_xp_channel.sv
../../../rtl/xp/lse_xp_ring.sv
../../../rtl/xp/lse_xp_regs.sv
../../../rtl/xp/lse_xp.sv
../lse_xp_formal.sv
