# Equivalence of a mutated fm_sova_update against the original, run by scripts/mutants.py
# from a folder that holds the original tree as gold/ and the mutated copy as gate/

[options]
splitnets on

[gold]
read_slang -DSYNTHESIS gold/rtl/fm_pkg.sv gold/rtl/fm_sova_update.sv --top fm_sova_update
prep -top fm_sova_update
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS gate/rtl/fm_pkg.sv gate/rtl/fm_sova_update.sv --top fm_sova_update
prep -top fm_sova_update
memory_map
opt_clean

[strategy sat]
use sat
depth 5
