# fm_ingress with two contexts of four pairs: queue bounds, ready, beat accounting and queue
# order. abc pdr did not finish within the target's time, so both tasks are bounded.
[tasks]
accounting
order

[options]
mode bmc
accounting: depth 18
order: depth 16

[engines]
# dc2 rewrites the AIG before it is unrolled, which cut the run time of these tasks by half
# or more
abc dc2; bmc3

[script]
accounting: read_slang -D FORMAL -G ContextCount=2 -G QueueDepth=8 -G CheckOrder=0 fm_pkg.sv fm_ram_1r1w.sv fm_ingress.sv fm_ingress_formal.sv --top fm_ingress_formal
order: read_slang -D FORMAL -G ContextCount=2 -G QueueDepth=8 -G CheckAccounting=0 fm_pkg.sv fm_ram_1r1w.sv fm_ingress.sv fm_ingress_formal.sv --top fm_ingress_formal
prep -top fm_ingress_formal

[files]
rtl/fm_pkg.sv
rtl/fm_ram_1r1w.sv
rtl/fm_ingress.sv
dv/formal/fm_ingress_formal.sv
