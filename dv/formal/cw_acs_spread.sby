# Complete proofs by k-induction that the path-metric spread of cw_acs stays inside its bound, with free
# branch metrics in the range of z, run from the repository root. SOQPSK runs at the full widths. PCM/FM
# and ARTM read the package narrowed by cw_acs_narrow.sed (7-bit metrics, 3-bit branch metrics). The ARTM
# proof has three parts: artm ties every survivor of cw_acs to the select of cw_acs_formal_pkg, and the two
# lemmas hold no state, so a check of one step covers every input. The _full tasks repeat the ARTM
# parts at the full widths.
[tasks]
soqpsk default
pcmfm default
artm default
artm_select select narrow default
artm_pair pair narrow default
artm_select_full select default
artm_pair_full pair default
artm_full

[options]
mode prove
select: mode bmc
pair: mode bmc
soqpsk: depth 6
pcmfm: depth 2
artm: depth 2
artm_full: depth 2
select: depth 1
pair: depth 1

[engines]
smtbmc bitwuzla

[script]
soqpsk: read_slang --top cw_acs_spread_formal -G FAMILY=0 cw_pkg.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
pcmfm: exec -expect-return 0 -- sed -f cw_acs_narrow.sed cw_pkg.sv > cw_pkg_narrow.sv
pcmfm: read_slang --top cw_acs_spread_formal -G FAMILY=1 cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
artm: exec -expect-return 0 -- sed -f cw_acs_narrow.sed cw_pkg.sv > cw_pkg_narrow.sv
artm: read_slang --top cw_acs_spread_formal -G FAMILY=2 cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
artm_full: read_slang --top cw_acs_spread_formal -G FAMILY=2 cw_pkg.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
narrow: exec -expect-return 0 -- sed -f cw_acs_narrow.sed cw_pkg.sv > cw_pkg_narrow.sv
artm_select: read_slang --top cw_acs_artm_select_formal cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs_artm_select_formal.sv
artm_pair: read_slang --top cw_acs_artm_pair_formal cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs_artm_pair_formal.sv
artm_select_full: read_slang --top cw_acs_artm_select_formal cw_pkg.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs_artm_select_formal.sv
artm_pair_full: read_slang --top cw_acs_artm_pair_formal cw_pkg.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs_artm_pair_formal.sv
prep
flatten
memory_map
opt -fast

[files]
rtl/cw_pkg.sv
rtl/cw_trellis_pkg.sv
rtl/cw_acs.sv
dv/formal/cw_acs_formal_pkg.sv
dv/formal/cw_acs_spread_formal.sv
dv/formal/cw_acs_artm_select_formal.sv
dv/formal/cw_acs_artm_pair_formal.sv
dv/formal/cw_acs_narrow.sed
