# Complete proof by k-induction over 6 cycles that the SOQPSK path-metric spread of cw_acs stays below
# 2^19 with free branch metrics in the range of z, run from the repository root. The pcmfm task is not
# a default task because its induction has not closed.
[tasks]
soqpsk default
pcmfm

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
soqpsk: read_slang --top cw_acs_spread_formal -G FAMILY=0 cw_pkg.sv cw_trellis_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
pcmfm: read_slang --top cw_acs_spread_formal -G FAMILY=1 cw_pkg.sv cw_trellis_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
prep -top cw_acs_spread_formal
flatten
memory_map
opt -fast

[files]
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_acs.sv
dv/formal/cw_acs_spread_formal.sv
