# Complete proof by k-induction over 44 clock cycles of the parity, count and flush in the tags of
# cw_interp, with the counter datapath cut to free values, run from the repository root
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 44
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top cw_interp_parity_formal cw_pkg.sv cw_interp.sv cw_interp_parity_formal.sv
prep -top cw_interp_parity_formal
flatten
cutpoint cw_interp_parity_formal/w:u_interp.interpolant_count cw_interp_parity_formal/w:u_interp.eta_q cw_interp_parity_formal/w:u_interp.rounded_output
opt_clean -purge
memory_map
opt -fast

[files]
rtl/cw_pkg.sv
rtl/cw_interp.sv
dv/formal/cw_interp_parity_formal.sv
