# Mutated copy (gate/) against the unchanged tree (gold/), fm_smu_ring at the small build's size

# The RAM macros stay black boxes, so every pin of each is compared. Logic that reaches no
# output or pin is purged, because the small build leaves half of the group write data unused.
# A constant index past the end of an array is a warning here, as in Verilator, so that such a
# mutant still reads.
[gold]
read_slang -Wno-error=index-oob -DSYNTHESIS -DFM_SYNTH_MACROS --blackboxed-module fm_ram_1r1w_macro gold/rtl/fm_pkg.sv gold/rtl/fm_ram_1r1w.sv gold/syn/fm_ram_1r1w_macro.sv gold/syn/models/fm_fakeregfile_model.sv gold/syn/models/fakeregfile_32x46.sv gold/syn/models/fakeregfile_64x64.sv gold/syn/models/fakeregfile_128x64.sv gold/rtl/fm_smu_ring.sv gold/dv/mutants/fm_smu_ring_small.sv --top fm_smu_ring_small
prep -flatten -top fm_smu_ring_small
splitcells
splitnets
opt_clean -purge

[gate]
read_slang -Wno-error=index-oob -DSYNTHESIS -DFM_SYNTH_MACROS --blackboxed-module fm_ram_1r1w_macro gate/rtl/fm_pkg.sv gate/rtl/fm_ram_1r1w.sv gate/syn/fm_ram_1r1w_macro.sv gate/syn/models/fm_fakeregfile_model.sv gate/syn/models/fakeregfile_32x46.sv gate/syn/models/fakeregfile_64x64.sv gate/syn/models/fakeregfile_128x64.sv gate/rtl/fm_smu_ring.sv gate/dv/mutants/fm_smu_ring_small.sv --top fm_smu_ring_small
prep -flatten -top fm_smu_ring_small
splitcells
splitnets
opt_clean -purge

# scorr takes over any partition that sat leaves undecided
[strategy sat]
use sat
depth 2

[strategy scorr]
use sby
engine abc scorr; pdr
