[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -G ActivePorts=3 -G Eager=1 -G DeepCovers=1 --top lse_io_formal -f files.f lse_ram_1r1w_free.sv lse_io_formal.sv
prep -top lse_io_formal

[files]
../files.f
../../../rtl/common/lse_pkg.sv
../../../rtl/common/lse_fifo.sv
../../../rtl/common/lse_arb_rr.sv
../../../rtl/common/lse_credit_counter.sv
../../../rtl/common/lse_credit_grant.sv
../../../rtl/common/lse_ras_record.sv
../../../rtl/common/lse_cfg_page.sv
../../../rtl/cp/lse_rn_sam.sv
../../../rtl/io/lse_io_br_pkg.sv
../../../rtl/io/lse_io_br_split.sv
../../../rtl/io/lse_io_br_alloc.sv
../../../rtl/io/lse_io_br_req.sv
../../../rtl/io/lse_io_br_rd.sv
../../../rtl/io/lse_io_br_wr.sv
../../../rtl/io/lse_io_br_regs.sv
../../../rtl/io/lse_io_bridge.sv
../lse_ram_1r1w_free.sv
../lse_io_formal.sv
