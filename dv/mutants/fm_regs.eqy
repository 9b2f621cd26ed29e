# Mutated copy (gate/) against the unchanged tree (gold/), fm_regs at the small build's size

# The seven submodules stay black boxes, so every pin of each is compared
[gold]
read_slang -DSYNTHESIS --blackboxed-module fm_regs_axil --blackboxed-module fm_regs_stats --blackboxed-module fm_regs_check --blackboxed-module fm_regs_pending --blackboxed-module fm_regs_active --blackboxed-module fm_regs_core --blackboxed-module fm_regs_err gold/rtl/fm_pkg.sv gold/rtl/fm_ram_1r1w.sv gold/rtl/fm_regs_axil.sv gold/rtl/fm_regs_stats.sv gold/rtl/fm_regs_check.sv gold/rtl/fm_regs_pending.sv gold/rtl/fm_regs_active.sv gold/rtl/fm_regs_core.sv gold/rtl/fm_regs_err.sv gold/rtl/fm_regs.sv --top fm_regs -G CFG=fm_pkg::FM_CFG_SMALL
prep -top fm_regs
splitnets
opt_clean -purge

[gate]
read_slang -DSYNTHESIS --blackboxed-module fm_regs_axil --blackboxed-module fm_regs_stats --blackboxed-module fm_regs_check --blackboxed-module fm_regs_pending --blackboxed-module fm_regs_active --blackboxed-module fm_regs_core --blackboxed-module fm_regs_err gate/rtl/fm_pkg.sv gate/rtl/fm_ram_1r1w.sv gate/rtl/fm_regs_axil.sv gate/rtl/fm_regs_stats.sv gate/rtl/fm_regs_check.sv gate/rtl/fm_regs_pending.sv gate/rtl/fm_regs_active.sv gate/rtl/fm_regs_core.sv gate/rtl/fm_regs_err.sv gate/rtl/fm_regs.sv --top fm_regs -G CFG=fm_pkg::FM_CFG_SMALL
prep -top fm_regs
splitnets
opt_clean -purge

# The active configuration outputs alone make 224 partitions, so they are merged into one and
# proved with ABC's scorr. The rest are small enough for sat, and scorr takes over any of them
# that sat leaves undecided.
[partition *]
name active_cfg /active_cfg.*/
merge /active_cfg.*/

[strategy sat]
use sat
depth 2
noapply fm_regs.active_cfg

[strategy scorr]
use sby
engine abc scorr; pdr
