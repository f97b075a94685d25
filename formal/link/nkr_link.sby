# ============================================================================
# nkr_link.sby  Proof of the tree port credit and replay logic
# ============================================================================
# Unbounded proof by abc pdr of one port control with the partner, the line
# and both buffers as free inputs. Run from this folder with the work folder
# outside the repository, e.g.
#   sby -f nkr_link.sby -d ../../build/formal/link

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . nkr_link_ctl.v nkr_link_fv.sv --top nkr_link_fv
prep -top nkr_link_fv

[files]
../../rtl/include/nkr_link_defs.vh
../../rtl/link/nkr_link_ctl.v
nkr_link_fv.sv
