# Proofs of the gate enable register vg_pwr_cg (power page, "Clock gating"), with the hold free
# in every cycle. h3, h6: PDR with no assumption on the design's state, at 3- and 6-bit holds.
# h8 (the shipped hold width) and h16 (the widest the cell accepts): k-induction with the two
# lemmas on the hold counter (LEMMAS = 1). Run from dv/formal: sby -f vg_pwr_cg.sby
[tasks]
h3
h6
h8
h16

[options]
mode prove
h8: depth 3
h16: depth 3

[engines]
h3: abc pdr
h6: abc pdr
h8: smtbmc yices
h16: smtbmc yices

[script]
h3: read_slang -G HOLD_W=3 --top vg_pwr_cg_fv vg_pwr_cg.v vg_pwr_cg_fv.sv
h6: read_slang -G HOLD_W=6 --top vg_pwr_cg_fv vg_pwr_cg.v vg_pwr_cg_fv.sv
h8: read_slang -G HOLD_W=8 -G LEMMAS=1 --top vg_pwr_cg_fv vg_pwr_cg.v vg_pwr_cg_fv.sv
h16: read_slang -G HOLD_W=16 -G LEMMAS=1 --top vg_pwr_cg_fv vg_pwr_cg.v vg_pwr_cg_fv.sv
prep -top vg_pwr_cg_fv

[files]
../../rtl/pwr/vg_pwr_cg.v
vg_pwr_cg_fv.sv
