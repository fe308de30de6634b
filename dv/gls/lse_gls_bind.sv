// Binds the known-output checker to the small build, RTL or netlist.
bind lse_noc_small lse_gls_xcheck u_gls_xcheck (.*);
