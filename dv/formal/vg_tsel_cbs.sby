# Unbounded proofs (k-induction, depth 5, with the harness's lemmas on the charge events) of the
# credit-based shapers vg_tsel_cbs: credit range, the credit rules of the page, credit_ok.
# cbs4: NUM_CLASSES 8, NUM_CBS 4 (the gateway's); cbs1: NUM_CLASSES 2, NUM_CBS 1 (the smallest).
# Run from dv/formal: sby -f vg_tsel_cbs.sby
[tasks]
cbs4
cbs1

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
cbs4: read_slang -G NUM_CLASSES=8 -G NUM_CBS=4 --top vg_tsel_cbs_fv vg_tsel_cbs.v vg_tsel_cbs_fv.sv
cbs1: read_slang -G NUM_CLASSES=2 -G NUM_CBS=1 --top vg_tsel_cbs_fv vg_tsel_cbs.v vg_tsel_cbs_fv.sv
prep -top vg_tsel_cbs_fv

[files]
../../rtl/include/vg_tsel_impl.vh
../../rtl/include/vg_mac.vh
../../rtl/tsel/vg_tsel_cbs.v
vg_tsel_cbs_fv.sv
