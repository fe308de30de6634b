formal/sva/lse_io_bridge_sva.sv
formal/sva/lse_mem_port_sva.sv
formal/sva/lse_unit_sva_bind.sv
