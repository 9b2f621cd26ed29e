# Mutated copy (gate/) against the unchanged tree (gold/), fm_timing_interp at the small build's
# size

[gold]
read_slang -DSYNTHESIS gold/rtl/fm_pkg.sv gold/rtl/fm_timing_interp.sv --top fm_timing_interp -G CFG=fm_pkg::FM_CFG_SMALL
prep -top fm_timing_interp
splitnets
opt_clean -purge

[gate]
read_slang -DSYNTHESIS gate/rtl/fm_pkg.sv gate/rtl/fm_timing_interp.sv --top fm_timing_interp -G CFG=fm_pkg::FM_CFG_SMALL
prep -top fm_timing_interp
splitnets
opt_clean -purge

# scorr takes over any partition that sat leaves undecided
[strategy sat]
use sat
depth 2

[strategy scorr]
use sby
engine abc scorr; pdr
