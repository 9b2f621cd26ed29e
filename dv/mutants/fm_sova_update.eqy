# Mutated copy (gate/) against the unchanged tree (gold/), fm_sova_update at the large build's size

[gold]
read_slang -DSYNTHESIS gold/rtl/fm_pkg.sv gold/rtl/fm_sova_update.sv --top fm_sova_update
prep -top fm_sova_update

[gate]
read_slang -DSYNTHESIS gate/rtl/fm_pkg.sv gate/rtl/fm_sova_update.sv --top fm_sova_update
prep -top fm_sova_update

# eqy's own partitioning gives over a thousand partitions of one word each, which takes longer
# than the mutant limit, so we merge them by pipeline stage. ABC's scorr then pairs every
# register with its twin before pdr runs.
[partition *]
name select /rank|order/
name lower lowered
name stage1 /\w+_s1/
name stage2 /out_\w+/
merge /rank|order/
merge /\w+_s1/
merge /out_\w+/

[strategy scorr]
use sby
engine abc scorr; pdr
