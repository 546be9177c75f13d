# Free-page accounting of the TX queue's free list vg_txq_flist, with its whole environment in
# the harness (writer takes and links, frame ends and drops, single and chain returns).
# np4: NP 4 pages (PW 2, the smallest the cell accepts), unbounded, k-induction with the
# harness's lemmas (LEMMAS = 1). np8: NP 8 (PW 3), bounded: every trace of 22 cycles from
# reset (no lemmas; engine abc bmc3). The shipped configurations have 32 and 256 pages;
# README.rst says why smaller ones are proved. Run from dv/formal: sby -f vg_txq_flist.sby
[tasks]
np4
np8

[options]
np4: mode prove
np4: depth 3
np8: mode bmc
np8: depth 22

[engines]
np4: smtbmc yices
np8: abc bmc3

[script]
np4: read_slang -G PW=2 --top vg_txq_flist_fv vg_ram_1r1w.v vg_txq_flist.v vg_txq_flist_fv.sv
np8: read_slang -G PW=3 -G LEMMAS=0 --top vg_txq_flist_fv vg_ram_1r1w.v vg_txq_flist.v vg_txq_flist_fv.sv
prep -top vg_txq_flist_fv

[files]
../../rtl/common/vg_ram_1r1w.v
../../rtl/txq/vg_txq_flist.v
vg_txq_flist_fv.sv
