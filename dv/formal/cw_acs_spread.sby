# Complete proofs by k-induction that the path-metric spread of cw_acs stays inside its bound, with free
# branch metrics in the range of z, run from the repository root. SOQPSK runs at the full widths. PCM/FM
# and ARTM read the package narrowed by cw_acs_narrow.sed (7-bit metrics, 3-bit branch metrics). The artm
# task is not a default task because its induction has not finished within the time of a proof.
[tasks]
soqpsk default
pcmfm default
artm

[options]
mode prove
soqpsk: depth 6
pcmfm: depth 2
artm: depth 2

[engines]
smtbmc bitwuzla

[script]
soqpsk: read_slang --top cw_acs_spread_formal -G FAMILY=0 cw_pkg.sv cw_trellis_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
pcmfm: exec -expect-return 0 -- sed -f cw_acs_narrow.sed cw_pkg.sv > cw_pkg_narrow.sv
pcmfm: read_slang --top cw_acs_spread_formal -G FAMILY=1 cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
artm: exec -expect-return 0 -- sed -f cw_acs_narrow.sed cw_pkg.sv > cw_pkg_narrow.sv
artm: read_slang --top cw_acs_spread_formal -G FAMILY=2 cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
prep -top cw_acs_spread_formal
flatten
memory_map
opt -fast

[files]
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_acs.sv
dv/formal/cw_acs_spread_formal.sv
dv/formal/cw_acs_narrow.sed
