# ============================================================================
# nkr_link_kind.sby  Induction proof of the tree port credits and replay
# ============================================================================
# The harness of the full proof in ../link, proved by k-induction at depth 8
# instead of abc pdr. A bounded check from reset would be vacuous, because a
# port stays quiet for 1,024 cycles after reset. A failed induction step ends
# in UNKNOWN and fails the job.

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . nkr_link_ctl.v nkr_link_fv.sv --top nkr_link_fv
prep -top nkr_link_fv

[files]
../../rtl/include/nkr_link_defs.vh
../../rtl/link/nkr_link_ctl.v
../link/nkr_link_fv.sv
