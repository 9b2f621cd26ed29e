# Mutated copy (gate/) against the unchanged tree (gold/), fm_timing at the small build's size

# The RAM macros and the interpolators stay black boxes, so every pin of each is compared. The
# RAM wrapper is read with its macro hook, because a module with a type parameter cannot be a
# black box.
[gold]
read_slang -DSYNTHESIS -DFM_SYNTH_MACROS --blackboxed-module fm_ram_1r1w_macro --blackboxed-module fm_timing_interp gold/rtl/fm_pkg.sv gold/rtl/fm_ram_1r1w.sv gold/syn/fm_ram_1r1w_macro.sv gold/syn/models/fm_fakeregfile_model.sv gold/syn/models/fakeregfile_32x46.sv gold/syn/models/fakeregfile_64x64.sv gold/syn/models/fakeregfile_128x64.sv gold/rtl/fm_survivor_buf.sv gold/rtl/fm_timing_interp.sv gold/rtl/fm_timing.sv --top fm_timing -G CFG=fm_pkg::FM_CFG_SMALL
prep -flatten -top fm_timing
splitnets
opt_clean -purge

[gate]
read_slang -DSYNTHESIS -DFM_SYNTH_MACROS --blackboxed-module fm_ram_1r1w_macro --blackboxed-module fm_timing_interp gate/rtl/fm_pkg.sv gate/rtl/fm_ram_1r1w.sv gate/syn/fm_ram_1r1w_macro.sv gate/syn/models/fm_fakeregfile_model.sv gate/syn/models/fakeregfile_32x46.sv gate/syn/models/fakeregfile_64x64.sv gate/syn/models/fakeregfile_128x64.sv gate/rtl/fm_survivor_buf.sv gate/rtl/fm_timing_interp.sv gate/rtl/fm_timing.sv --top fm_timing -G CFG=fm_pkg::FM_CFG_SMALL
prep -flatten -top fm_timing
splitnets
opt_clean -purge

# scorr takes over any partition that sat leaves undecided
[strategy sat]
use sat
depth 2

[strategy scorr]
use sby
engine abc scorr; pdr
