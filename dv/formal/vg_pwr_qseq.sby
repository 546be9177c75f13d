# Proofs of the quiesce sequencer vg_pwr_qseq (power page, "Quiesce"). fsm: the state,
# handshake, deny reason and wake properties, by PDR with no assumption on the design's state.
# bound: the drain bound, PWR_Q_BOUND and the accept time, by k-induction with lemmas on the
# design's 20-bit counters (PDR does not converge on them). Run from dv/formal:
# sby -f vg_pwr_qseq.sby
[tasks]
fsm
bound

[options]
mode prove
bound: depth 6

[engines]
fsm: abc pdr
bound: smtbmc yices

[script]
fsm: read_slang -G PROPS=0 --top vg_pwr_qseq_fv vg_pwr_qseq.v vg_pwr_qseq_fv.sv
bound: read_slang -G PROPS=1 --top vg_pwr_qseq_fv vg_pwr_qseq.v vg_pwr_qseq_fv.sv
prep -top vg_pwr_qseq_fv

[files]
../../rtl/pwr/vg_pwr_qseq.v
../../rtl/include/vg_regmap.vh
vg_pwr_qseq_fv.sv
