# Complete proofs by k-induction that the path-metric spread of cw_acs stays inside its bound, with free
# branch metrics in the range of z, run from the repository root. SOQPSK and ARTM run at the full widths,
# PCM/FM reads the package narrowed by cw_acs_narrow.sed (7-bit metrics, 3-bit branch metrics). The ARTM
# proof has three parts: artm ties every survivor of cw_acs to the select of cw_acs_formal_pkg, and the two
# lemmas hold no state, so a check of one step covers every input. The _narrow tasks repeat the ARTM parts
# with the narrowed package for quick runs and are not default tasks.
[tasks]
soqpsk default
pcmfm default
artm default
artm_select select default
artm_pair pair default
artm_narrow
artm_select_narrow select narrow
artm_pair_narrow pair narrow

[options]
mode prove
select: mode bmc
pair: mode bmc
soqpsk: depth 6
pcmfm: depth 2
artm: depth 2
artm_narrow: depth 2
select: depth 1
pair: depth 1

[engines]
smtbmc bitwuzla

[script]
soqpsk: read_slang --top cw_acs_spread_formal -G FAMILY=0 cw_pkg.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
pcmfm: exec -expect-return 0 -- sed -f cw_acs_narrow.sed cw_pkg.sv > cw_pkg_narrow.sv
pcmfm: read_slang --top cw_acs_spread_formal -G FAMILY=1 cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
artm: read_slang --top cw_acs_spread_formal -G FAMILY=2 cw_pkg.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
artm_select: read_slang --top cw_acs_artm_select_formal cw_pkg.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs_artm_select_formal.sv
artm_pair: read_slang --top cw_acs_artm_pair_formal cw_pkg.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs_artm_pair_formal.sv
artm_narrow: exec -expect-return 0 -- sed -f cw_acs_narrow.sed cw_pkg.sv > cw_pkg_narrow.sv
artm_narrow: read_slang --top cw_acs_spread_formal -G FAMILY=2 cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs.sv cw_acs_spread_formal.sv
narrow: exec -expect-return 0 -- sed -f cw_acs_narrow.sed cw_pkg.sv > cw_pkg_narrow.sv
artm_select_narrow: read_slang --top cw_acs_artm_select_formal cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs_artm_select_formal.sv
artm_pair_narrow: read_slang --top cw_acs_artm_pair_formal cw_pkg_narrow.sv cw_trellis_pkg.sv cw_acs_formal_pkg.sv cw_acs_artm_pair_formal.sv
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
